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

The test command is `make ci`, which runs `make lint`, `make elab`,
`make test` and `make coverage`. `.ci/run` installs the Python packages and then calls it.

| Target | What it runs |
| --- | --- |
| make lint | Verilator -Wall and slang on the full and the small build |
| make test | unit testbenches and every top-level case in `dv/tests/cases` |
| make elab | Yosys reads the whole small build and checks for latches, loops and multiple drivers (undriven nets are Verilator lint errors) |
| make elab-full | the same on the full-size build, by hand (over 25 minutes) |
| make coverage | line and branch coverage of the RTL over every top-level case |
| make cases | regenerates the cases from the model |
| make capacity | order-table capacity measured by the model |
| make accuracy | fixed-point delta against SciPy's norm.cdf over random draws, in the model |
| make formal | SymbiYosys proofs (outside CI) |
| make synth | ASAP7 synthesis and pre-placement timing (outside CI) |

## Measured results

Figures from the top-level cases come from `make test`, which prints the worst
of each figure over all cases after the per-case lines. The model figures come
from the Python reference model.

| Figure | Requirement | Measured | Measured by |
| --- | --- | --- | --- |
| event beat to first delta | at most 40 cycles | 40 cycles | make test (deltas, restarts, unbalanced_chain) |
| event beat to last delta of a 256-strike chain (128 even, 128 odd) | at most 170 cycles | 167 cycles | make test (deltas, restarts) |
| chain of 136 even and 120 odd strikes | about 173, from 37 + max(E, O) in the interface note | 175 cycles | make test (unbalanced_chain) |
| chain of 200 even and 56 odd strikes | about 237, from 37 + max(E, O) in the interface note | 239 cycles | make test (unbalanced_chain) |
| sustained input with no backpressure | one event every 2 cycles | o_ev_tready never fell | make test (random_books, dr1_named_commands, reconfig_load) |
| maximum delta error, sigma*sqrt(T) >= 0.005 | at most 1.0e-4 | 3.4e-5 on the deltas received | make test |
| maximum delta error over 195,167 model draws | at most 1.0e-4 | 3.7e-5 | make accuracy |
| orders in one book before the first refusal, sequential IDs | | 65,568 | make capacity |
| orders in one book before the first refusal, random IDs | | 44,868 | make capacity |
| RTL line and branch coverage of the top-level cases | 90% | lines 99.0% (481 of 486), branches 97.0% (673 of 694) | make coverage |
| worst setup slack before placement, slow corner, units alone at full size | at least 0 ps at 450 MHz | 612.8 ps (order table), 639.0 ps (mid and log), 775.8 ps (best), 927.3 ps (ingress with its issue register), 1,317.7 ps (cfg) | make synth SYN_TOP=<unit> |

## Formal proofs

`make formal` runs the SymbiYosys proofs on the small build. The checkers are
bound into the units, so the same properties also compile in Verilator.
`formal/README.rst` lists every assumption and what each harness leaves out.

| Proof | Unit | Kind | Result |
| --- | --- | --- | --- |
| level aggregate equals the sum of its operations | qlb_ladder | bounded, depth 12 | pass |
| best search returns the true best | qlb_best_search | k-induction | pass |
| each accepted event leaves ingress exactly once | qlb_ingress | bounded, depth 14 | pass |
| each slot commits in the order table exactly once | qlb_order_table | k-induction | pass |
| no delta beat mixes bank generations | qlb_delta | pdr | pass |
| each strike's emitted stamp strictly increases | qlb_delta | bounded, depth 24 | pass, cover undecided |
| every dirty strike is dispatched within 8 cycles | qlb_sched | bounded, depth 18 | pass |

## Known issues

| Issue | Reason |
| --- | --- |
| Window slides are not built | A slide command is refused with status SLIDE_ARG. The rebuild RAM, the scrubber's slide walk, the fold pass, quiet entering levels and the window flags are missing, so the review findings on slides (DR7, DR12 and the slide half of DR10) have no test. |
| make formal fails | The cover task of the stamp proof was undecided after about 6 minutes, and an undecided task is a failure. The proofs themselves pass. |
| The first-delta figure has no margin | It is exactly 40 cycles. The event port feeds the sequence compare without a port register, so the event inputs must be driven from flops. A port register would add one cycle. |
| Formal harnesses are cut down | The level proof starts from ladder operations, not events, and the bank proof does not follow the parameter values. See `formal/README.rst`. |
| No four-state or gate-level simulation | Verilator is two-state, so the testbench's X checks cannot fire. Icarus was not run on RTL or on a netlist. |
| Mutants and place and route | `make mutants` and `make pnr` are not written. |
| Full-size elaboration is outside CI | Yosys takes over 25 minutes on the full-size build, so `make elab` checks the small build and `make elab-full` is run by hand. |
| Full-size synthesis has no figures yet | `make synth` now passes the flow's memory check, but Yosys spends about 27 minutes in its coarse passes (11 of them in `check` on the per-strike state of `qlb_sched_strike` and `qlb_sched_scan`) and ABC maps one module at a time, so the last run had not finished. Ingress, order table, best, mid and log and cfg meet 450 MHz alone at full size with at least 612 ps of slack. The ladder, scheduler and delta engine have no timing figure. See `syn/README.rst`. |
