# Queenstown-LOB

Queenstown-LOB is a full-depth limit-order-book builder with Black-Scholes delta
refresh, written in SystemVerilog for an options market maker's trading ASIC.
It sits between the feed handler and the quoting logic. It keeps 16 underlier
books of 4,096 price ticks a side with up to 65,568 live orders, and on every
change of an underlier's mid it recomputes the deltas of up to 4,096 option
strikes, two strikes a cycle, with no CORDIC and no divider. The reference
flow is ASAP7 with one clock at 450 MHz.

```
 event AXIS ──► qlb_ingress ──► qlb_order_table ──► qlb_ladder ──► qlb_best ──► level AXIS
                   ▲                                                  │
                   │ book commands                                    │ slot tokens
 AXI4-Lite ──► qlb_cfg                                                ▼
                   │  sched commands ─────────────────► qlb_sched ◄── qlb_mid_log
                   └── parameters ──────► qlb_delta ◄──────┘
                                              └──► delta AXIS
```

## Features

- Normalized order events on a 128-bit AXI4-Stream port, one event a beat
  (add, modify, delete, execute, clear-book) with feed sequence, instrument and
  side in TUSER, from four feeds.
- Per-feed sequence check with gap, old and duplicate detection, and a
  16-entry (feed, instrument) subscription filter.
- Order table of two 8,192-set halves of 4 ways, each hashed by its own XOR
  fold of the order ID, with a 32-entry overflow CAM and a four-deep in-flight
  window that forwards order state and set occupancy. Clear-book and instrument
  removal are O(1) through a 15-bit book epoch and a background walk.
- Circular ladder per side (price mod 4,096) with a one-operation-a-cycle
  read-modify-write pipeline, same-level forwarding and two-level occupancy
  bitmaps.
- Best tracker with a rotated two-level search, empty, one-sided, locked and
  crossed flags, and level beats of two records on a 256-bit AXI4-Stream port.
- Mid in half ticks and ln S from a leading-zero count and a 1,024-segment
  piecewise-linear table.
- Scheduler with rail states, per-block window unions that skip clean blocks,
  16 strikes scanned a cycle, restart on a newer mid, and round robin between
  underliers.
- Two delta lanes with a three-stage 32 x 18 Baugh-Wooley multiplier and a
  folded 256-segment CDF table, emitting a 16-bit call and put delta only when
  it changes, on a 128-bit AXI4-Stream port.
- AXI4-Lite registers with shadow and active parameter banks per underlier,
  8-bit bank generations in every delta beat, commands at a named feed
  sequence, saturating error counters and an interrupt.

The ports, formats, arithmetic and registers are specified in
`doc/interface.rst`. The C register header is `sw/include/qlb_regs.h`.

## Layout

| Folder | Content |
| --- | --- |
| rtl/ | RTL, with the file list `rtl/qlb.f` |
| dv/model/ | transaction-level Python reference model and case generator |
| dv/tests/cases/ | stimulus and expected files written by the model |
| dv/tb/ | directed top-level testbench |
| dv/unit/ | unit testbenches of the hardest units |
| formal/ | SymbiYosys proofs at the small size |
| syn/ | ASAP7 synthesis, timing and elaboration scripts |
| doc/ | interface, design review and testbench notes |
| sw/include/ | register header |

## Running

The test command is `make ci`, which runs `make lint`, `make test` and
`make elab`. `.ci/run` installs the Python packages and then calls it.

| Target | What it runs |
| --- | --- |
| make lint | Verilator -Wall and slang on the full and the small build |
| make test | unit testbenches and every top-level case in `dv/tests/cases` |
| make elab | Yosys reads the whole design and checks for latches, loops and drivers |
| make cases | regenerates the cases from the model |
| make capacity | order-table capacity measured by the model |
| make formal | SymbiYosys proofs (outside CI) |
| make synth | ASAP7 synthesis and pre-placement timing (outside CI) |

## Measured results

| Figure | Requirement | Measured | Target that measured it |
| --- | --- | --- | --- |

## Known issues

