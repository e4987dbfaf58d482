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
generated code and leaves the design and the testbench as they are. It also
adds ``--coverage-user``, which counts the cover properties of the test plan
below. Every assertion and every check of the expected files therefore runs in
both builds.

``make ci`` builds only the coverage testbench and runs each case once on it.
The run keeps the exit code of each case beside its log in
``build/cov/logs``, and ``make cov-test`` then judges those logs by the rule
above and prints the same per-case lines, worst figures and closing
``N passed, M failed`` line as ``make tb-test``. A case whose log or exit code
is missing, or older than the binary or the stimulus file, fails. Both runs use
as many jobs as the machine has cores, and ``make tb-test`` starts the cases
with the longest stimulus first.

Test plan
---------

Every feature and corner case that the top-level cases must reach has a cover
point in ``dv/tb/qlb_tb_cover.sv``. The checker is bound into ``qlb_top`` and
listed in ``qlb_tb.f``, so the plain and the coverage build compile the same
sources. It reads port and RTL signals only, never the stimulus file, and keeps
the little state it needs itself: the last beat of every book, the last
accepted sequence of every feed, the last eight removed orders and the last
dispatch of every book and strike. Every point is a ``cover property`` that is
disabled during reset, except the reset point itself.

``make coverage`` reads the count of every point from the merged data of the
passing cases and prints one line per point, with its hits summed over the
cases and the number of cases that hit it. The run fails when:

* a point is never hit and is not listed in ``dv/cov/cover_known.txt``, which
  holds one point name and its reason per line;
* a point of the checker is missing from the data, or the data holds a point
  of the checker file that the checker no longer defines;
* an entry of ``cover_known.txt`` names no point;
* a case's data file is missing or a line of any data file cannot be parsed.

The line and branch target of 90% applies as before. A point hit only by a
failing case is not counted, because a failing case is not merged. Cover
properties of other checkers in the build are left out of the table.

A few points need a definition beyond their name:

* Beat points look at the level beats that carry no snapshot or completion
  record. The next slot of a book is its next such beat whose sequence follows
  on the same feed. A book is one-sided while exactly one side is empty and
  neither window flag is set.
* A book's refresh is running while its last dispatch carried the book's
  current stamp and left at most 8 cycles ago.
* A dispatch is in flight for 12 cycles, the depth of a delta lane.
* An order is at the window edge when its old or new price lies within one
  leaf word (64 ticks) of either end of the new or the old window.

The case column names the case that is meant to hit the point, and every one
of them does. Hits are the sum over all 50 cases of ``make coverage`` on seed
1, which hit all 51 points, so ``cover_known.txt`` lists none.

=================================  ================================================  =========================  ======
Cover point                        Shows                                             Case                         Hits
=================================  ================================================  =========================  ======
``cc_modify_across_after_delete``  A modify moves an order from behind the best to   corners                       184
                                   ahead of it, in the slot after a delete emptied
                                   the old best
``cc_strike_add_mid_change``       A strike or block is added in the slot of a mid   corners                        30
                                   change of its book
``cc_slide_edge_modify``           An order within 64 ticks of a window edge is      slide_edge_modify           5,040
                                   modified while its book slides
``cc_one_sided_recover``           A book that lost a side is two-sided again and    corners                        18
                                   its refresh dispatches
``cc_mid_return_refresh``          The mid returns to its value before the running   corners                       462
                                   refresh
``ot_fwd_resolve``                 An event reads the set that the walk step just    full_random                   145
                                   ahead of it resolves
``ot_fwd_write``                   An event takes the row of the event two           forwarding                 11,044
                                   operations ahead
``ot_fwd_written``                 An event takes the row of the event three         cover_forwarding               88
                                   operations ahead
``ot_fwd_cam``                     An event finds its order in the CAM, changed by   cover_forwarding               50
                                   the event just before
``ot_set_full``                    An add finds both sets full and goes to the CAM   errors                        281
``ot_cam_full``                    An add finds both sets and the CAM full (FULL)    errors                      6,154
``ot_unknown_id``                  A modify, delete or execute of an ID that is not  errors                          7
                                   live
``ot_double_delete``               A delete of an order that was deleted before      errors                          5
``ot_duplicate_add``               An add of a live ID                               errors                        177
``ld_fwd_distance1``               A ladder operation on the level of the operation  cover_forwarding              271
                                   one ahead
``ld_fwd_distance2``               The same, two ahead                               forwarding                  1,873
``ld_fwd_distance3``               The same, three ahead                             cover_forwarding            1,369
``best_empty_new_same_slot``       The best level empties and the slot's other       cover_readd_in_flight       9,466
                                   record is the new best
``best_empty_new_next_slot``       The best level empties and the next slot of the   review_best_cancel            528
                                   book sets a new best
``best_one_sided_enter``           A book becomes one-sided                          corners                       167
``best_one_sided_exit``            A one-sided book becomes two-sided or empty       corners                       230
``best_locked_enter``              A book becomes locked                             random_books                  622
``best_locked_exit``               A locked book is no longer locked                 random_books                  618
``best_crossed_enter``             A book becomes crossed                            random_books                  151
``best_crossed_exit``              A crossed book is no longer crossed               random_books                  145
``seq_gap_feed0``                  A sequence gap on feed 0                          cover_sequences                11
``seq_gap_feed1``                  The same on feed 1                                cover_sequences                 8
``seq_gap_feed2``                  The same on feed 2                                cover_sequences                 4
``seq_gap_feed3``                  The same on feed 3                                cover_sequences                 5
``seq_old_feed0``                  A sequence below the last accepted one on feed 0  cover_sequences                14
``seq_old_feed1``                  The same on feed 1                                cover_sequences                 4
``seq_old_feed2``                  The same on feed 2                                cover_sequences                 3
``seq_old_feed3``                  The same on feed 3                                cover_sequences                 1
``seq_dup_feed0``                  The last accepted sequence again on feed 0        cover_sequences                 5
``seq_dup_feed1``                  The same on feed 1                                cover_sequences                 1
``seq_dup_feed2``                  The same on feed 2                                cover_sequences                 1
``seq_dup_feed3``                  The same on feed 3                                cover_sequences                 1
``sch_restart_running``            A new ln S restarts a running refresh             restarts                    1,693
``sch_swap_running``               A bank swap is applied during a running refresh   swap_midrefresh                14
                                   of its book
``sch_readd_in_flight``            A removed strike is added again while its last    cover_readd_in_flight          10
                                   dispatch is in flight
``sl_accept``                      A slide is accepted                               slide_up_down                  76
``sl_refuse_unbound``              A slide is refused with UNBOUND                   slide_refused                   2
``sl_refuse_arg``                  A slide is refused with SLIDE_ARG                 slide_refused                   7
``sl_refuse_busy``                 A slide is refused with SLIDE_BUSY                slide_refused                  13
``sl_refuse_best``                 A slide is refused with SLIDE_BEST                slide_refused                   4
``sl_end_clear``                   A clear-book ends a pending slide                 slide_clear_remove             20
``sl_end_remove``                  An instrument removal ends a pending slide        slide_clear_remove             18
``sl_guard_empty``                 The guard leaves a slot empty while an event      slide_guard                    87
                                   waits
``port_lvl_full_stall``            The level port is not ready with 16 slot beats    cover_backpressure            303
                                   in its FIFO
``port_dlt_full_stall``            The delta port is not ready with its FIFO full    cover_backpressure            278
``rst_under_traffic``              Reset is asserted while a port carries a beat     reset                           1
=================================  ================================================  =========================  ======

The cases in ``dv/model/gen_cover_cases.py`` were added for the points that the
other cases missed or reached only by chance:

* ``cover_forwarding`` sends events on one order three and four cycles apart,
  and back-to-back events on orders that sit in the CAM.
* ``cover_readd_in_flight`` removes a strike, or its whole block, two to seven
  slots after a mid change, once the refresh has dispatched it, and adds it
  again in the next slot. The add rides on a second mid change, so that its
  forced first result differs from the call shown before it.
* ``cover_sequences`` gives every feed a duplicate, an old and a gapped
  sequence.
* ``cover_backpressure`` stops both consumers while a mid change refreshes 64
  strikes and 24 events fill the level FIFO. The events must fit in the level
  and input FIFOs, because the testbench reads the next ``B`` line only after
  every earlier beat has been accepted.

Some points are weaker than their names:

* ``ot_fwd_resolve`` is reached only by the random and slide traffic, because
  the set the walk visits in a given cycle is not known to the model.
* ``ot_double_delete`` only recognizes a delete of one of the last eight
  removed orders.
* The running-refresh and in-flight windows are fixed cycle counts, so a point
  that uses them can count a refresh that has just ended.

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
