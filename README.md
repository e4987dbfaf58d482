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
                   ▲               ▲  slide walk  │  rebuild, folds   │
                   │ book commands └──────────────┘                   │ slot tokens
 AXI4-Lite ──► qlb_cfg                                                ▼
                   │  sched commands ─────────────────► qlb_sched ◄── qlb_mid_log
                   └── parameters ──────► qlb_delta ◄──────┘
                                              └──► delta AXIS
```

## Features

- Normalized order events on a 128-bit AXI4-Stream port, one event a beat
  (add, modify, delete, execute, clear-book) with feed sequence, instrument and
  side in TUSER, from four feeds. Every input of the port ends at a flop.
- Per-feed sequence check with gap, old and duplicate detection, and a
  16-entry (feed, instrument) subscription filter.
- Order table of two 8,192-set halves of 4 ways, each hashed by its own XOR
  fold of the order ID, with a 32-entry overflow CAM and a four-deep in-flight
  window that forwards order state and set occupancy. Clear-book and instrument
  removal are O(1) through a 15-bit book epoch and a background walk.
- Circular ladder per side (price mod 4,096) with a one-operation-a-cycle
  read-modify-write pipeline, same-level forwarding and two-level occupancy
  bitmaps.
- Window slides at a named feed sequence while trading. The leaving range is
  emptied at once, and the entering range is built in the background by a walk
  of the order table into a rebuild RAM per side, then folded into the ladder
  from the market outward with a snapshot record per level. A side that could
  hide a better price reports empty with a window flag until it is exact, and a
  guard leaves a slot empty when a fold finds no free ladder cycle.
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
| dv/tests/cases/ | stimulus and expected files, written by the model at build time (`make cases`) and not kept in git |
| dv/tb/ | directed top-level testbench |
| dv/unit/ | unit testbenches of the hardest units |
| formal/ | SymbiYosys proofs at the small size |
| syn/ | ASAP7 synthesis, timing and elaboration scripts |
| doc/ | interface, design review and testbench notes |
| sw/include/ | register header |

## Running

The test command is `make ci`. `.ci/run` installs the Python packages and then
calls it. It runs `make lint`, `make elab`, the unit testbenches and
`make coverage`, and then `make cov-test`, whose `N passed, M failed` line
ends the output. The coverage build is the top-level testbench with the same
flags and Verilator's line and branch counters added, so every check runs in
it. CI therefore builds the testbench once and runs each case once, and
`make cov-test` judges that run exactly as `make tb-test` judges its own (see
"Test and coverage runs" in "Testbench and case files").

| Target | What it runs |
| --- | --- |
| make lint | Verilator -Wall and slang on the full and the small build |
| make test | unit testbenches and every top-level case in `dv/tests/cases` on the plain testbench build |
| make unit | the unit testbenches alone, with the event, slide and full-table parts of the full-size order-table test run side by side |
| make cov-test | the per-case results and worst figures of the last `make coverage` run |
| make elab | Yosys reads the whole small build and checks for latches, loops and multiple drivers (undriven nets are Verilator lint errors) |
| make elab-full | the same on the full-size build, by hand (over 25 minutes) |
| make coverage | line and branch coverage of the RTL over every top-level case |
| make cases | writes the cases from the model (run first by `make test` and `make coverage`) |
| make capacity | order-table capacity measured by the model |
| make accuracy | fixed-point delta against SciPy's norm.cdf over random draws, in the model |
| make formal | SymbiYosys proofs (outside CI) |
| make mutants | deliberate test bugs, each applied to its own copy of the RTL and run against the top-level cases (outside CI) |
| make synth | ASAP7 synthesis bottom-up (each unit alone, then the top with the units as black boxes) and pre-placement timing of the whole block (outside CI); `SYN_TOP=<unit>` runs one unit |

## Measured results

Figures from the top-level cases come from `make test`, which prints the worst
of each figure over all cases after the per-case lines. The model figures come
from the Python reference model.

| Figure | Requirement | Measured | Measured by |
| --- | --- | --- | --- |
| event beat to first delta, event inputs registered | at most 40 cycles | 39 cycles in each of the ten cases that measure it | make tb-test |
| event beat to last delta of a 256-strike chain (128 even, 128 odd) | at most 170 cycles | 166 cycles | make tb-test (deltas, restarts) |
| chain of 136 even and 120 odd strikes | about 172, from 36 + max(E, O) in the interface note | 174 cycles | make tb-test (unbalanced_chain) |
| chain of 200 even and 56 odd strikes | about 236, from 36 + max(E, O) in the interface note | 238 cycles | make tb-test (unbalanced_chain) |
| sustained input with no backpressure | one event every 2 cycles | o_ev_tready never fell | make test (random_books, dr1_named_commands, reconfig_load) |
| maximum delta error, sigma*sqrt(T) >= 0.005 | at most 1.0e-4 | 3.4e-5 on the deltas received | make test |
| maximum delta error over 195,167 model draws | at most 1.0e-4 | 3.7e-5 | make accuracy |
| orders in one book before the first refusal, sequential IDs | | 65,568 | make capacity |
| orders in one book before the first refusal, random IDs | | 44,868 | make capacity |
| RTL line and branch coverage of the top-level cases | 90% | lines 98.4% (675 of 686), branches 95.8% (1,015 of 1,060) | make coverage |
| deliberate test bugs killed by the top-level cases, of 25 in the mutant table | every survivor gets a test or is shown equivalent | 2 killed, 1 survived, 0 invalid, 22 without a result yet | make mutants |
| worst setup slack before placement, slow corner, units alone at full size | at least 0 ps at 450 MHz | 109.5 ps (ladder, -224.4 ps before its timing changes), 544.4 ps (order table), 639.0 ps (mid and log), 816.9 ps (best), 865.0 ps (delta), 927.3 ps (ingress), 1,332.0 ps (cfg), 457.6 ps (scheduler, mapped with the flow's area script) | make synth SYN_TOP=<unit> |
| worst setup slack before placement, slow corner, whole block | at least 0 ps at 450 MHz | 109.5 ps (1,515,214 cells, 2,538 RAM macros, no failing endpoint; worst path inside the ladder, worst between units 857.3 ps from cfg to the scheduler) | make synth |
| per-strike state in flops, full size | | qlb_sched 37,158 flop bits (was 73,765) before the block owner copies, which add 4,352; qlb_delta 8,573 (was 33,133) | Yosys proc, flatten and opt on each unit alone |
| window slide with 65,568 live orders at one event every 2 cycles | at most 140,000 cycles, no input stall | 43,712 cycles, o_ev_tready never fell | make test (slide_capacity) |
| slide walk of a full table | | 65,579 cycles for 65,568 adds | make unit-order_table |
| slots left empty by the guard when every event is a price-moving modify on the folding side | listed limitation | 87 slots for 171 folds | make test (slide_guard) |

## Formal proofs

`make formal` runs the SymbiYosys proofs on the small build. The checkers are
bound into the units, so the same properties also compile in Verilator.
`formal/README.rst` lists every assumption and what each harness leaves out.

| Proof | Unit | Kind | Result |
| --- | --- | --- | --- |
| level aggregate equals the sum of its operations, slides left out | qlb_ladder | bounded, depth 12 | pass, cover reached |
| best search returns the true best, bid and ask | qlb_best_search | k-induction | pass |
| each accepted event leaves ingress exactly once | qlb_ingress | bounded, depth 14 | pass, cover reached |
| each slot commits in the order table exactly once, slide requests idle | qlb_order_table | k-induction | pass |
| no delta beat mixes bank generations | qlb_delta | pdr | pass |
| each strike's emitted stamp strictly increases | qlb_delta | bounded, depth 24 | pass, cover reached |
| every dirty strike is dispatched within 8 cycles | qlb_sched | bounded, depth 18 | pass, cover reached |

## Known issues

| Issue | Reason |
| --- | --- |
| The guard stalls the input | When every slot carries a price-moving modify on a side that still has folds, the guard leaves a slot empty. slide_guard measured 87 empty slots for 171 folds (142 stall cycles). This is the only input stall a slide causes. |
| A side can report empty during a slide | A side being built reports empty with its window flag, and the book's deltas are held, while its overlap has no live level or, on the side the window moves past, until its first fold. That side is built only if it held an order beyond the window edge when the slide was accepted. |
| The scheduler is mapped with the flow's area script | With the speed script ABC ran over 30 minutes on qlb_sched_cand without finishing, and on the earlier RTL 82 minutes on qlb_sched_scan. The area script maps the unit in 50 minutes and it meets 450 MHz alone with 457.6 ps (`make synth SYN_TOP=qlb_sched`), but its figure is not from the same mapping as the other units. Splitting the candidate logic into smaller modules would let the speed script finish. See `syn/README.rst`. |
| A side's window flag can trail its last fold by two cycles | The window flags read the book's slide state two cycles late, so that a slot's flags never include the next slot's slide or clear. A market side whose folds have all finished while it still holds no live entering level can therefore report waiting for up to two cycles longer. Those slots are still ahead of the completion record, where the interface note allows a waiting side. |
| Corners that no directed test forces | A slide dropped in the cycle of a rebuild add was hit 5 times in the small ladder unit test and never at full size. The drop and arm decode rely on the active and the oldest waiting book being pending, which assertions check in simulation only. A scheduler host write no longer checks a dispatch in its own cycle, because the lane reads its parameters a cycle later, and no test aims at that cycle. The soak generator assumes a slide cannot finish within 150 cycles of its slot and a command leaves its FIFO within 100 idle cycles. |
| Formal harnesses are cut down | The level proof assumes no slide commands and no rebuild adds, and the order-table commit proof holds slide requests idle, because neither harness models the walk. The bank proof does not follow the parameter values. See `formal/README.rst`. |
| Command reports rely on a fixed lag | `qlb_cfg` delays ingress command reports by the four cycles the ladder takes to report a slide (`BCMD_REPORT_LAG`), so that BCMD_DONE follows slot order. A change in the order-table or ladder latency must change it, and an assertion fires if it drifts. |
| The order-table unit test does not see where a build starts after a clear ended the one before | The test checks that a build passes the set indices in cyclic order from one start and the CAM groups in ascending order, and that a build which runs to its end leaves the next build the same start. A build ended by a clear or removal stops at a point that is not seen from outside, so the next build may start at any set index. |
| CI takes longer than ten minutes | A clean clone of the final tree ran `bash .ci/run` in 1,252 s (about 21 minutes) on the 8-core machine while unit syntheses shared it, and closed with 46 passed, 0 failed. `make ci` builds the top-level testbench once, with coverage counters, and runs each case once. The order-table unit test runs its full-size parts side by side and takes 278 CPU seconds for both builds and all runs (`make unit-order_table`). On two cores the run will take longer, because the unit tests, the case generation and the testbench build together take over 1,700 CPU seconds. |
| No four-state or gate-level simulation | Verilator is two-state, so the testbench's X checks cannot fire. Icarus was not run on RTL or on a netlist. |
| The mutant table is not the one the requirements ask for, and its run is unfinished | The table holds 25 one-line faults placed by reading the RTL, not 30 on lines drawn with shuf, half in control logic. One run of `make mutants` gave results for three: two killed and one survivor, `cfg_irq_clear` (an IRQ_STATUS clear wins over a set in the same cycle). It is not equivalent, and no case lands the clear in the cycle of a set, so it is a testbench weakness. The other 22 have no result, because each full-size testbench build took about 25 minutes on a shared machine. See "Deliberate test bugs" in the testbench note. |
| Place and route | `make pnr` is not written. |
| Full-size elaboration is outside CI | Yosys takes over 25 minutes on the full-size build, so `make elab` checks the small build and `make elab-full` is run by hand. |
