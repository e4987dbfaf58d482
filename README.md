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

## Release 1.0

This is release 1.0 of the block, and its VERSION register (0x03C) reads
0x00010000. Every feature of the customer's requirements is in the RTL and is
tested at the top level. "Requirement trace" in the testbench note names the
cases of each requirement, and the few interface rules that the top-level host
model cannot drive (write strobes, `o_irq`'s value, counter saturation) are
tested by a unit testbench and two proofs. No data corruption or hang is known.
Five known issues miss a requirement in part, each under a stated condition,
and Known issues gives their figures:

- the slide guard can stall the input when every slot carries a price-moving
  modify on the side being folded;
- a side being built by a slide reports empty, with its window flag, until its
  entering levels are exact;
- random order IDs fill the table before 65,536 orders, at 44,868;
- the block is timed at 450 MHz in ASAP7 before placement as a whole, but
  after routing, with hold checked at the ports, for some units only, because
  the ladder and the order table have no closed layout;
- the level proof is bounded at 13 steps and does not reach a slide's folds,
  which the same checker follows in every simulation instead.

| Part | Content |
| --- | --- |
| RTL | `rtl/qlb.f`: the eight units with their submodules, the package, the RAM wrapper and its ASAP7 mapping |
| Interface | `doc/interface.rst` and the C header `sw/include/qlb_regs.h`, which `make lint-regs` checks against each other and against qlb_cfg |
| Verification | the reference model, 84 top-level cases, seven unit testbenches, 13 SymbiYosys proofs and 31 deliberate test bugs |
| Implementation | the ASAP7 synthesis and timing flow and the layout config of the reduced build |
| Feed handler | `qlb_fh_top`, a block of its own with A/B line arbitration and gap recovery, whose event output drives the event input (see Feed handler) |

This tree changes the release RTL of `qlb_top` in four places:

- the order table's row pipeline is the module `qlb_ot_rows` beside the walk,
  with the same logic, so that each can be laid out on its own;
- the best tracker sends a bests-only token for a book whose bests a fold or a
  window flag moves outside its own slots, so a mid that a fold brings back is
  refreshed at once (interface note, When a strike is refreshed);
- the scheduler skips blocks whose rail strikes are clean for the mid, and its
  block queue became two dispatch slots for every book, which the books take
  in turn, a pair each, with a new refresh's first block picked and sent ahead
  of the turns, so a new refresh is not held behind the blocks of other
  refreshing books;
- the ladder's fold check reads a level's quantity and count as unsigned.

The SDC also gained minimum port delays, so hold is checked at every port and
unit boundary (see `syn/README.rst`, Constraints).

## Features

- Normalized order events on a 128-bit AXI4-Stream port, one event a beat
  (add, modify, delete, execute, clear-book) with feed sequence, instrument and
  side in TUSER, from four feeds. The beat's data ends at a flop without logic.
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
  sequence, saturating error counters, an interrupt and a read-only VERSION
  register.

The ports, formats, arithmetic and registers are specified in
`doc/interface.rst`. The C register header is `sw/include/qlb_regs.h`.

## Layout

| Folder | Content |
| --- | --- |
| rtl/ | RTL, with the file lists `rtl/qlb.f` and `rtl/qlb_fh.f` (the feed handler, in `rtl/fh/`) |
| dv/model/ | transaction-level Python reference model and case generator |
| dv/tests/cases/ | stimulus and expected files, written by the model at build time (`make cases`) and not kept in git |
| dv/tb/ | directed top-level testbench |
| dv/unit/ | unit testbenches of the hardest units |
| dv/cov/ | coverage report and its exclusion and known-miss lists |
| dv/mutants/ | table of deliberate test bugs and its runner |
| dv/fh/ | the feed handler's model and case generator, top-level testbench, unit testbenches and system case |
| dv/xcheck/ | four-state reset check and the reduced-size and netlist targets |
| dv/asap7/ | simulation model of the register-file macro and the RAM mapping test |
| formal/ | SymbiYosys proofs at the small size, and in `formal/murphi/` the feed handler's protocol models |
| syn/ | ASAP7 synthesis, timing and elaboration scripts, and the layout config in `syn/pnr/` |
| doc/ | interface, design review and testbench notes, and the feed handler's interface and design notes |
| sw/include/ | register headers of both blocks |
| scripts/ | generators of the two constant tables and the register-map check |

## Running

The test command is `make ci`. `.ci/run` installs the Python packages and
ccache, checks that the tools are on the path and then calls it. It runs
`make coverage` and, beside it in a second make at a lower priority,
`make lint`, `make elab`, the unit testbenches, `make formal`, `make mutants`
and the feed handler's `make fh-sys`, and then `make fh-cov-test` and
`make cov-test`, whose `N passed, M failed` line ends the output. The coverage
build and cases of `qlb_top` are the longest chain of the run, so the other
goals take the cores that it leaves idle. Every Verilator build goes through
ccache when it is installed, which spares the deliberate test bugs most of
their rebuilds. `make coverage`, `make formal` and `make mutants` take in the feed
handler as well (see Feed handler). The coverage build is the top-level
testbench with the same flags, Verilator's line and branch counters and the
test plan's cover points (`dv/tb/qlb_tb_cover.sv`) added, so every check and
every bound formal checker runs in it. CI therefore builds the testbench once
and runs each case once, and `make cov-test` judges that run exactly as
`make tb-test` judges its own (see "Test and coverage runs" in "Testbench and
case files").

| Target | What it runs |
| --- | --- |
| make lint | Verilator -Wall and slang on the full and the small build, Verible's format on every RTL file (`lint-format`), and the register maps of the interface note, the header and qlb_cfg against each other (`lint-regs`) |
| make test | unit testbenches and every top-level case in `dv/tests/cases` on the plain testbench build |
| make unit | the unit testbenches alone (the add queue's among them), with the event, slide, full-table and epoch-wrap parts of the full-size order-table test run side by side |
| make cov-test | the per-case results and worst figures of the last `make coverage` run |
| make elab | Yosys reads the whole small and full-size builds and checks each for latches, loops and multiple drivers (undriven nets are Verilator lint errors), and `syn/event_port.py` checks what every event input bit of the small build passes through before its first flop; `make elab-full` runs the full-size part alone |
| make coverage | line and branch coverage of the RTL and the hit count of every cover point of the test plan, over every top-level case |
| make cases | writes the cases from the model (run first by `make test` and `make coverage`) |
| make capacity | order-table capacity measured by the model |
| make accuracy | fixed-point delta against SciPy's norm.cdf over random draws, in the model |
| make formal | SymbiYosys proofs at the small size, side by side, one log each in `build/formal` |
| make mutants | deliberate test bugs on lines drawn with shuf, each applied to its own copy of the RTL and run against one unit test |
| make synth | ASAP7 synthesis bottom-up (each unit alone, then the top with the units as black boxes) and pre-placement timing of the whole block (outside CI); `SYN_TOP=<unit>` runs one unit |
| make pnr | the stock OpenROAD flow on the reduced build, unit by unit from `syn/pnr/config.mk` and the block's SDC, with the report of each unit (outside CI); `make pnr-<unit>` lays out one unit and `make pnr-synth-<module>` synthesizes one module at that size |
| make reduced-test | the top-level testbench built at the reduced size, on the cases that the model writes at that size (outside CI) |
| make gl-synth, make gl-test | synthesis of the whole block at the reduced size, and the same testbench and case on that netlist (outside CI) |
| make xcheck-rtl, make xcheck-gl | the four-state reset check in Icarus, from X, on the RTL as Yosys elaborates it and on the netlist, with every output beat judged against the model, and the netlist's beats compared with the RTL run's (outside CI); `make xcheck-fault` runs it on a copy of the netlist with one gate changed, which must fail |

## Measured results

Every figure below was measured by the target in its last column. The
top-level cases, latency figures, unit tests, coverage, proofs and test bugs
were measured on this tree, and so was the synthesis of the whole block
(`make synth`). The netlist and four-state runs and the accuracy and capacity
figures are of the release RTL and were not run again, and so is every layout
figure that the layout row does not give for this tree. A Yosys equivalence check of the
flattened order table, before against after its split, proved every point at
the small and reduced sizes (run by hand, not a make target). The top-level figures come from `make tb-test`, which prints
the worst of each figure over all cases after the per-case lines, and the
coverage run of `make ci` gives the same figures. The model figures come from the Python
reference model.

| Figure | Requirement | Measured | Measured by |
| --- | --- | --- | --- |
| top-level cases | every case passes | 84 passed, 0 failed, of 84 cases | the coverage run of make tb-test's cases in .ci/run |
| event beat to first delta, event inputs registered | at most 40 cycles | 40 cycles, the worst over every case that measures it, among them latency_every_book and latency_many_books with five to fifteen other refreshes | the coverage run of make tb-test's cases in .ci/run |
| event beat to last delta of a 256-strike chain (128 even, 128 odd) | at most 170 cycles | 166 cycles | make tb-test (deltas, restarts) |
| chain of 136 even and 120 odd strikes | about 172, from 36 + max(E, O) in the interface note | 174 cycles | make tb-test (unbalanced_chain) |
| chain of 200 even and 56 odd strikes | about 236, from 36 + max(E, O) in the interface note | 238 cycles | make tb-test (unbalanced_chain) |
| sustained input with no backpressure | one event every 2 cycles | o_ev_tready never fell | make tb-test (random_books, dr1_named_commands, reconfig_load, release_bursts) |
| maximum delta error, sigma*sqrt(T) >= 0.005 | at most 1.0e-4 | 3.4e-5 on the deltas received | make tb-test |
| maximum delta error over 195,167 model draws | at most 1.0e-4 | 3.7e-5 | make accuracy |
| orders in one book before the first refusal | 65,536 live orders | 65,568 with sequential IDs, 44,868 with random IDs | make capacity |
| window slide with 65,568 live orders at one event every 2 cycles | at most 140,000 cycles, no input stall | 43,712 cycles, o_ev_tready never fell | make tb-test (slide_capacity) |
| window slide with 65,404 entering orders, a fifth of the events price-moving modifies on the sliding side | at most 140,000 cycles, no input stall | 70,464 cycles, o_ev_tready never fell | make tb-test (slide_full_entering) |
| slots left empty by the guard when every event is a price-moving modify on the folding side | listed limitation | 87 slots left empty for 171 folds (142 stall cycles) | make tb-test (slide_guard) |
| slide walk of a full table | | 65,579 cycles for 65,568 adds | make unit-order_table |
| rebuild add queue against its own cycle model | | 145,304 checks at full size, 140,586 at the small size and 129,291 at the reduced size, 0 failed | make unit-ot_addq |
| RTL line and branch coverage of the top-level cases | 90% | lines 98.6% (726 of 736), branches 96.3% (1,117 of 1,160), over 84 cases | make coverage |
| functional cover points of the test plan | every point hit, or listed with its reason | 51 of 51 hit, none listed | make coverage |
| deliberate test bugs, 30 on drawn lines and 1 placed, each against one unit test | every survivor gets a test or is shown equivalent, at most two waived | 30 killed, 1 survived and waived (slide_started_reset), 0 errors; with the feed handler's 31 in one pool of one job a core, 206 s in the CI run below | make mutants |
| formal proofs | every proof passes | every task of the 13 proofs passed (28 tasks) | make formal |
| worst setup slack before placement, slow corner, units alone at full size | at least 0 ps at 450 MHz, and 222 ps (10% of the period) by the block's own rule | 329.0 ps (ladder), 363.0 ps (scheduler), 553.2 ps (order table), 627.3 ps (mid and log), 762.2 ps (best), 865.0 ps (delta), 927.3 ps (ingress), 1,356.1 ps (cfg), every unit mapped with the flow's speed script. The scheduler has 560,819 cells and 64 macros, and its worst path is the block-wide strike update | make synth, make synth SYN_TOP=qlb_sched |
| worst setup slack before placement, slow corner, whole block | at least 0 ps at 450 MHz | 343.3 ps (1,424,549 cells, 2,538 RAM macros, no failing endpoint; worst path in the ladder's slide age matrix, worst between units 651.8 ps from the order table to the ladder), in 86 min 49 s with 2 unit runs side by side | make synth |
| event inputs before their first flop | data bits through multiplexers only (interface note) | every bit passes, deepest i_ev_tvalid path 6 cells | make elab |
| full-size elaboration | no latch, loop or multiple driver | 0 problems on 121,627 cells, in 1 min 13 s and 1.1 GB | make elab-full |
| plain testbench build | within 10 minutes | 8 min 52 s with 4 compile jobs (10 min 23 s of processor time), beside a synthesis, a layout and a second testbench build | make tb-build |
| order table at the reduced size | | 43,584 cells with 20 macros, with a 16-entry rebuild add queue, laid out as two tops: `qlb_ot_rows` with 28,265 cells and the 20 macros, and `qlb_ot_walk` with 15,371 cells | make pnr-synth-qlb_order_table, make pnr-synth-qlb_ot_rows, make pnr-synth-qlb_ot_walk |
| reduced-size cases on the RTL | | 2 passed, 0 failed (reduced_basic: 216 level beats, 138 deltas, 10,721 cycles; reduced_slide: 3 slides, 141 level beats, worst slide 74 cycles) | make reduced-test |
| control outputs known after reset from X, RTL as Yosys elaborates it, reduced size | every control output known | known from the first edge in reset through 10,726 cycles (224 events, 52 register reads) | make xcheck-rtl |
| netlist against the RTL run and the model, reduced size | every control output known, the RTL run's beats, cycle included, and every beat and register read as the model expects | every control output known from the first edge in reset through 10,726 cycles, on 241,852 cells with 50 macros (the netlist before the 16-entry add queue of the reduced order table; make xcheck-rtl was rerun on the RTL after it and passed), and 802 beat lines the same as the RTL run, cycle included (224 events, 216 level beats, 107 delta beats with 138 deltas, 52 reads, 201 write responses), all as the model expects, worst delta error 3.1e-5, in 18 min 47 s | make gl-synth, make xcheck-gl |
| the netlist comparison with one gate of the level path changed | fails | fails at the first differing level beat, cycle 86 (best bid 1101 for 1100) | make xcheck-fault |
| layout at the reduced size, unit by unit | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, with delays on all ports | On this tree, with minimum port delays, so hold is checked at every port: qlb_delta closes with 31,497 of 31,497 nets routed, 0 violations, setup 596.8 and 1,184.4 ps, hold 84.3 and 15.7 ps at WC and BC, and hold from its inputs 173.8 and 77.3 ps (31,099 cells, 6 macros, 3,973 of them hold buffers, utilization 42.7%, 1 h 23 min, 10.1 GB). qlb_ingress closes with 29,737 of 29,737 nets routed, 0 violations, setup 588.1 and 997.7 ps, hold 101.0 and 48.7 ps, hold from its inputs 149.6 and 64.6 ps (29,565 cells, 5,668 hold buffers, utilization 45.6%, 1 h 23 min, 9.0 GB). qlb_cfg closes with 13,759 of 13,759 nets routed, 0 violations, setup 1,063.1 and 1,452.8 ps, hold 89.5 and 44.0 ps, hold from its inputs 89.5 and 47.6 ps (13,621 cells, 1,569 hold buffers, utilization 44.1%, 35 min, 5.1 GB). qlb_best closes with 36,488 of 36,488 nets routed, 0 violations, setup 655.1 and 1,197.0 ps, hold 69.0 and 15.7 ps, hold from its inputs 172.7 and 74.0 ps (36,157 cells, 2 macros, 8,937 hold buffers, utilization 47.1%, 2 h 7 min, 10.7 GB). qlb_mid_log closes with 11,853 of 11,853 nets routed, 0 violations, setup 636.8 and 1,265.9 ps, hold 67.7 and 35.5 ps, hold from its inputs 67.7 and 35.5 ps (11,756 cells, 680 hold buffers, utilization 41.3%, 1 h 23 min, 4.2 GB). qlb_sched closes with 49,240 of 49,240 nets routed, 0 violations, setup 48.3 and 741.1 ps, hold 64.5 and 30.0 ps, hold from its inputs 181.6 and 72.5 ps (48,904 cells, 4 macros, 7,292 hold buffers, utilization 44.1%, 3 h 0 min, 15.4 GB). Its worst setup path at WC runs from an input port through the hold buffers of the port hold repair to an output port. The ladder and the order table have no closed layout (see the known issues) | make pnr-qlb_delta, make pnr-qlb_ingress, make pnr-qlb_cfg, make pnr-qlb_mid_log, make pnr-qlb_best, make pnr-qlb_sched |
| CI run of `bash .ci/run` on a clean clone | aim of 30 minutes | Passed in 17 min 47 s on a clean clone of this tree before its last notes commit, with nothing else running. The longest task was the sched_order prove, at 17 min 37 s. It gave 84 and 100 top-level cases passed in the coverage runs with latency_leading_skipped failing as listed, every unit test passed, 48 proof tasks passed, and 61 of 62 test bugs killed and 1 waived (206 s) | .ci/run |

## Formal proofs

`make formal` runs the SymbiYosys proofs on the small build (2 instruments,
64 ticks, 16 orders, 8 strikes). Every checker is also bound into the
full-size top-level testbench, so `make test` and `make coverage` run its
properties as concurrent SVA on every case. `formal/README.rst` lists every
assumption, what each harness leaves out and why each depth was chosen. The
results are those of `make formal` in the CI run on the final tree.

| Proof | Property | Unit | Kind | Result |
| --- | --- | --- | --- | --- |
| level | a symbolic level's aggregate equals the sum of the orders the order table holds live at it, with clears, removals and slides free | qlb_order_table and qlb_ladder | bounded, depth 13 | pass, covers reached (a fold at step 25) |
| best | the tracker's best is the ladder's true best 4 cycles earlier, and every token carries it, slides free | qlb_ladder and qlb_best | bounded, depth 13, each side | pass, covers reached |
| best_search | the search returns the best of the occupancy it was sent | qlb_best_search | k-induction, each side | pass |
| commit | the N-th accepted beat is the N-th slot and gives exactly the ladder operations of its order's state, slides, commands and credits free | qlb_ingress and qlb_order_table | bounded, depth 15 | pass, covers reached |
| ot_commit | every slot leaves the order table exactly once, 4 cycles later, slide requests free | qlb_order_table | k-induction | pass |
| delta_beat | every beat carries the book, bank, generation and stamp of its dispatch | qlb_delta | pdr | pass |
| delta_bank | every parameter word a lane consumes is the newest accepted write of its dispatch's bank, fixed for its generation | qlb_sched and qlb_delta | bounded, depth 20 | pass, covers reached |
| sched_order | the dispatch rules of a strike: stamp order, one book, forced first result, one delta a stamp | qlb_sched | bounded, depth 15 | pass, covers reached |
| delta_stamp | each strike's stamps strictly increase at the delta port under those rules, backpressure free | qlb_delta | bounded, depth 21 | pass, cover reached |
| sched_bound | a dirty strike is dispatched within 8 cycles of its refresh start | qlb_sched | bounded, depth 24 | pass, cover reaches 7, no wait of 8 within the depth |
| delta_port | a result reaches the change filter 13 cycles after dispatch, and its beat leaves within 4(n + 1) cycles with ready once in 4 | qlb_delta | bounded, depth 25 | pass, covers reached |
| cfg_count | every error counter saturates at 0xFFFFFFFF and clears on COUNTER_CLEAR, a count meeting a clear leaves 0, an IRQ source beats its clear, and o_irq is the enabled status | qlb_cfg | k-induction, depth 6 | pass, covers reached from reset and from a free state |
| guard | a slot is left empty after GUARD slots without a free ladder cycle, and GUARD = 0 counts 256 | qlb_ladder_guard | k-induction, depth 6 | pass, covers reached |

sched_bound and delta_port together give the bound of 22 + K(n + 1) cycles
from a refresh start to the delta port that the interface note states.

## Feed handler

The feed handler (`qlb_fh_top`) is a block of its own, with its own file list
(`rtl/qlb_fh.f`), package, interface note (`doc/fh_interface.rst`), register
header (`sw/include/qlb_fh_regs.h`) and tests. It takes one exchange feed on
two redundant multicast lines, keeps the first copy of every message, fetches
what both lines lost from a retransmission server and gives up on a gap only
after a stated time, counting what was lost. Its event output is `qlb_top`'s
event input, beat for beat. It reuses the project's FIFO and RAM wrapper and
nothing else of `qlb_top`.

```
 line A ──► qlb_fh_line ─┐ heads        ┌────────────┐ takes  ┌─────────────┐ chunks ┌──────────────┐
 line B ──► qlb_fh_line ─┼─────────────►│ qlb_fh_arb ├───────►│qlb_fh_reader├───────►│ qlb_fh_decode├──► event AXIS
 replay ──► qlb_fh_line ─┘ ◄── reads ───┴─────┬──────┘        └─────────────┘        └──────────────┘
                                              │ N, gap, loss
 AXI4-Lite ──► qlb_fh_cfg ◄── counters ── qlb_fh_recover ──► request AXIS
```

- Lines A and B at one 64-bit beat every cycle with no TREADY, and a replay
  line R with TREADY, each into a ring of four interleaved RAM banks (8,192
  words on A and B, 2,048 on R) with a descriptor FIFO for a buffer full of
  the smallest book packets.
- Framing checks as each packet arrives: header length, session, the message
  walk against the count and the packet end, the 1,472-byte limit, TKEEP and
  the frame flag, with a counter per reason and line. Buffer space is released
  in packet order.
- A decision on all three line heads every 2 cycles: duplicates are popped
  unread, one packet is taken from its first undelivered message, A before B
  before R, and the next sequence N moves to its end.
- Gap recovery: confirmation at once on both lines or after ARB_WAIT on one,
  requests of up to REQ_MAX messages in chunks with no wait, a progress timer
  with retries, and a loss declared on retries used up, on recovery disabled
  or by the hold guard on the words and descriptors held behind the gap.
- A decoder that walks one message a cycle from a 32-byte window fed four
  words a cycle, skips non-book and unknown messages with counters, and numbers
  events with the block's own sequence, which skips one number at each loss and
  resync so that `qlb_top` counts exactly one gap there.
- AXI4-Lite registers with 64-bit pairs, saturating counters per line and per
  block, the last lost range and an interrupt.

The arbitration and recovery rules were model-checked in Murphi before their
RTL was written (`make model`, described in `formal/murphi/README.rst`). Its
three counterexamples changed the interface note and are directed tests. A
reset of the feed handler alone loses what it held and restarts its event
sequence at EVENT_BASE, so before it is enabled again EVENT_BASE is written
above the sequence that `qlb_top` expects next on the feed, and `qlb_top`'s feed
is not resynced. `qlb_top` then counts one gap and marks the feed's books stale
(the feed handler's interface note, Resync and reset).

This is release 1.0 of the feed handler, and its VERSION register reads
0x00010000. Its proofs, coverage and deliberate test bugs run in CI with
`qlb_top`'s, its netlist passes the netlist and four-state runs at the
reduced size, and each of its seven units closes its layout at 450 MHz with
hold checked at its ports (see Measured results). A
release review of its RTL found one fault, a count of waiting skips that could
wrap behind a stalled consumer, which is fixed (see the design review note,
Feed handler release review). Known issues lists what misses a requirement:
the whole-block layout below 40,000 cells, and the latency of a packet whose
first book message follows skipped ones.

| Target | What it runs |
| --- | --- |
| make lint | also Verilator -Wall on the full and reduced feed handler and slang on it (`lint-fh-*`), and the feed handler's note, header and qlb_fh_cfg in `lint-regs` |
| make elab | also the feed handler through Yosys with the same latch, loop and driver checks (`elab-fh`) |
| make fh-test | the feed handler's top-level cases of `dv/tests/cases/fh`, written by the model's generator (`make fh-cases`), one case with `make fh-case CASE=<name>` |
| make fh-coverage, make fh-cov-test | line and branch coverage of `rtl/fh` and the hit count of every cover point of the feed handler's test plan over every case of `dv/tests/cases/fh`, on the testbench built with Verilator's line and branch counters (part of `make coverage`), and the per-case results of that run, which CI takes as the feed handler's test run |
| make unit-fh_arb, make unit-fh_decode, make unit-fh_cfg | the unit testbenches of the arbiter with recovery, of the decoder and of the registers, each against its own model (part of `make unit`) |
| make formal-fh_* | the feed handler's eight proof files at its small size (part of `make formal`), whose checkers are also bound into every top-level case |
| make fh-gl-synth, make fh-gl-test | synthesis of the feed handler at the reduced size, and its top-level testbench on that netlist and on the RTL at the reduced size with the cases of FH_GL_CASES, 13 by default, each run judged against the model and each case's two runs' beats compared cycle for cycle; `make -j2` runs two at a time (outside CI) |
| make fh-xcheck-rtl, make fh-xcheck-gl | the four-state reset check of the feed handler in Icarus, from X, on the RTL as Yosys elaborates it and on the netlist, with two short cases (xcheck_basic, and xcheck_drops with the drops and a resync), every output beat and register read judged against the model, and the netlist's beats compared with the RTL run's (outside CI); `make fh-xcheck-fault` runs xcheck_basic on a copy of the netlist with one gate changed, which must fail |
| make mutants-fh | the feed handler's 31 deliberate test bugs alone (`make mutants` runs them with `qlb_top`'s in one pool of jobs, `make mutants-top` runs `qlb_top`'s alone) |
| make fh-sys | the feed handler into `qlb_top`, both at the reduced size, against both models |
| make model | the two Murphi models of arbitration and recovery (outside CI, Debian package rumur) |
| make synth SYN_TOP=qlb_fh_top | ASAP7 synthesis and pre-placement timing of the feed handler at full size, or of one of its units (outside CI) |
| make pnr-qlb_fh_decode, make pnr-qlb_fh_arb, ... | layout of one unit of the feed handler at the reduced size, from the project's layout config and SDC, with `qlb_fh_line_r` for line R (outside CI, see `syn/README.rst`) |

Every figure below was measured on this tree by the target in its last
column, except where a row names the tree before the skip count fix.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| top-level cases | every case passes | 100 passed, 0 failed, and latency_leading_skipped failed as listed in the known issues | make fh-test |
| line and branch coverage of `rtl/fh` over every top-level case | 90% of lines and of branches | 99.6% of lines and 100% of branches, with the exclusions of `dv/fh/cov/exclusions.txt` | make fh-coverage |
| cover points of the feed handler's test plan | every point reached | 67 of 67, none listed as a known miss | make fh-coverage |
| proofs at the small size | every task passes | 8 proof files, 20 tasks passed: order, accounting, progress and registers by induction, ring ownership by induction on the 16-word line with and without TREADY, the 64-word A and B ring bounded at 18 steps, the event sequence bounded at 9 steps in the small and reduced builds | make formal |
| deliberate test bugs, 30 on drawn lines and 1 placed, each against one unit test or a list of top-level cases | every survivor gets a test or is shown equivalent, at most two waived | 31 killed, 0 survived, 0 errors, none waived (make mutants in CI). The 30 drawn ones took 462 s alone with 4 jobs (make mutants-fh), before the placed row was added | make mutants, make mutants-fh |
| both lines at one beat every cycle, output ready | no backpressure, no drop | 0 drops on A and B (dual_rate_skew0, dual_rate_skew_a_lags, dual_rate_skew_b_lags) | make fh-test |
| identical lines at full rate with skews of 0, 700 and 3,000 cycles | every message once, in order, no request | exact against the model, no request | make fh-test (dual_rate_*) |
| last beat of an in-order packet on an idle block to the first event's TVALID | at most 16 cycles | 14 cycles for a packet that starts with a book message (latency_idle), and 49 cycles where the first book message follows skipped ones (latency_leading_skipped, a listed known failure) | make fh-test (latency_idle, latency_leading_skipped) |
| events a cycle at the output during a backlog | one a cycle | 1.0 | make fh-test (event_rate) |
| messages a cycle through the decoder on clear-book, add and mixed book messages | one a cycle | 1.0, 1.0 and 1.0 | make unit-fh_decode |
| a backlog of 3,000 cycles at full line rate held behind a gap | drains while both lines keep arriving | drained exactly, no drop | make fh-test (drain_behind_gap, fh3_lead_loss) |
| request after confirmation | within 4 cycles | 3 cycles | make fh-test (answer_late) |
| confirmation after opening, one line, ARB_WAIT 2,000 | within ARB_WAIT + 16 | 2,000 cycles | make fh-test (gap_one_line) |
| longest time without N moving while a gap is confirmed, REQ_RETRIES 3, REQ_TIMEOUT 10,000 | at most 40,016 cycles | 40,003 cycles | make fh-test (answer_none) |
| unit testbenches | every case passes | 34 passed, 0 failed (arbiter with recovery), 13 passed, 0 failed (decoder), 3 passed, 0 failed (registers) | make unit-fh_arb, make unit-fh_decode, make unit-fh_cfg |
| netlist at the reduced size | | 68,572 cells with 18 register-file tiles | make fh-gl-synth |
| control outputs known after reset from X, RTL as Yosys elaborates it and netlist, reduced size | every control output known, every beat and read as the model expects, the netlist's beats those of the RTL run | known from the first edge in reset through 4,869 cycles of xcheck_basic (134 events, 1 request, 60 reads) and 5,683 cycles of xcheck_drops (103 events, 60 reads) on both, all as the model expects, and 244 and 204 beat lines of the netlist the same as the RTL run's, cycle included, with netlist runs of 121 s and 145 s | make fh-xcheck-rtl, make fh-xcheck-gl |
| the netlist comparison with one gate changed | fails | fails at the first differing event, edge 556 (order ID bit 0) | make fh-xcheck-fault |
| netlist and RTL in Verilator on 13 cases, reduced size | the model's events, requests and registers, and the same beats | 13 passed, 0 failed on both, 515,074 cycles in all, 47,708 beat lines the same, cycle included, and 1,118 s of netlist run (10 minutes with -j2) | make fh-gl-test |
| feed handler into `qlb_top` with single-line losses and one lost gap | both models match, one GAP and the stale flag in `qlb_top` | 2 cases on 2 seeds passed, GAP 1 and STALE 0x3 | make fh-sys |
| protocol models | no error, no deadlock, within 5 minutes each | message model 9,314,778 states in 67 s, pipeline model 7,395,061 states in 186 s | make model |
| worst setup slack before placement, slow corner, units alone at full size | at least 222 ps at 450 MHz | 804.9 ps (line), 847.0 ps (arbiter), 903.2 ps (decoder), 1,028.6 ps (recovery), 1,213.7 ps (reader), 1,442.5 ps (registers), the arbiter and decoder on this tree and the others on the tree before the skip count fix, which left their logic as it was | make synth SYN_TOP=qlb_fh_<unit> |
| feed handler at full size | at least 222 ps at 450 MHz | 730.8 ps (line R, from `i_r_tdata` to its TREADY), 110,108 cells and 216 register-file tiles, every unit at 730.8 ps or more, on the tree before the skip count fix (not run again) | make synth SYN_TOP=qlb_fh_top |
| layout at the reduced size, unit by unit | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, with delays on all ports | On this tree, with minimum port delays, every unit closes with every net routed and 0 violations. Setup at WC and BC, hold at WC and BC, hold from the inputs at WC and BC: qlb_fh_decode 127.2 and 1,179.2, 102.9 and 49.9, 133.5 and 59.5 ps (25,628 cells, 1 h 17 min, 8.4 GB); qlb_fh_cfg 1,097.4 and 1,426.9, 86.8 and 44.9, 86.8 and 44.9 ps (13,538 cells, 45 min, 4.9 GB); qlb_fh_line 468.7 and 1,196.3, 99.4 and 24.7, 116.3 and 54.2 ps (9,747 cells, 6 macros, 30 min, 4.7 GB); qlb_fh_line_r 365.9 and 1,125.6, 90.1 and 23.8, 90.1 and 44.0 ps (9,796 cells, 6 macros, 32 min, 4.7 GB); qlb_fh_arb 450.1 and 920.6, 34.5 and 29.5, 34.5 and 29.5 ps (6,136 cells, 19 min, 4.0 GB); qlb_fh_recover 868.8 and 1,385.3, 36.7 and 28.3, 36.7 and 28.3 ps (4,524 cells, 12 min, 2.6 GB); qlb_fh_reader 745.0 and 1,221.2, 27.1 and 23.8, 27.1 and 23.8 ps (3,974 cells, 17 min, 2.6 GB) | make pnr-qlb_fh_cfg, make pnr-qlb_fh_line, make pnr-qlb_fh_line_r, make pnr-qlb_fh_arb, make pnr-qlb_fh_recover, make pnr-qlb_fh_reader, make pnr-qlb_fh_decode |

## Known issues

No known issue corrupts data or hangs the block. The first column of each row
says whether it misses one of the customer's requirements.

### Limitations of the design

| Issue | Misses a requirement | Figure and reason |
| --- | --- | --- |
| The guard stalls the input | yes, the "no input stall" of a window slide (use case 3), under this traffic only | When every slot carries a price-moving modify on a side that still has folds, the guard leaves a slot empty, and the input FIFO fills at one event every 2 cycles. slide_guard measured 87 slots left empty for 171 folds and 142 stall cycles (make tb-test). This is the only input stall a slide causes. slide_capacity never stalled, and slide_full_entering, where a fifth of the events are such modifies, left no slot empty. |
| A side can report empty during a slide | yes, "top of book stays exact throughout" (use case 3), for the side being built | A side being built reports empty with its window flag, and the book's deltas are held, while its overlap has no live level or, on the side the window moves past, until its first fold. That side is built only if it held an order beyond the window edge when the slide was accepted. The flag tells the consumer that the side is not exact. |
| A side's window flag can trail its last fold by two cycles | no, the interface note allows a waiting side until the completion record | The window flags read the book's slide state two cycles late, so that a slot's flags never include the next slot's slide or clear. A market side whose folds have all finished while it still holds no live entering level can therefore report waiting for up to two cycles longer. |
| Random order IDs fill the table before 65,536 orders | yes, 65,536 live orders, for random IDs | make capacity places 44,868 orders with random IDs and 65,568 with sequential IDs before the first refusal. An order can go only to its set in each half, and a set holds 4 ways, as the specified 16,384 sets of 4 ways and 32-entry CAM give. A refused add is counted as FULL and marks the book stale, as use case 4 asks. |
| Command reports rely on a fixed lag | no | `qlb_cfg` delays ingress command reports by the four cycles the ladder takes to report a slide (`BCMD_REPORT_LAG`), so that BCMD_DONE follows slot order. A change in the order-table or ladder latency must change it, and an assertion fires if it drifts. |
| Reserved sched kinds are accepted | no, the interface note reserves them | Kinds 5 to 7 of SCMD_PUSH are queued, do nothing and report status OK. |

### Implementation

| Issue | Misses a requirement | Figure and reason |
| --- | --- | --- |
| Place and route does not close | yes, 450 MHz in ASAP7 is shown before placement for the whole block, and after routing with hold checked at the ports for six units only | The reduced build (2 books of 256 ticks, 8 sets a half, 64 strikes, shallower stream FIFOs) was 241,852 cells with 50 register-file macros (make gl-synth, before the order table's rebuild add queue was cut to 16 entries at that size), so `make pnr` lays the block out unit by unit. With minimum port delays in the SDC, `qlb_delta`, `qlb_ingress`, `qlb_cfg`, `qlb_best`, `qlb_mid_log` and `qlb_sched` close on this tree (make pnr-qlb_delta, make pnr-qlb_ingress, make pnr-qlb_cfg, make pnr-qlb_best, make pnr-qlb_mid_log, make pnr-qlb_sched). The scheduler keeps 48.3 ps of setup slack at WC, on a port-to-port path that the port hold repair lengthened (see `syn/README.rst`). Three runs of `qlb_ladder` (two of an earlier tree and one of the release RTL) reached the detailed route and were stopped or killed there, the last after 1 h 16 min with 5,259 violations at 60% of its second iteration and 387.4 ps of setup slack after global route, so the ladder needs more room around its 18 tiles. The order table is laid out as two tops, `qlb_ot_rows` with 28,265 cells and the 20 macros and `qlb_ot_walk` with 15,371 cells (make pnr-synth-qlb_ot_rows, make pnr-synth-qlb_ot_walk), neither of which has been run. A walk step's scan address passes from one to the other and back in one cycle, and each half of that path is timed only against its port budget. See `syn/README.rst`. |
| RAM wire share is scaled, not measured, at full size | no | After routing at the reduced size, `qlb_best`'s leaf RAMs lost at most 90 ps (read data) and `qlb_delta`'s RAMs at most 106 ps (parameter read data), 327 ps (parameter write data) and 134 ps (last-delta address). Scaled by the square root of the full-size tile count, the delta's parameter write data keeps 330 ps of its 1,933.5 ps before placement, the smallest margin, so no RAM path was re-registered (see `syn/README.rst`). No full-size array has been placed. The ladder's figures are from global route only: address and enable nets lost 320 to 610 ps, write data at most 379 ps and read data at most 242 ps. |

### Feed handler

| Issue | Misses a requirement | Figure and reason |
| --- | --- | --- |
| The feed handler is laid out unit by unit | yes, the plan's layout of the whole feed handler below 40,000 cells | At the reduced size the whole feed handler has 64,285 cells with 18 register-file tiles (make pnr-synth-qlb_fh_top), with its event FIFO cut to 4 entries there (79,257 with 16 entries), past the 40,000 cells up to which a block is laid out whole, because the decoder, the registers and the lines keep their logic at every buffer size. It is therefore laid out unit by unit, and the whole layout below 40,000 cells is missed with that figure. Every one of its seven units closes at 450 MHz on this tree with delays on all its ports, minimum delays included, so hold is checked at the ports (see Measured results). No path between units is timed after routing. The whole feed handler is timed before placement (make synth SYN_TOP=qlb_fh_top, 730.8 ps at full size). See `syn/README.rst`. |
| Ring ownership of lines A and B and the event sequence are proved to a depth | no, the proofs state their depths | `fh_ring` and `fh_ring_r` prove ring ownership by k-induction on the line unit at 16 words, without and with TREADY, so across any number of wraps, with invariants of the line's pointers, descriptor queue and outstanding takes that the same induction proves. The 64-word ring of lines A and B is proved only to 18 steps (task `bmc` of `fh_ring`), short of the 64 beats that a wrap needs at that size, where the wrap is checked by the 16-word induction of the same unit and by the same checker in simulation. `fh_evseq` is bounded at 9 steps. In the reduced build (task `reduced`) the 4-entry event FIFO fills at step 7, inside the proof, but the 16-entry FIFO of the small and full-size builds fills only in the cover task and in simulation. The ring proofs take the line check's walk and session verdicts as free, and the event sequence proof assumes the reader's chunk framing (see `formal/README.rst`). |
| The progress proof holds for small settings | no | `fh_progress` proves the gap bounds by induction for ARB_WAIT and REQ_TIMEOUT up to 15 cycles with up to 15 retries, and for ARB_WAIT and REQ_TIMEOUT of 0 with any number of retries. With both limits at 31 the proof took 4 min 29 s, over the time a task may take in CI. The same checker runs in every top-level case at the case's settings. |
| The loss counters are proved in two parts | no | `fh_account` proves that every loss the arbiter reports covers exactly its jump of N, and `fh_regs` that GAPS_LOST, MSGS_LOST, LOST_FIRST and LOST_COUNT follow the reported losses. The two are joined at the arbiter's loss outputs. |
| Rules the top-level host cannot reach | no | The top-level cases read held and live 64-bit high words under traffic (`wide_hold_traffic`), reset values, unmapped words during traffic, STATUS during open gaps (`status_gap`), writes with low strobes on every writable 32-bit register and SESSION_HI, and a read and a write of one register at once (`meet_read_write`), each against the model. A counter clear meeting a count and an IRQ clear meeting a new source are swept one cycle a round (`meet_counter_clear`, `meet_irq_clear`), and a read after each round may return the model's value for the write before or after the count. The ports do not show the cycle in which a count reaches its register, so a counter that reads 1 after meeting its clear in one cycle cannot be told from a count one cycle later. That rule, writes of a 64-bit low word with a strobe low, and saturation at 2^32 counts are tested only by `make unit-fh_cfg` and the `fh_regs` proof. That an IRQ bit stays set when its clear meets a new source is shown by the cover point `host_irq_clear_held` in `make fh-coverage`, not by a read, and IRQ clears meeting LOST or OVERFLOW are not made. Line R's overflow drop, which R never makes because it lowers TREADY instead, is the one coverage point left unreached. |
| Walk timing the top-level cases cannot see | no | A decoder whose walk waits a cycle for the chunk behind a message that ends in the head chunk gives the same events, requests and register values at the ports of `qlb_fh_top`, and its latency stays inside 16 cycles, because the reader sends a packet's chunks in consecutive cycles. The top-level cases judge timing only against the targets, so no case of `make fh-test` fails on it (the placed test bug `fh_dec_fit_offset`). The decoder unit testbench's `hold` case checks when the walk takes each message (make unit-fh_decode). |
| The latency target is missed behind skipped messages | yes, 16 cycles from the last beat of a packet to its first event | The decoder walks one message a cycle, as planned, and a message that runs on past the next 32-byte chunk takes about a cycle for each chunk boundary it crosses. A packet whose first book message follows n skipped messages (non-book or unknown types) of up to 32 bytes therefore gives its first event 12 + n or 13 + n cycles after its last beat, by the phase of the arbiter's decisions: 44 and 45 cycles for 32 skipped messages, 60 and 61 for 48, 76 and 77 for 64. A skipped message takes at least 8 bytes, so a 1,472-byte packet holds at most 180 of them ahead of an 8-byte clear-book, which gives 192 and 193 cycles. These figures were measured by `make fh-case` on cases written for the purpose, which are not in the suite. In the suite, `latency_leading_skipped` takes 49 cycles behind trade messages of up to 1,172 bytes and stays as a known failure (make fh-test). A packet that starts with a book message takes 14 cycles (latency_idle). |
| The feed handler's netlist runs a chosen set of cases | no | `make fh-gl-test` runs 13 generator cases written again at the reduced size: a reset under traffic, two kinds of resync, every drop reason, overflow, both hold guards, retries with a loss after the last, a retried request answered twice and backpressure on `o_ev`. `make fh-xcheck-gl` runs two short four-state cases (xcheck_basic and xcheck_drops, 4,869 and 5,683 cycles), because Icarus runs the netlist at about 30 cycles a second. The other generator cases, the loose and stress cases are not run on a netlist. Two cases with a long consumer stall (fh4_hold_stall, fh1_answer_twice) cannot be written at the reduced size, because the model does not follow that backpressure. The four-state testbench takes no reset under traffic, host read during traffic or consumer stall. `make fh-xcheck-rtl` runs the RTL as Yosys elaborates it, so a front-end fault common to it and synthesis is caught only by the model check. The measure probes of the testbench resolve on the netlist only because synthesis keeps the hierarchy. |
| A packet ahead on R holds the answers behind it | no, the interface note states it | A head on R whose sequence is above N is held, so a packet sent unasked far ahead on R keeps the answers queued behind it from being taken. By the rules of the interface note, a gap below it then closes only through late copies on A or B or as a loss after the retries, and N passing the held head makes it a duplicate. |
| A session change can count a lost range | no, the plan asks for it | After a SESSION_HI write, a new baseline above the old N counts [old N, baseline) as lost, although the new session's sequences do not continue the old ones. |
| The pipeline model has little time margin | no | `make model` ran the pipeline model in 186 s of its 300 s limit at a load average of 7 to 10, and an earlier run under `nice` at a load average of 15 stopped the message model at the limit (see `formal/murphi/README.rst`). |

### Verification

| Issue | Misses a requirement | Reason |
| --- | --- | --- |
| The netlist is tested on one case in Icarus only | no | `make xcheck-gl` runs `reduced_basic` on the netlist from X and judges every beat against the model and the RTL run, but the slide rules of the top-level checkers are not applied (that case has no slide), and the L, F and C rules are never exercised. The RTL run goes through the same Yosys front end as synthesis, so only the model check would catch a front-end fault common to both. `make gl-test` (Verilator on the netlist) did not finish elaborating an earlier 358,355-cell netlist in 50 minutes and was not run on this release. |
| The four-state check runs at the reduced size, and on the RTL through Yosys | no | Icarus 13 does not parse the RTL, even with -g2012, so `make xcheck-rtl` runs the RTL as Yosys elaborates it (`read_slang`, `proc -noopt`, `write_verilog`), without assertions. Its multiplexers give X where an RTL simulator would take an else branch. Verilator, which runs every other case, is two-state. |
| The stamp proofs assume the best tracker's fold rule | no | The environment of sched_order, delta_bank and sched_bound lets a bests-only token carry the newest sequence of its book's feed again, as the best tracker sends it, provided the token leaves the mid of a book that has one as it is (`m_bests_mid`). That is the tracker's rule that a fold changes a book's bests only by ending a side's wait, when the book has no mid. No proof shows the rule. The testbench checks it in every case, and the refresh it brings is run by refresh_fold_mid, soak_slides and the slide cases. With the token free to change a mid, sched_order fails `a_same_stamp` at step 11 with two dispatches of a strike under one stamp and two ln S, whose results the delta port could emit as two beats with one sequence. The fold check of the ladder is not in any proof either, because the proofs read the RTL with its assertions for simulation left out, and it is tested by the ladder unit test and fold_full_level. |
| The sched_order proof runs over the time of a CI task | no | The prove task passes depth 15 in 16 min 18 s in `make -j3 formal` at a load of 5 to 9, twice the 8 minutes a task may take in CI, and step 14 takes most of it. Run on its own on the same RTL it took 10 min 48 s with the environment from before bests-only tokens could repeat a sequence and 19 min 37 s with the current one, at loads of 5 to 30. CI starts it first. In the idle CI run of this tree it took 17 min 37 s, and the whole of `.ci/run` 17 min 47 s. |
| The level proof does not reach a slide's folds | partly, the proof "a symbolic level's aggregate equals the sum of its live orders" is bounded and leaves out folds | `level` is bounded at 13 steps, the most that decides within the CI budget (step 13 alone ran over 10 minutes with yices, and bitwuzla and boolector were no faster). A slide accepted in the first slot is still in its walk at step 13, so rebuild adds, quiet sums and folds are checked only by the same checker bound into the testbench, which tracks every level of every case. Its cover task reaches a fold at step 25. No assumption removes a feature. |
| Stamp order and the dirty-strike bound are each two proofs | no, together they give the stated bound | `sched_order` and `delta_stamp`, and `sched_bound` and `delta_port`, are joined at the dispatch port, because a run of qlb_sched and qlb_delta together did not reach a second beat of a strike within 5 minutes. `delta_bank` starts at the scheduler's host write port, because with qlb_cfg and its AXI4-Lite handshakes in the model its cover was not reached within 28 steps. The bound holds for a refresh that starts with the delta unit idle and no sched command queued, while the host is quiet (`m_quiet`), and is checked for refreshes that start by step 14. In the testbench the bound checker follows one strike a case (strike 0, or the one in the case's plusargs file) with the full-size bound of a 4,096-strike chain and does not count cycles in which the delta consumer holds the credits, so it finds a strike that is never dispatched, not a late one. The quiet cases keep the block idle long enough for it to fire, and a planted fault that never dispatches the followed strike fails both of them. |
| Formal proofs that read internal signals | no | The best, commit, level, delta and cfg_count checkers read a few internal signals of their units through `bind`, so a rename there must be followed in the checker. The best proof cuts the level and snapshot FIFO storage, so the bests and flags of a beat at the level port are not in it. The commit proof takes the sequence verdict and subscription match from the slot, and a FULL refusal from the table's count. |
| Corners that no directed test forces | no | A slide dropped in the cycle of a rebuild add was hit 5 times in the small ladder unit test and never at full size. The drop and arm decode rely on the active and the oldest waiting book being pending, which assertions check in simulation only. A scheduler host write no longer checks a dispatch in its own cycle, because the lane reads its parameters a cycle later, and no test aims at that cycle. The soak generator assumes a slide cannot finish within 150 cycles of its slot and a command leaves its FIFO within 100 idle cycles. |
| The order-table unit test does not see where a build starts after a clear ended the one before | no | The test checks that a build passes the set indices in cyclic order from one start and the CAM groups in ascending order, and that a build which runs to its end leaves the next build the same start. A build ended by a clear or removal stops at a point that is not seen from outside, so the next build may start at any set index. |
| The walk cases cannot see the add queue's depth | no | The slide walk cases aim at the rebuild add queue from the ports, and only walk_clear_queued is built to clear its book while the queue is full. Nothing at the ports shows the depth, so the full and empty queue and its epoch drops are checked directly by `make unit-ot_addq`. |
| Interface rules the top-level host cannot drive | no | The host model writes all four byte lanes with address and data together and never backpressures a response, and the model has no cycles. Write strobes, split address and data, `o_irq`'s value, and a count or IRQ source meeting its clear are therefore tested by `make unit-ingress_cfg` and the `cfg_count` proof, and counter saturation and GUARD = 0 by the `cfg_count` and `guard` proofs only. SLIDE_STATUS bits 16 and 23:20 are not followed by the model and are masked in every read. A level with more than 65,535 orders or a quantity of 2^48 or more has no test. |
| make mutants | no | With one job a core both tables ran in 559 s in `.ci/run` beside the other targets (1,178 s with 4 jobs before). The unit builds take most of each mutant's 19 to 155 s. `slide_started_reset` is waived, because the reset value of `started_r` never reaches an output (eqy proved 374 of 375 partitions and fails on `started_r` itself). `slide_older_row` and `pick_prefix_or` are caught at full size only, because two books cannot show them. |
| Some cover points use fixed windows | no | A running refresh is a dispatch of the book's current stamp within 8 cycles, and a dispatch is in flight for 12 cycles. `ot_fwd_resolve` is reached only by random and slide traffic, and `ot_double_delete` recognizes a delete of one of the last eight removed orders only. See "Test plan" in the testbench note. |
