Testbench and case files
========================

The top-level testbench (``dv/tb``) drives ``qlb_top`` from a stimulus file and
checks what leaves the block against expected files. The reference model
(``dv/model``) writes both kinds of file into ``dv/tests/cases/``, one set per
case, from the specification in the interface note. The testbench never
computes an expected value itself.

Every file is plain text, one record a line, fields separated by single
spaces. Numbers are decimal unless the field says hex, in which case they are
written without a prefix. A line starting with ``#`` is a comment.

Stimulus file (``CASE.stim``)
-----------------------------

Lines are executed in order. Event lines are sent through the feed-handler
model, host lines through the AXI4-Lite host model, and the two never overlap:
a host line waits until every earlier event beat has been accepted.

===============================================  =========================================
Line                                             Action
===============================================  =========================================
``E gap feed type side instr seq id price qty``  send one event beat ``gap`` idle cycles
                                                 after the previous one (0 is back to back).
                                                 instr and id are hex.
``W addr data resp``                             AXI4-Lite write (addr, data hex). resp is
                                                 0 for OKAY or 2 for SLVERR and is checked.
``R addr data mask``                             AXI4-Lite read (hex). ``rdata & mask`` must
                                                 equal ``data``.
``I n``                                          n idle cycles on the event port
``Q``                                            wait until both outputs have been idle
                                                 for 400 cycles
``B lvl dlt``                                    consumer ready probability in percent for
                                                 the level and delta ports from now on
``Z n``                                          assert reset for n cycles now, in the
                                                 middle of any traffic, then wait for
                                                 ``o_ev_tready``
``S rate``                                       check from now on that ``o_ev_tready``
                                                 never falls (rate 1) or stop checking (0)
``L seq first last``                             the first delta with stamp seq must leave
                                                 within ``first`` cycles and the last delta
                                                 of that stamp within ``last`` cycles of the
                                                 event beat with that sequence being accepted
``T feed seq limit``                             the slide applied in the slot of the event
                                                 with that feed and sequence must send its
                                                 completion record within ``limit`` cycles
                                                 of that event beat being accepted
``U feed seq limit``                             wait until that slide's completion record
                                                 has been received, and fail after
                                                 ``limit`` cycles
``G addr max name``                              AXI4-Lite read (addr hex) printed as figure
                                                 ``name``, which must not exceed ``max``
``P text``                                       print text in the log
===============================================  =========================================

Expected level file (``CASE.lvl``)
----------------------------------

One line per level beat, in order::

    seq book feed flags bid ask kind0 side0 price0 qty0 count0 tag0 status0 kind1 side1 price1 qty1 count1 tag1 status1

all decimal. A line ``RESET`` marks a ``Z`` line of the stimulus. The beats
received before the reset must be a prefix of the expected beats before the
marker, and checking resumes exactly after it.

Window slides add four kinds of line, all decimal. Snapshot and completion
records are not listed as beats, because they may come at any point after the
slide's command beat. The model gives the state of every entering level
instead.

======================================================  ==============================================
Line                                                    Meaning
======================================================  ==============================================
``SLIDE feed seq book base lo hi bid ask``              a slide accepted in the slot with this feed and
                                                        sequence, new base, entering range
                                                        ``[lo, hi)``, and 1 for each side that is built
``END feed seq end``                                    that slide was ended by the clear-book or
                                                        removal in the slot with sequence ``end``
``H feed seq side price at qty count``                  an entering level of a built side of that
                                                        slide holds qty and count after the slot with
                                                        sequence ``at``, until its next H line. A level
                                                        with no H line is empty.
``WAIT mask``                                           the next beat line may show the sides in mask
                                                        (1 bid, 2 ask) waiting
======================================================  ==============================================

The H lines of one level come together and in sequence order. The model writes
them for the whole slide, from its slot to the U line that waits for it or to
its end.

A book's slide runs from its command beat to its completion record. A beat of
the book whose sequence is at least the slide's, below the end of an ended
slide and, once the completion has been received, not above the completion's
sequence, is checked with these tolerances:

* A side in its WAIT mask may show best 0 with its empty and window flags set,
  in which case the locked and crossed flags are 0. Otherwise every best and
  flag is exact, and the window flags are 0.
* A level record of an entering level of a built side may be left out while
  the level is quiet, which is until its snapshot has been received or, once
  it has, for events up to the snapshot's sequence. A record left out for an
  event above the sequence of a snapshot received later is a failure.
* A record of such a level that is present before any snapshot marks the
  level as passed by the folds untouched. It must be exact, the level must
  have been empty before that event, every later record of the level must be
  present, and the level may then give no snapshot.

Every other record and beat is exact. A snapshot record must name the current
slide's book and feed, an entering level of a built side, a sequence from the
slide's own up to the newest one sent on the feed and below its end, and must
equal the level's H state at its sequence. Each level gives at most one
snapshot. The completion record must carry the new base, a sequence in the
same range, and come once, after the slide's snapshots. At that point every
level that holds orders at the completion's sequence must have given a
snapshot or be marked as passed untouched. A slide without an END line that
has no completion record at the end of the case is a failure.

The model writes a WAIT mask for each beat of a sliding book. A built market
side may always wait. Another built side may wait while it holds no live level
outside the entering range.

Expected delta file (``CASE.dlt``)
----------------------------------

===============================================  ========================================
Line                                             Meaning
===============================================  ========================================
``V stamp book gen bank strike call put``        a delta that may be emitted: if a beat
                                                 has this stamp and strike it must carry
                                                 exactly these values
``M stamp strike``                               this delta must be emitted (exact cases)
``F strike call``                                last delta emitted for the strike must
                                                 carry this call value at the end
``N strike``                                     the strike must emit nothing at all
``C stamp count``                                at most count deltas may carry this
                                                 stamp (a refresh stopped partway)
``RESET``                                        as in the level file, for deltas
===============================================  ========================================

Every received delta must match a ``V`` line, its stamp must be above the
previous stamp of its strike, and its call must differ from the previous call
emitted by the strike unless the delta matches an ``M`` line. A stamp that has
any ``M`` line is exact: the deltas received with that stamp must be exactly
its ``M`` lines, no more and no fewer. The model writes ``M`` lines only for
refreshes that cannot be restarted, because the next mid change of the book
comes after the refresh has ended. At the end every ``F`` must hold.

A waiting side takes the book's mid away, and the mid returns in a later slot
of the book with that slot's stamp. While a side of a sliding book may wait,
and in the first slot of the book after that, the model therefore writes ``V``
lines for every slot of the book at the book's current mid, and it writes no
``M`` lines for the book until the outputs have settled after that slot.

Expected error file (``CASE.err``)
----------------------------------

``D strike stamp error`` gives the model's absolute error of the fixed-point
call delta against the double-precision delta. The testbench reports the
maximum over the deltas it received.

Test and coverage runs
----------------------

``make tb-test`` builds the testbench and runs every case on it. A case passes
when its binary exits with code 0 and prints ``RESULT PASS`` with the case
name. ``make coverage`` builds the same sources with the same Verilator flags
and adds ``--coverage-line``, which adds line and branch counters to the
generated code and leaves the design and the testbench as they are. Every
assertion and every check of the expected files therefore runs in both builds.

``make ci`` builds only the coverage testbench and runs each case once on it.
The run keeps the exit code of each case beside its log in
``build/cov/logs``, and ``make cov-test`` then judges those logs by the rule
above and prints the same per-case lines, worst figures and closing
``N passed, M failed`` line as ``make tb-test``. A case whose log or exit code
is missing, or older than the binary or the stimulus file, fails. Both runs use
as many jobs as the machine has cores, and ``make tb-test`` starts the cases
with the longest stimulus first.

Soak cases
----------

The soak cases mix the features of the directed cases the way a trading day
does. Each one binds several books on several feeds, gives some of them strike
chains and then sends random traffic at one event every 2 cycles. About once
in 80 events the generator takes a host action before the next event. The
traffic of a book is made of adds, modifies that keep or move the price,
deletes and executes, priced at the best, deep in the book, within a few ticks
of a window edge or just beyond it. Now and then the only order of a best
level is deleted and, back to back, another order of that side is moved across
the old best. Rarer still are five back-to-back events on one order at a best
level, and ten adds whose IDs share both candidate sets, so that they fill both
sets and reach the CAM, followed by changes to each of them.

The host actions are:

* window slides up and down by up to 1,024 ticks at named sequences, some
  followed a few slots later by a second slide of the same book (refused with
  SLIDE_BUSY) or by a clear-book or removal that ends the slide, and slides of
  other books queued behind them;
* feed gaps followed by stale clears, old and duplicate sequences, RESYNC and
  a restart at a higher sequence, and events of unbound instruments;
* order errors (double delete, add of a live ID, zero quantity, execute above
  the live quantity), followed by a stale clear or a clear-book;
* removal of a trading instrument and the add of a new instrument and base on
  its book;
* bank swaps with new shadow parameters and a refused write to the active
  bank, strike and block adds (some refused with OWNER) and removals, all
  while the mids move;
* level and delta backpressure for a few hundred events;
* reads of registers that no event in flight can change, and calm points of
  400 idle cycles with the book and feed counters, STALE, BOUND, STATUS, the
  done registers, PRM_STATE, IRQ_STATUS and its clearing, COUNTER_CLEAR and a
  latency measurement.

=============  ==============  ======  ====================================
Case           Books (feeds)   Chains  Weighted towards
=============  ==============  ======  ====================================
soak_day       5 (3)           3       every action alike
soak_slides    4 (2)           2       slides, their collisions and clears
soak_reconfig  3 (2)           3       swaps, strike changes, errors
soak_feeds     8 (4)           4       gaps, old sequences, RESYNC, rebinds
=============  ==============  ======  ====================================

Measured with ``make tb-case`` on seed 1, one case at a time on a loaded
machine:

=============  ======  ======  ======  =========  =========
Case           Events  Slides  Cycles  Deltas     CPU time
=============  ======  ======  ======  =========  =========
soak_day       6,398   3       52,269  5,342      15.3 s
soak_slides    6,349   3       49,311  4,293      16.5 s
soak_reconfig  6,104   1       39,636  10,475     14.8 s
soak_feeds     4,891   2       39,220  3,650      11.8 s
=============  ======  ======  ======  =========  =========

Slides counts the slides that run to their completion record. The four cases
add about a minute of CPU time to each run of the suite.

Every case has its own seed in ``dv/model/gen_soak_cases.py``, and ``make
cases`` writes it with the others. The generator checks that its seed gave
every action the case is meant to mix, so a change of the generator that loses
one fails when the cases are written.

Timing and the model
~~~~~~~~~~~~~~~~~~~~

The model has no cycles, so the generator places an action only where the
interface note makes its outcome independent of timing:

* Every command is named. A FIFO is pushed only while the design cannot hold
  more entries than the model, which counts a command applied within the last
  100 cycles without backpressure as still queued.
* The model completes a slide only when the case waits for its completion
  record. A clear-book, a removal or a second slide of a sliding book is
  therefore placed within 150 cycles of the slide's slot, long before any
  build can finish, and counters are cleared and SLIDE_CNT and IRQ_STATUS read
  only while no slide runs.
* A slide that is to run to completion is started only while at least 3,000
  events of traffic are left (3,500 in ``soak_day``), one at a time (two in
  ``soak_slides``), and it is waited for, oldest first, once it has had them.
  A slide queued behind k others gets the limit of (k + 1) times 140,000
  cycles. Slides that a clear-book or removal ends can start at any point.
* PRM_STATE is compared in its owner fields only for a strike of an owned
  block, because the interface note defines them only for one.
* Feed f counts its sequences from f · 2^32 + 1, because the delta checker
  keys stamps and latency by sequence alone.
* An L line is written only for a refresh in which every strike of the chain
  changes, so the first dispatch gives the first delta. It bounds the first
  delta by 40 cycles and the last by 170, because a chain spread over sparse
  blocks can take longer than 36 + max(E, O).

``soak_slides`` keeps every slot that starts or ends a slide back to back with
the slot before it. The other three leave 40 idle cycles before such a slot,
which also drains the input FIFO.

Deliberate test bugs
--------------------

We measure how well the top-level cases find bugs by planting deliberate test
bugs (mutants) in copies of the RTL. Each one is a single slip of the kind a
reviewer could miss, such as an off-by-one in a range compare, a dropped
forward or a flag taken from the wrong condition, and each changes what the
design does, not only an assertion. The product RTL is never edited and has no
switch for any of them.

``make mutants`` (outside CI) reads ``dv/mutants/mutants.tsv``, which holds one
mutant a line: its name, unit, file, the cases to run (``all`` or a named
subset with its reason), the exact original text, its replacement and a
one-line description. For each mutant the runner:

* copies ``rtl/`` to ``build/mutants/<name>/rtl`` and replaces the original
  text, which must occur exactly once in the file;
* lints the copy with the Verilator command of ``make lint`` on the full build;
* builds the top-level testbench against the copy's ``qlb.f`` with the flags of
  ``make tb-build``;
* runs the cases, shortest first, and stops at the first one that fails.

Before that, every case is run on the unchanged RTL with the ``tb-build``
binary, and a case that fails there stops the run with an error. The times of
this run order the cases and set their wall-clock limits.

A mutant is killed when a case fails by a mismatch, an assertion or the cycle
watchdog. It survives when every case passes. It is invalid when the original
text does not occur exactly once, when the copy does not lint or build, or when
a case passes its wall-clock limit (five times its time on the unchanged RTL,
and at least 300 s) and no other case fails. A build error or a time-out is
never counted as a kill. The runner writes ``build/mutants/results.md`` with a
summary line, and keeps each result in the mutant's folder, where it is reused
while the row, the RTL, the testbench and the cases are unchanged.
``MUT_ONLY=name,name`` runs a subset of the table, and ``make mutants-report``
writes the results table from the kept results without running anything.

The table holds 25 mutants over every unit. One run of ``make mutants`` on seed
1 gave results for three of them, listed below. Twelve in all passed the lint
step, and none failed it. A fourth, ``sched_win_edge`` (the dirty rule leaves
ln S equal to the window top outside the window), had passed 37 of the 41 cases
when the run was stopped, with the four longest still running, so it has no
result. The other 21 have none either, because each build of the full-size
testbench took about 25 minutes on a shared machine and a build was started
only while 8 GB of memory was free. The run keeps its results, so a later
``make mutants`` continues from where this one stopped.

==================  ===========  ============================================  ========  =====================
Mutant              Unit         Bug                                           Result    Killing case
==================  ===========  ============================================  ========  =====================
ing_cmd_late        ingress      named book command applied one event late     killed    dr3_clear_after_add
ot_epoch_live       order_table  liveness ignores the book epoch               killed    dr3_clear_after_add
cfg_irq_clear       cfg          IRQ_STATUS clear wins over a set in the       survived
                                 same cycle
==================  ===========  ============================================  ========  =====================

``ot_epoch_live`` was caught by the ladder's order-count assertion (a level's
count went below zero) before any output mismatch.

Weaknesses
~~~~~~~~~~

``cfg_irq_clear`` is not equivalent, because a set that meets the clear is
lost, so a later read of ``IRQ_STATUS`` differs, and so does ``o_irq`` if the
bit is enabled. All 41 cases passed on it. The cases write ``IRQ_STATUS`` only
between bursts of events, and the model gives no cycle timing, so they meet the
collision only by chance. A test would have to land the write-one-to-clear in
the cycle that a count or command report sets the same bit, with no later set,
and read the bit back. That needs a known event-to-count latency at the top
level, or a unit test of ``qlb_cfg`` that pulses a count in the write cycle.

Reduced size, netlist and four-state runs
-----------------------------------------

The block is laid out at the reduced size of ``qlb_pkg`` (``QLB_REDUCED``):
2 books of 256 ticks, 8 sets a half with a 4-entry CAM, 64 strikes in blocks of
4, and shallower stream FIFOs. The model takes that size when ``QLB_SIZE`` is
``reduced`` (it is ``full`` by default), and ``make cases`` refuses to run at
any size but the full one. ``dv/model/gen_reduced_cases.py`` writes the case
``reduced_basic`` into ``build/reduced/cases``. It binds one book on each of
two feeds, gives both books a strike chain, moves the mids, sends random
traffic with and without backpressure, reads the counters and IRQ_STATUS, and
resets the block during traffic. Each feed counts its sequences from its own
block of 2^32, because the delta checker keys stamps by sequence alone.

The targets live in ``dv/xcheck/xcheck.mk`` and run outside CI, two jobs each
by default (``XC_JOBS``).

====================  ==========================================================
Target                What it runs
====================  ==========================================================
make reduced-test     the top-level testbench built with ``-DQLB_REDUCED`` on
                      the RTL, on every case in ``build/reduced/cases``
make gl-synth         the stock flow's synthesis of ``qlb_top`` with
                      ``syn/config.mk`` at the reduced size, into
                      ``build/reduced/synth``
make gl-test          the same testbench and cases on the netlist, in Verilator
make xcheck-rtl       the four-state check in Icarus on the RTL as Yosys
                      elaborates it
make xcheck-gl        the four-state check in Icarus on the netlist
====================  ==========================================================

The netlist is the one from ``make gl-synth`` unless ``GL_NETLIST`` names
another, such as the routed netlist of the layout. Both simulators take the
platform's cell models (``*RVT*.v`` and ``empty.v``) and the register-file
model in ``dv/asap7``.

The four-state check (``dv/xcheck/qlb_xcheck_tb.sv``) starts from a design
with no initial value anywhere, in which every flop and RAM word holds X. It
runs the event, host, idle, quiet, backpressure and reset lines of a case's
stimulus, with random ready on both output ports. From the end of the first
reset it checks on every falling edge that the control outputs are known
(``o_ev_tready``, ``o_lvl_tvalid``, ``o_dlt_tvalid``, every AXI4-Lite ready
and valid, and ``o_irq``), and that the payload of a valid beat, read data and
write responses are known. It also checks that the control outputs are known
after the first edge with reset asserted. It compares no value, because the
Verilator runs do that. A run that sends no event, receives no level beat or
reads no register fails, and so does one in which the register-file model
prints an assertion message.

Icarus 13 does not parse the RTL, even with ``-g2012``. It stops on assignment
patterns with member names, packed-array parameters and part-selects of a
function result. ``make xcheck-rtl`` therefore runs the RTL as Yosys
elaborates it (``read_slang``, ``proc -noopt`` and ``write_verilog``, with
Yosys's own cell library for the cells that ``write_verilog`` leaves as
instances). No optimization runs, but the processes become multiplexers, so an
unknown condition gives X where an RTL simulator would take the ``else``
branch. The RTL run is therefore closer to the netlist than to an RTL
simulation, and it has no assertions, because ``-DSYNTHESIS`` leaves them out.

Measured on seed 1 at the reduced size, on a loaded machine:

==================  ========================================  ======  ======  ===========  ======  =====
Target              Design                                    Result  Cycles  Level beats  Deltas  Reads
==================  ========================================  ======  ======  ===========  ======  =====
make reduced-test   RTL                                       pass    10,723  216          136     52
make xcheck-rtl     RTL as Yosys elaborates it                pass    10,726  216          108     52
make xcheck-gl      ``make gl-synth`` netlist, 358,355 cells  pass    10,726  216          108     52
==================  ========================================  ======  ======  ===========  ======  =====

In both four-state runs every control output was known from the first edge
with reset asserted and stayed known to the end. The two testbenches draw
their ready patterns differently, so their cycle and delta counts differ. The
``make gl-synth`` netlist holds 40 register-file macros and 52,210 flops,
because the RAMs of at most 4,096 bits stay in flops, and ``make xcheck-gl``
took 24 minutes of wall clock on it.

``make gl-test`` has no result yet. Verilator was still elaborating that
netlist when it was stopped after 50 minutes at 3.6 GB, and a build from the
same netlist flattened onto the Liberty functions of its cells ran out of
memory at 6.9 GB on the shared machine. A netlist whose small RAMs also map
to macros, such as the layout's, has far fewer cells and is the one to try
next (``make gl-test GL_NETLIST=...``).
