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
emitted by the strike unless the delta matches an ``M`` line. Every ``M`` line
has a ``V`` line, which names its book. A stamp is exact for each book that
has an ``M`` line with it: the deltas of that book received with the stamp
must be exactly its ``M`` lines, no more and no fewer. Another book can take
the same stamp when a fold brings its mid back (see below). The model writes ``M`` lines only for
refreshes that cannot be restarted, because the next mid change of the book
comes after the refresh has ended. At the end every ``F`` must hold.

A waiting side takes the book's mid away. The mid returns either in a later
slot of the book, with that slot's stamp, or when a fold or the completion
ends the wait between slots. The book's new bests then reach the mid unit as a
slot's would, and the refresh carries the sequence of that snapshot or
completion beat, which is the newest accepted sequence of the book's feed. While
a side of a sliding book may wait, and in the first slot of the book after
that, the model therefore writes ``V`` lines at the book's current mid for
every slot of the book and for every other accepted event of its feed.

The model applies the fold update when the case waits for the completion
record, the latest point at which the wait can end. A refresh of a book that
may wait stays pending until then. When no event of the book's feed was
accepted after the book's last slot, the fold's stamp is that slot's
sequence, however early the fold came. The book's deltas are then known from
the completion on, so the refresh becomes exact and the book gets its ``F``
lines. An event of the feed accepted within a few cycles of the completion
record can still give the fold its stamp, so the case leaves 40 idle cycles
after the ``U`` line before the next event. When an event of the feed came
after the book's last slot, the book stays unknown until its next slot, which
gives no ``M`` lines.

Expected error file (``CASE.err``)
----------------------------------

``D strike stamp error`` gives the model's absolute error of the fixed-point
call delta against the double-precision delta. The testbench reports the
maximum over the deltas it received.

Plusargs file (``CASE.args``)
-----------------------------

Plusargs that one case needs, separated by spaces, such as
``+fv_bound_strike=N``. ``run_cases.py`` and ``make tb-case`` add them after
the run's own plusargs. The model writes the file for every case, and most
hold only the header.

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
as many jobs as the machine has cores. They start the cases listed in
``dv/tests/long_cases.txt`` first, in its order, because some of the longest
runs have short stimulus files (``mid_sweep`` takes the most processor time of
all from 3,327 stimulus lines), and then the rest, longest stimulus first.

Each case is limited to 900 s of its own processor time and 3600 s of wall
clock. The processor limit is set on the case's process as ``RLIMIT_CPU``, so a
loaded machine, which stretches the wall time of a case, does not bring it
nearer its limit. The wall-clock limit stops a case that no longer uses the
processor but does not exit. A case stopped by either limit fails with a line
that names the limit (for example ``FAIL processor-time limit of 900 s
reached, case stopped``). The line is also written to its log, and the limit
to its exit-code file, so ``make cov-test`` reports it the same way. The cycle
watchdog of the testbench remains the main hang detector. ``make tb-test`` and
``make cov-test`` end with the processor and wall time of the case that used
the most processor time, which shows the margin left to the limit.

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
of them does. Hits are the sum over the 50 cases of ``make coverage`` on seed
1 before the slide walk cases were added, which hit all 51 points, so
``cover_known.txt`` lists none. The 76 cases of the release suite hit all 51
too, in the coverage run of ``make ci``.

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

The first case of ``dv/model/gen_review_cases.py`` was added for the
design-review row of a slide with 65,536 entering orders, which had no test
that would fail without its fix. ``slide_full_entering`` fills one book with 65,500 orders of
sequential IDs, 65,404 of them asks in the 2,048 ticks above the window, and
slides the window up by 2,048. 70,000 events then arrive at one every 2 cycles
on that book. A fifth of them move an ask to another price, which takes both
ask ladder cycles of its slot. Orders are deleted and added again one at a
time. With more of them deleted at once, an earlier re-add can take the way a
later one needs, and the model then refuses it. The T line bounds the completion record at 140,000 cycles, and the
S line checks ``o_ev_tready`` from the slide to the end of the traffic, past
the completion.

We ran it on the ``make tb-build`` binary on seed 1, once through
``run_cases.py`` and once directly with the same plusargs, on the shared
machine. Both runs passed with the figures below, and GUARD_CNT read 0. A
copy with its T limit cut to 50,000 failed with ``slide late``.

===================  =======  =======  =============  =============
Case                 Events   Cycles   Slide          CPU time
===================  =======  =======  =============  =============
slide_full_entering  135,500  280,936  70,464 cycles  190 s, 199 s
===================  =======  =======  =============  =============

``slide_own_events`` slides book 0 up by 128 with an immediate command
carried by its own add, with 6 bids and 6 asks entering above the old top, 6
asks beyond them and 12 orders below the base. The only events that follow are
10,000 of book 0, one every 2 cycles under the rate check, half of the new
prices in the entering range, so fold beats and the book's slot tokens
alternate at the level port. A clear, a new market and four mid moves follow
for deltas. The best tracker's owed check (``a_owed_served``) must hold
throughout.

Best and commit checkers in the testbench
-----------------------------------------

The checkers of the best, best_search, commit and ot_commit proofs are
compiled into the testbench and bound into the full-size design, so their
assertions run in every case. Verilator has no symbolic constants, so two of
them take another form in simulation:

* the best checker has one instance for each book and side instead of a
  symbolic book;
* the commit checker keeps every accepted beat in a queue, and compares each
  slot with the oldest, instead of keeping the N-th beat. It keeps every live
  order in an associative array keyed by book and order ID, instead of the
  state of one symbolic order, so the ops of every slot are checked.

The assumptions of the proofs act as checks there.

Delta and scheduler checkers in the testbench
---------------------------------------------

The delta and scheduler checkers of the formal proofs are bound into
``qlb_top`` by ``dv/tb/qlb_tb_bind_delta.sv``, so every case runs them at full
size. The bank, stamp and dispatch-rule checkers follow every strike and keep
their state in arrays indexed by strike. The bound checker follows one strike,
strike 0 unless ``+fv_bound_strike=N`` is given, and the port checker follows
one dispatch lane at a time, the next one whenever the last has left. The
``m_*`` assumptions run as checks of what the design and the testbench give,
with four exceptions where the testbench does not keep the proof's
environment:

* the cases name sched commands for another feed, bind a book again to
  another feed and resync feeds, all of which the interface note allows, so
  ``m_token_feed``, ``m_seq_rises`` and ``m_scmd_feed`` are assumed in the
  proofs only and are not checked in simulation;

* the consumer model holds ``i_dlt_tready`` low for any number of cycles, so
  the port checker drops a watched beat when the consumer stalls past
  READY_GAP instead of assuming ``m_ready``;
* the host model does not keep quiet while a strike waits, so the bound
  checker drops a wait that a host push or write meets instead of assuming
  ``m_quiet``;
* the small-build bound of 8 cycles does not hold at full size, so the bound
  checker runs with 2,112 cycles, the dispatch time of a 4,096-strike chain
  at two strikes a cycle plus 64. It finds a dirty strike that is never
  dispatched, not a late one;
* the bound assumes a delta consumer that drains, and the consumer model can
  hold every delta credit for thousands of cycles, so the bound checker does
  not count the cycles in which the scheduler holds fewer credits than lanes.

Because a Q line ends after 400 idle cycles, the bound checker can only fire
in a case that leaves the block alone for longer than 2,112 cycles.
``dv/model/gen_quiet_cases.py`` writes two such cases. Each sends single mid
changes while the engine is idle, with every sched FIFO empty and every delta
credit back, and follows each one with ``I 3000``, no events and no host
lines. The generator stops with an error unless the followed strikes are dirty
at the new mid and the refresh is exact, and the ``M`` lines check the same
refreshes.

================  ==========================================================
Case              Content
================  ==========================================================
quiet_chain       book 0 with a chain of 384 strikes in blocks 0 to 23, 192
                  in each lane, and four mid changes that leave strike 0
                  inside its window
quiet_far_strike  book 5 on feed 2 with a chain of 336 strikes, block 0 and
                  blocks 140 to 159, and five mid changes that take strike
                  2345 (lane 1, block 146) from the low rail into its window,
                  to the high rail, back into the window, to the low rail
                  and in again, while strike 0 stays inside its window
================  ==========================================================

``quiet_far_strike`` has ``+fv_bound_strike=2345`` in its plusargs file, so
every run of it follows strike 2345 and ``quiet_chain`` follows strike 0.

Both cases were run on a copy of the RTL in which the live mask of
``qlb_sched_disp`` leaves out strikes 0 and 2345, which are then never
dispatched. Each run stopped in its first quiet section on
``qlb_tb.u_dut.u_fv_sched_bound.a_dispatch_bound``, before the end-of-case
delta checks. That held for ``quiet_far_strike`` with and without
``+fv_bound_strike=2345``. On the same copy ``unbalanced_chain``, whose chain
also holds strike 0, failed only on its missing ``M 20 0`` and ``F 0`` lines.

On the unchanged RTL both cases pass, and ``quiet_far_strike`` also passes
with ``+fv_bound_strike=2345``. Measured on seed 1 with the binary of
``make tb-build`` and the plusargs of ``make tb-case``, two cases at a time,
at a load average of about 14 on the 8 cores:

================  ======  =======  ======  ========
Case              Events  Cycles   Deltas  CPU time
================  ======  =======  ======  ========
quiet_chain       30      41,404   1,920   22.6 s
quiet_far_strike  28      42,126   2,016   22.6 s
================  ======  =======  ======  ========

The quiet sections take 12,000 and 15,000 of these cycles and the reset
sweep 8,192.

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

Level sums
~~~~~~~~~~

The checker of the level proof (``formal/qlb_fv_level.sv``) also runs in every
case. ``dv/tb/qlb_tb_bind_level.sv`` binds it into ``qlb_top``, where its
``m_*`` properties check that ingress and the best tracker keep the slot and
fold-credit rules the proof assumes. At full size a sum over the 65,536 RAM
entries each cycle would be too slow, so in simulation the checker keeps a
shadow of every level at once in an associative array keyed by book, side and
price. It follows each row write of the order table against a copy of the RAM,
each change of a CAM entry and each epoch advance, which empties the book, and
applies every change 4 cycles late, in step with the ladder. The level and
leaf words of the ladder are copied from its write-back stage.

Every level record and fold snapshot is checked against the shadow. The
level state is compared for each level that the shadow or a ladder write
changed in that cycle, and for every level of a book whose epoch advanced,
under the rules of the proof. Both checks are concurrent assertions of one
expression each (``a_level_record`` and ``a_level_state``), a form that
Verilator runs as it is, and a failure also prints the level with both values.
The checker prints
``figure level_shadow records=N levels=M`` at the end of a case, with the
number of records and level states it compared. On a copy of the RTL whose
rebuild RAM adds one to every sum, ``slide_up_down`` stops at its first fold
snapshot on ``a_level_record``.

Stress cases
------------

The stress cases of ``dv/model/gen_stress_cases.py`` aim at the places where a
block like this hangs or loses data. They keep to the timing rules of the soak
cases, and every expectation comes from the model. Each feed counts its
sequences from f · 2^32 + 1, except where a case runs a feed to the top of the
sequence range.

==================  ==========================================================
Case                Aimed at
==================  ==========================================================
stress_trickle      both output ports at 1 to 5 percent ready for thousands of
                    cycles while events are offered at one every 2 cycles, with
                    slide builds and bank swaps in flight, then the rate check
                    with bursts of 16 beats
stress_cmd_fifos    the book and sched FIFOs of all four feeds filled with
                    named commands, refused when full or out of order, then
                    one beat past every named sequence, old, BAD_TYPE and
                    RESYNC beats, immediate commands behind named ones and a
                    full sched FIFO behind a delta port at 5 percent
stress_slide_many   a slide on each of the 16 books in consecutive slots, a
                    busy refusal, clear-books and removals of queued slides,
                    a book with one side empty, an empty book, a window with
                    orders only outside it and shifts of 4,032 ticks up and
                    down
stress_reset        reset in a slide walk, 20 cycles into a 256-strike
                    refresh, for one cycle with both ports at 2 percent and
                    commands queued, and with one slide building and one
                    queued, each followed by the register state and trading
stress_table        four set pairs and the CAM filled back to back, deletes and
                    adds 0 to 3 cycles apart, one ID on two books, adds into
                    the entries of a cleared or removed book, and random IDs
                    confined to 32 set indexes
stress_wrap         bank generation past 255, sequences up to 2^63 - 1 with
                    named commands at the top, level totals above 32 bits and
                    every IRQ source but SLIDE_DONE with a clear behind it
stress_seq_top      the sequences of stress_wrap, up to 2^64 - 1
stress_guard        GUARD at 1, at 0 (256 slots) and changed during the folds
                    of a slide under price-moving modifies, a slide ended by a
                    clear-book in its own slot, and a removal and add of a
                    sliding book in the slots after it
stress_refresh_all  a mid change of a random book in every slot, on 16 books
                    with a chain each, with the delta port at 2 percent and in
                    bursts of 16 slots over every book
==================  ==========================================================

The 140,000-cycle limit of a slide holds at one event every 2 cycles, so a
slide built behind a stalled level port is given 1,000,000 cycles. That limit
finds a hang but not a slow build. The counters cannot be brought near 2^32 in
simulation, and ``o_irq`` is not seen by the testbench, so neither is checked
here.

We ran each case once on seed 1 with the binary of ``make tb-build``, four at a
time beside a synthesis and a layout, and judged the runs with the runner of
``make tb-test``:

==================  =======  ========  ======================================
Case                Cycles   CPU time  Result
==================  =======  ========  ======================================
stress_trickle      87,456   65 s      pass
stress_cmd_fifos    23,491   13 s      pass
stress_slide_many   90,468   56 s      pass
stress_reset        112,588  69 s      pass
stress_table        18,233   12 s      pass
stress_wrap         48,035   33 s      pass
stress_seq_top      13,905   9 s       pass
stress_guard        90,964   59 s      pass
stress_refresh_all  43,366   29 s      pass
==================  =======  ========  ======================================

No case found a wrong or lost beat or a hang. Three cases first failed on
faults of the testbench, which were fixed, and the figures above are from the
fixed testbench. The simulation form of the dirty-strike bound counted the
cycles in which a stalled consumer held every delta credit (stress_trickle),
the level checker judged the T line of a slide that completed before a later Z
line against the last segment (stress_reset), and ``$sscanf`` clamped the
decimal sequences at 2^63 - 1 (stress_seq_top).

Port fault cases
----------------

The cases of ``dv/model/gen_port_cases.py`` check rules of the interface note at
the ports of the full-size build, with both outputs always ready.

The latency cases count each feed's sequences from f · 2^32 + 1, as the soak
cases do. Their ``L`` lines bound the first delta of the named stamps by the
requirement's 40 cycles, whatever the chain, and the checker prints the
measured figure as ``figure first_delta``. The bound on the last delta is 170
cycles for a chain of up to 256 strikes and 40 + 512 for the 1,024-strike
chain.

====================  ===========================================================
Case                  Content
====================  ===========================================================
refresh_fold_mid      book 0 (base 24,576) with 32 strikes near 57,344 half ticks,
                      sigma*sqrt(T) = 0.01 and c = 0. The ask moves above the
                      window, so the book has no mid. An immediate slide of +64
                      builds the ask side, which holds no live level and waits
                      until it folds the old ask. No event of book 0 follows
                      for 3,000 cycles. Every strike must emit its delta for the
                      mid 57,357 (``M`` and ``F`` lines), with the stamp of the
                      slide's slot.
latency_rail_blocks   book 15 on feed 3 with 192 strikes and book 14 on feed 2
                      with 1,024, each with every strike but the last two at a
                      rail (K at 4 mids and a quarter of a mid, sigma*sqrt(T) =
                      0.05), so every block's window union holds ln S and no
                      strike ahead of the last two is dirty. Three bid moves per
                      book, each exact and bounded by an ``L`` line.
latency_shared_lanes  book 0 with 256 strikes and book 1 with 32, sigma*sqrt(T)
                      from 0.02 to 0.06. A move of book 0's bid by 8 ticks
                      refreshes its whole chain, and book 1's bid moves 0 to 78
                      cycles later (ten spacings, ``L`` line on book 1). Then
                      book 2 (64 strikes) moves its mid in each of 160 slots,
                      and book 1 moves at three points inside that run.
latency_three_books   books 0, 1 and 2 with 256 strikes each and book 3 with 32,
                      sigma*sqrt(T) from 0.02 to 0.06. One, two or three of the
                      long chains are refreshed by bid moves in consecutive slots,
                      and book 3's bid moves 0, 4, 10, 30, 60 and 120 cycles after
                      the last of them (``L`` line on book 3 at 40 cycles, whatever
                      the number of other refreshes).
latency_many_books    books 0 to 14 with 256 strikes each and book 15 with 32,
                      sigma*sqrt(T) from 0.02 to 0.06, four books to a feed. Four,
                      five, six, eight or fifteen of the long chains are refreshed
                      by bid moves in consecutive slots, and book 15's bid moves 0,
                      4, 10, 30, 60 and 120 cycles after the last of them (``L``
                      line on book 15 at 40 cycles, and at 40 + 32 per refresh
                      running for its last delta).
latency_every_book    books 0 to 14 with 256 strikes each and book 15 with 32,
                      window base 2,048 and m = 4,096. Five, nine or fifteen
                      long chains are refreshed by bid moves one event every 2
                      cycles, and book 15's bid moves 0, 9 or 58 cycles after
                      the last of them (``L`` line on book 15 at 40 cycles).
                      The long chains are then cut to 128 strikes and the runs
                      repeat at offsets 0 and 58. Only bank 0 is staged.
fold_full_level       65,536 asks of quantity 1 with IDs 0 to 65,535, 5 ticks
                      above the window of book 0, are folded by a slide of +64
                      into one snapshot of 65,536 lots and 65,536 orders. After a
                      clear-book, 65,537 asks of 2^32 - 1 are folded likewise, a
                      level of more than 2^48 lots. Two executes, a delete, a
                      resize, an add and a move away and back follow each fold.
====================  ===========================================================

fold_full_level sends 131,095 events at one every 2 cycles, so it is among the
longest cases and is listed in ``dv/tests/long_cases.txt``.

On seed 1 the first delta of the short chain's book took the cycles below, by
the number of other refreshes and the gap of its ``E`` line after the last
long chain's event (make tb-case).

===============  =====  =====  ======  ======  ======  =======
Other refreshes  Gap 0  Gap 4  Gap 10  Gap 30  Gap 60  Gap 120
===============  =====  =====  ======  ======  ======  =======
one              40     39     39      39      39      39
two              40     39     39      39      39      39
three            40     39     39      39      39      39
four             40     39     39      39      39      39
five             40     39     39      39      39      39
six              40     39     39      39      39      39
eight            40     39     39      39      39      39
fifteen          40     39     39      39      39      39
===============  =====  =====  ======  ======  ======  =======

The first three rows are latency_three_books and the others are
latency_many_books. The last delta of the short chain met its bound in every
row.

Deliberate test bugs
--------------------

We measure how well the unit testbenches find bugs with deliberate test bugs
(mutants). Each one is a one-line fault of the kind an engineer makes, such as
a wrong operator, constant, condition or index, or a dropped term, and it is
applied to a copy of the RTL. The product RTL is never edited and has no switch
for any of them. ``dv/mutants/mutants.tsv`` holds one mutant a row.

===========  ==================================================================
Column       Content
===========  ==================================================================
id           name of the mutant
file         file under ``rtl/units``
line         line of the fault when it was drawn
drawn        position of the line in the draw, or ``placed``
logic        ``control`` or ``data``
test         unit test that must catch it, as unit and size
old, new     the exact text and its replacement, with ``\n`` between lines
disposition  ``kill``, or ``waived`` with its reason
note         what the fault does, or why it is waived
===========  ==================================================================

Drawing the lines
~~~~~~~~~~~~~~~~~

The lines were drawn once, on commit 86e1df7, with this command in
``rtl/units``::

    export LC_ALL=C
    files=$(ls qlb_*.sv | grep -v -e '_pkg\.sv$' -e '^qlb_ln_table\.sv$' -e '^qlb_cdf_table\.sv$')
    grep -n '' $files | shuf -n 200 \
      --random-source=<(openssl enc -aes-256-ctr -pass pass:4242 -nosalt </dev/zero 2>/dev/null)

The seed is 4242. Packages and the two generated tables are left out, and
``rtl/units`` holds no RAM model. We give shuf an AES stream because it draws
a skewed sample from a constant stream such as ``yes 4242``. With that stream
55 of the 200 lines came from ``qlb_best.sv``, the first file.

The drawn lines are taken in order by these rules:

* A line that holds no logic is passed over. These are comments, blank lines,
  begin, end and else lines, declarations of ports, parameters, signals, types
  and functions without a value, always headers, preprocessor lines, instance
  headers, named connections of a plain signal or field, assertions, and logic
  that feeds only an assertion. Every other line holds logic, including reset
  values, case items and localparams with a value.
* A line taken is classed as control (valid and ready, credits, hazard and
  forwarding selects, state machines, counters, sequence and error checks,
  arbitration, resets and register decode) or data path.
* A data-path line is taken only while fewer than 15 are in, and lines are
  taken until 30 are in, so at least 15 are control.

The 30 lines are the logic lines among the first 97 drawn. 16 are control and
14 data path, so the data-path limit was never reached. Where the drawn line is
not unique in its file, the old text also holds the lines next to it and the
fault stays on the drawn line. One further row, ``cfg_irq_clear``, was placed
by reading the RTL and is marked ``placed``. It replaces the earlier table of
25 placed faults, which was run against the top-level cases.

A fault that does not build or runs into the time-out is replaced by another
fault on the same line. None had to be.

Running them
~~~~~~~~~~~~

``make mutants`` runs the table with ``MUT_JOBS`` tests side by side (4 by
default, and one per core in CI), and ``MUT_ONLY=id,id`` runs a subset. For each test named
in the table it first builds and runs that test on an unchanged copy. A test
that fails there fails the run, and its mutants are not started. Every other
mutant gets its own tree under ``build/mutants/<id>`` with a copy of ``rtl/``
and of its unit testbench folder, and its old text replaced. The runner stops
before building anything if an old text does not occur exactly once in its
file.

The unit's own run script or Makefile builds and runs the test in that tree.
``UNIT_SIZES`` tells a run script which sizes to build (both by default). Every
test is pinned to one CPU and builds with one compile job (``BUILD_JOBS=1``),
which keeps Verilator's output in one group of files.
A test is held to the processor time of its commands and their children, so a
loaded machine, or the lower priority that CI gives the runner, does not turn a
slow build into a time-out. When ccache is installed every build goes through
it, so a mutant recompiles only the files its change reaches, and a baseline
that a unit target has already built comes from the cache.

=========  ===================================================================
Result     Meaning
=========  ===================================================================
killed     the test built and then failed, by a mismatch, an assertion or the
           testbench's own cycle watchdog
survived   the test built and passed
error      the build failed, or the test passed its processor-time limit of
           four times the baseline's plus 300 s, or a wall-clock limit of
           four times that
=========  ===================================================================

A build error or a time-out is never counted as a kill. ``make mutants`` prints
one line per mutant and a closing line, and writes ``build/mutants/results.tsv``.
It fails when a mutant is not killed, unless the mutant is waived and survived.
At most two mutants may be waived, each with its reason in the table.

``make mutants`` also runs the feed handler's table in the same pool of jobs,
and ``make mutants-top`` runs this table alone. The feed handler's table, its
draw and its tests are described in the feed handler testbench note.

Results
~~~~~~~

``make mutants MUT_JOBS=3`` ran the 31 mutants and 9 baselines to the end in
917 s of wall time on the shared 8-core machine. It closed with 30 killed, 1
survived (waived) and 0 errors, so the run passed. Each mutant built and ran
in 14 s to 127 s on one CPU, and the builds take most of that time.
``make mutants`` at the default of 4 jobs gave the same results in 716 s, which
is above the 10-minute target. Other work kept the load average of the machine
above 20 during both runs.

===================  ================  ====  ======  =======  =================  ================  =========================  ========
Mutant               File              Line  Drawn   Logic    Test               Result            Seen as                    Time (s)
===================  ================  ====  ======  =======  =================  ================  =========================  ========
ot_stale_all         qlb_ot_rows       591   2       data     order_table/small  killed            mismatch                   61
pick_prefix_or       qlb_sched_pick    88    4       control  sched_pick/full    killed            mismatch                   14
search_leaf_write    qlb_best_search   84    6       data     best/small         killed            mismatch                   104
search_reverse_top   qlb_best_search   34    9       data     best/small         killed            assertion a_leaf_occupied  80
sched_prm_bank       qlb_sched         320   14      control  sched/small        killed            mismatch                   56
ot_add_id            qlb_ot_rows       442   16      data     order_table/small  killed            mismatch                   58
slide_older_row      qlb_ladder_slide  209   22      control  ladder_slide/full  killed            assertion a_oldest_unique  103
slide_started_reset  qlb_ladder_slide  198   23      control  ladder/small       survived, waived                             86
ot_modify_qty        qlb_ot_rows       395   24      control  order_table/small  killed            mismatch                   61
msb_any_and          qlb_best_msb      28    28      data     best/small         killed            mismatch                   99
side_c3_price        qlb_ladder_side   328   30      data     ladder/small       killed            mismatch                   78
best_first_stage     qlb_best          188   31      control  best/small         killed            mismatch                   92
cfg_count_index      qlb_cfg           439   34      control  ingress_cfg/small  killed            mismatch                   67
slide_leave_mask     qlb_ladder_slide  314   36      data     ladder/small       killed            mismatch                   76
ing_bcmd_empty       qlb_ingress       263   46      control  ingress_cfg/small  killed            mismatch                   41
mid_sum_reset        qlb_mid_log       46    50      control  mid_log/small      killed            no output                  15
cfg_sat_increment    qlb_cfg           448   52      control  ingress_cfg/small  killed            mismatch                   40
phase_skip_fold      qlb_ladder_phase  106   53      control  ladder/small       killed            mismatch                   80
ladder_front_side    qlb_ladder        208   57      control  ladder/small       killed            assertion a_empty          87
best_event_default   qlb_best          342   58      data     best/small         killed            mismatch                   127
side_addr2_price     qlb_ladder_side   112   60      data     ladder/small       killed            mismatch                   77
strike_block_early   qlb_sched_strike  181   61      control  sched/small        killed            mismatch                   68
best_fold_feed       qlb_best          450   69      data     best/small         killed            mismatch                   88
ot_execute_label     qlb_ot_rows       411   71      control  order_table/small  killed            mismatch                   54
mid_seg_high         qlb_mid_log       183   75      data     mid_log/small      killed            mismatch                   33
cfg_scmd_done_addr   qlb_cfg           74    81      data     ingress_cfg/small  killed            mismatch                   60
strike_alive         qlb_sched_strike  78    82      control  sched/small        killed            mismatch                   57
ladder_clear_valid   qlb_ladder        147   90      control  ladder/small       killed            mismatch                   79
cfg_stale_read       qlb_cfg           647   95      data     ingress_cfg/small  killed            mismatch                   41
lane_prm_index       qlb_delta_lane    134   97      data     delta/small        killed            mismatch                   63
cfg_irq_clear        qlb_cfg           558   placed  control  ingress_cfg/small  killed            mismatch                   42
===================  ================  ====  ======  =======  =================  ================  =========================  ========

``Seen as`` is the first failure in the test log. A mismatch is a failed check
of the testbench against its model or an expected register value, and no output
means that the stimulus never gave a result.

The four order table mutants moved to ``qlb_ot_rows`` when the unit was split
for layout, with their old and new text unchanged. ``make mutants-top
MUT_ONLY=ot_stale_all,ot_add_id,ot_modify_qty,ot_execute_label MUT_JOBS=2``
killed all four again, each by a mismatch, in 115 s of wall time.

Weaknesses
~~~~~~~~~~

Three mutants survived their first run, and each showed a gap in a unit test
that now has a check of its own.

* ``cfg_irq_clear`` (a write-one-to-clear of IRQ_STATUS wins over a set in the
  same cycle) survived every top-level case in the earlier run. The interface
  note says that a set in the cycle of the clear leaves the bit set, but no
  test landed a set in that cycle. The ingress and cfg test now times a
  SLIDE_DONE and an SCMD_DONE pulse on the register file's write strobe and
  checks IRQ_STATUS and ``o_irq`` after each. It also checks that a set one
  cycle after the clear is kept.
* ``cfg_stale_read`` (a read of STALE returns BOUND) survived the small ingress
  and cfg test, which read STALE only while it equalled BOUND. The test now
  reads STALE back with two patterns, and at least one of them differs from
  BOUND on either size.
* ``pick_prefix_or`` (the round-robin prefix OR keeps only its last shift)
  survived the small scheduler test. With the two books of the small build the
  fault only delays a grant by a cycle. ``tb_sched_pick`` now checks the book
  and block order of ``qlb_sched_pick`` against its own round-robin model on
  both sizes, and ``dv/unit/sched/run.sh`` runs it. The full size catches the
  fault.

``slide_older_row`` (an accepted slide clears its column of the age matrix
instead of its row) survived the small ladder test too. It needs three slides
waiting at once, which two books cannot give, so its test is the full-size
slide test, where the ladder's ``a_oldest_unique`` assertion fires.

``slide_started_reset`` is waived. The started flags are read only through
``pending_r & ~started_r``, and the accept that sets a book's pending bit
clears its started bit in the same cycle, so the reset value never reaches an
output. eqy on the small build proves 374 of its 375 partitions and fails on
``started_r`` itself, because the registers differ after reset and the
equivalence holds only through that invariant.

Reduced size, netlist and four-state runs
-----------------------------------------

The block is laid out at the reduced size of ``qlb_pkg`` (``QLB_REDUCED``):
2 books of 256 ticks, 8 sets a half with a 4-entry CAM, 64 strikes in blocks of
4, shallower stream FIFOs and a 16-entry rebuild add queue. The model takes
that size when ``QLB_SIZE`` is ``reduced`` (it is ``full`` by default), and
``make cases`` refuses to run at any size but the full one.
``dv/model/gen_reduced_cases.py`` writes two cases into
``build/reduced/cases``:

- ``reduced_basic`` binds one book on each of two feeds, gives both books a
  strike chain, moves the mids, sends random traffic with and without
  backpressure, reads the counters and IRQ_STATUS, and resets the block during
  traffic.
- ``reduced_slide`` slides one book three times, up by 64 ticks with traffic,
  down by 128 with traffic and backpressure, and up by 64 while the book is
  idle, with orders entering on the built side each time. The add queue holds
  the adds of only two walk steps at this size, so it holds back every walk.

Each feed counts its sequences from its own block of 2^32, because the delta
checker keys stamps by sequence alone.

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
make xcheck-rtl       the four-state run in Icarus on the RTL as Yosys
                      elaborates it, with its beats judged against the case's
                      expected files
make xcheck-gl        the four-state run on the netlist, with its beats compared
                      with those of ``make xcheck-rtl`` and judged against the
                      expected files
make xcheck-fault     ``make xcheck-gl`` on a copy of the netlist with one gate
                      changed, which must fail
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
after the first edge with reset asserted. A run that sends no event, receives
no level beat or reads no register fails, and so does one in which the
register-file model prints an assertion message. Its AXI4-Lite host tasks
(``dv/xcheck/qlb_xcheck_host.svh``) are included by the feed handler's
four-state testbench too.

Icarus 13 does not parse the RTL, even with ``-g2012``. It stops on assignment
patterns with member names, packed-array parameters and part-selects of a
function result. ``make xcheck-rtl`` therefore runs the RTL as Yosys
elaborates it (``read_slang``, ``proc -noopt`` and ``write_verilog``, with
Yosys's own cell library for the cells that ``write_verilog`` leaves as
instances). No optimization runs, but the processes become multiplexers, so an
unknown condition gives X where an RTL simulator would take the ``else``
branch. The RTL run is therefore closer to the netlist than to an RTL
simulation, and it has no assertions, because ``-DSYNTHESIS`` leaves them out.

Beat files
~~~~~~~~~~

Every handshake on an edge without reset is written to the beat file named by
``+beats=FILE``, one line each, with the number of the rising edge that
completed it:

=========  ========================================================
Line       Fields after the edge
=========  ========================================================
``ev``     feed and sequence of an accepted event beat
``lvl``    TUSER and TDATA in hex, then tvalid
``dlt``    TUSER and TDATA in hex, then tvalid
``rd``     araddr, rdata and rresp in hex, then rvalid
``wr``     awaddr and bresp in hex, then bvalid
``reset``  none, the edge on which a Z line asserts reset
``end``    none, the last edge of the run
=========  ========================================================

The hex fields keep every bit, so an unknown bit is written as ``x`` and never
reads as a value. Both runs draw the consumers' ready and the idle payloads
from the same seed in the same order, so a netlist that computes what the RTL
computes writes the same file line for line. The files are named by case and
seed (``build/reduced/xcheck/rtl_reduced_basic_seed1.beats``), and the RTL run
is repeated only when its design, the testbench or the case changes.

``dv/xcheck/check_beats.py same`` compares two beat files. It fails at the
first line that differs and prints both lines, and it fails on a missing or
empty file, on a file without its ``end`` line and on files of different
length. ``check_beats.py model`` judges one beat file against the case's
stimulus and expected files by the rules of the top-level testbench:

* Level beats are compared in every bit, reserved bits included, in the order
  of the level file and section by section. The beats received before a reset
  must be a prefix of their section, and in the last section every beat must
  arrive.
* Every delta must match its V line and come in the lane of its strike's
  parity. Its stamp must rise per strike, and its call must change unless an M
  line names it. The deltas of an exact stamp must be exactly its M lines. N
  and C lines apply throughout, and the M completeness rule and the F lines in
  the last section.
* L lines are judged from the ``ev`` and ``dlt`` edges.
* The bresp of every W line must equal its resp, every R line must return
  ``rdata & mask`` equal to its data with rresp OKAY, and the value of a G line
  must not exceed its maximum. The host runs one transaction at a time, so the
  n-th host line is paired with the n-th response.
* The accepted event beats must be those of the E lines, in order.

The slide rules are not applied. SLIDE, END, H and WAIT lines, the T and U
lines and S lines that start the tready check need state that this testbench
does not keep, and ``reduced_basic`` has none of them. The script fails on a
case that has any, and a snapshot or completion record fails as it does in the
top-level testbench when no slide is in progress. As there, the bits of a
delta beat that no lane field covers are not compared with the model, but the
comparison of the two runs covers them.

``make xcheck-gl`` runs the four-state check, the comparison with the RTL run
and the model check on the netlist run, prints all three and fails if any of
them failed.

Planted gate fault
~~~~~~~~~~~~~~~~~~

``make xcheck-fault`` shows that the comparison can fail. It copies the
netlist with one ``AND2x2_ASAP7_75t_R`` cell replaced by an
``OR2x2_ASAP7_75t_R``, as a deliberate test bug, and runs ``make xcheck-gl``
on the copy with the RTL run's beat file as reference (``+reference=FILE``),
so the run stops at its first beat that differs. The target passes only when
``make xcheck-gl`` fails with a differing beat. The cell is named by
``XC_FAULT_MODULE`` and ``XC_FAULT_CELL``, and synthesis names its cells
afresh, so a new netlist needs the cell chosen again.

The cell was chosen by tracing the input of the level FIFO in ``qlb_best``
back from TUSER[64], bit 0 of the best bid. Cell ``_06127_`` ANDs that bit of
the event or command beat with the select of those beats, so with an OR every
event and command beat carries an odd best bid. The first level beat of
``reduced_basic`` is a command beat with best bid 1100, so the case exercises
the gate from its first level beat.

On the ``make gl-synth`` netlist below, ``make xcheck-fault`` passed. The
run stopped in cycle 85 at beat line 23, the first level beat, which differs
in bit 64 of TUSER (TUSER is written first, best bid in bits 95:64)::

    rtl_reduced_basic_seed1.beats:   lvl 86 0100000000000000044c0000000000000001 0000000000000000000000000000000000000130000000000000000000000000 1
    fault_reduced_basic_seed1.beats: lvl 86 0100000000000000044d0000000000000001 0000000000000000000000000000000000000130000000000000000000000000 1

The model check of the same run failed on that beat too, with best bid 1101
where the level file has 1100.

Results
~~~~~~~

We measured on seed 1 at the reduced size, on a machine shared with other
runs. The netlist of ``make gl-synth`` has 241,214 cells, among them 50
register-file macros (``fakeregfile_128x64``) and 40,704 flops, and took 12
minutes of wall clock with a peak of 0.73 GB.

==================  ==========================  =============  =============  =====  ===========
Target              Design                      Four-state     Same as RTL    Model  Wall clock
==================  ==========================  =============  =============  =====  ===========
make xcheck-rtl     RTL as Yosys elaborates it  pass           reference      pass   2 min 40 s
make xcheck-gl      ``make gl-synth`` netlist   pass           pass           pass   17 min 57 s
make xcheck-fault   the same with ``_06127_``   no X, stopped  fail, line 23  fail   1 min 12 s
                    as OR2                      in cycle 85
==================  ==========================  =============  =============  =====  ===========

The RTL time includes the Yosys elaboration and the compile, and the netlist
time the compile. The two full runs wrote the same 802 lines:

===========================  =======
Beats of each kind           Count
===========================  =======
cycles                       10,726
event beats                  224
level beats                  216
delta beats (deltas)         107 (138)
register reads               52
write responses              201
resets during the case       1
===========================  =======

The model check found every level beat, delta and host response as expected in
both runs, and the largest delta error over the 138 deltas was 3.052e-05. In
both four-state runs every control output was known from the first edge with
reset asserted and stayed known to the end. The testbench's own figure line
gives 108 delta beats, because its counter also takes a handshake on an edge
with reset asserted, which the beat file leaves out.

``make reduced-test`` on the same RTL passed with 10,721 cycles, 216 level
beats and 138 deltas (worst delta error 3.052e-05), with the ready pattern of
the Verilator testbench, which differs from this one.

``make gl-test`` was not run on this netlist. On an earlier netlist of 358,355
cells, whose RAMs of at most 4,096 bits were flops, Verilator was still
elaborating when it was stopped after 50 minutes at 3.6 GB, and a build from
that netlist flattened onto the Liberty functions of its cells ran out of
memory at 6.9 GB on the shared machine. ``make xcheck-gl`` is therefore the
netlist's top-level test against the model.

Requirement trace
-----------------

Every requirement of the block is traced below to the top-level cases that
test it. A requirement is named by the title or the lead words of its
paragraph in the customer's Requirements, and the opening paragraphs, which
have no title, by Opening. A case counts only where one of its expected beats,
deltas or register reads depends on the requirement, so that a design without
the feature fails it. Where no top-level case does, the table says so and
gives the reason.

Release cases
~~~~~~~~~~~~~

We wrote the cases of ``dv/model/gen_release_cases.py`` for the requirements
that had no top-level case or only a weak one. ``make cases`` writes them with
the others, and every expected value comes from the model.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - What it checks
   * - release_register_map
     - VERSION reads 0x00010000 from reset and after writes of all ones, all
       zeros and 0x00020001, and the unmapped words of the first page and
       VERSION's offset at each of address bits 12 to 15 read 0 from reset.
       Every unmapped word from 0x000 to 0x5FC, a few above it, and the first
       page again at each of address bits 12 to 15 read 0 with OKAY after all
       ones are written to each. Every read-only register keeps its value
       through writes of all ones and all zeros. The registers hold values
       other than their reset values at that point (two books, a chain, a
       bank swap, a completed slide, counts on three feeds and two books,
       IRQ_ENABLE, GUARD and the staging registers), so a write that reaches a
       mapped register through a missing address bit changes a later read,
       and a RESYNC or push that it causes shows in the next events.
   * - release_books
     - All 16 books are bound on the four feeds. Book b takes b bank swaps and
       its own count of each error (UNKNOWN b mod 4, DUP_ADD b div 4, QTY
       b mod 3, CMD_REJ (b + 1) mod 3, FULL on books 14 and 15, which share
       the CAM with the other books), and each feed its own GAP, OLD, UNSUB
       and BAD_TYPE counts. BOOK_STATE and all eight words of BOOK_CNT are
       read for books 0 to 15 before and after COUNTER_CLEAR, BOOK_STATE again
       after three removals, and PRM_STATE shows owner books 9 and 15.
   * - release_reset_values
     - Reset is asserted while a slide of book 0 is in its walk, a chain
       refreshes, four book and eight sched commands wait on feed 3 and every
       RW register holds a pattern. Every register then reads its reset value,
       the feeds take lower sequences as new baselines, the waiting commands
       are never applied, order IDs from before the reset are unknown, and a
       new slide runs to its completion record.
   * - release_fields
     - Order IDs 0 and 2^64 - 1 and two IDs apart in bit 63 only. Quantities of
       2^32 - 1 with level sums up to 18 times that. Prices 0 and 2^32 - 1,
       with a locked book at the top of the price range. Instruments apart in
       bits 16, 30 and 31, one instrument bound on two feeds, and a BOUND
       refusal for a pair bound to another book. Modify, delete, execute and
       clear-book beats with their unused fields and side set. A gap whose
       sequence equals the expected one in its low 32 bits, an old sequence
       above it in them, sequences across 2^32 and 2^40 and up to just below
       2^63, stale clears named above 2^40 and taken by a gapped and by an
       exact event, and an instrument added in the slot of a gap, which is
       bound and then made stale by it.
   * - release_sequence_top
     - The sequence checks and named commands of release_fields across 2^63
       and near 2^64.
   * - release_bad_type
     - Codes 5 to 7 on bound and unbound instruments count BAD_TYPE and set
       IRQ bit 4 without UNSUB or bit 3, give no beat and add no order. A
       code 6 and a code 7 carry a stale clear and a bank swap, which are
       applied. A gapped one counts GAP, an old one OLD, and one sets the
       baseline after RESYNC.
   * - release_bursts
     - 40 bursts of 16 back-to-back beats on two books, each after 40 idle
       cycles, with the ``o_ev_tready`` check on and a 32-strike chain
       refreshing.
   * - release_generation_wrap
     - 260 bank swaps of one book whose two banks give different calls, so
       every swap emits both deltas with the new generation. The stamps of
       swaps 1, 2, 128 and 255 to 257 are exact, and BOOK_STATE is read at
       generations 1, 2, 127, 128, 254, 255, 0, 1 and 4.
   * - release_full_chain
     - A chain of all 4,096 strikes in 256 blocks, each strike with its own
       ln K, so every strike index and both lanes carry a value of their own.
       Three mid changes move every call and bound the first delta by 40
       cycles and the last by 40 + 2,048. A fourth restarts the refresh after
       300 cycles, and the case ends with 2,500 quiet cycles, longer than the
       2,112-cycle bound of the dirty-strike checker.

We ran them with ``dv/tb/run_cases.py``, the runner of ``make tb-test``, on
the ``make tb-build`` binary of the same RTL and testbench, on seed 1 with two
jobs on a shared machine. All nine passed. release_sequence_top was first
listed as a known issue, because the testbench read sequences with
``$sscanf`` and ``%d``, which Verilator saturates at 2^63 - 1. The testbench
now reads every sequence and stamp as an unsigned 64-bit decimal of its own,
and the case passes. With one expected level beat of it changed from
2^63 to 2^63 + 1, it fails at that beat.

=======================  ======  =======  ========  ==============================
Case                     Result  Cycles   CPU time  Figures
=======================  ======  =======  ========  ==============================
release_register_map     pass    27,351   14.8 s    slide 8,220 cycles
release_books            pass    18,164   11.2 s
release_reset_values     pass    31,508   16.1 s    slide 8,235 cycles
release_fields           pass    10,780   5.3 s
release_sequence_top     pass
release_bad_type         pass    13,153   6.6 s
release_bursts           pass    14,144   7.8 s     o_ev_tready never fell
release_generation_wrap  pass    32,204   18.2 s    524 deltas
release_full_chain       pass    76,135   40.8 s    first delta 39, last 2,086
=======================  ======  =======  ========  ==============================

Trace
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requirement
     - Top-level cases or runs
   * - Opening: 16 books of 4,096 ticks a side and 65,536 live orders
     - release_books (16 books), full_sequential (65,568 orders, every way and
       CAM entry), full_random (first FULL with random IDs), slide_capacity,
       review_best_cancel (windows that wrap the ladder)
   * - Opening: delta refresh of up to 4,096 strikes, two a cycle
     - release_full_chain (every strike index, 2,048 a lane), deltas,
       unbalanced_chain
   * - Opening: event types add, modify, delete, execute and clear-book
     - basic, random_books, errors, dr3_clear_after_add, full_sequential, and
       for the unused codes 5 to 7 release_bad_type
   * - Opening: 64-bit order ID, instrument, side, 32-bit price, 32-bit
       quantity and 64-bit feed sequence
     - release_fields, mid_sweep (prices near 2^32). Sequences of 2^63 and
       above are in release_sequence_top. The 17th bit of a level's order
       count and bit 48 of its quantity are in fold_full_level, where the
       ladder's fold check runs on both folds. ``make unit-ladder`` takes the
       fold to the same limits (full_level, full_quiet and empty_fold), and
       its run with a walk that drops a level's rebuild must stop at the
       fold check.
   * - Opening: price-level and delta updates on two ports, each carrying the
       feed sequence that caused it
     - every case, because the level file and the V lines give the sequence of
       every beat and delta
   * - Opening: parameters and commands over AXI4-Lite
     - registers, release_register_map, release_books, dr1_named_commands
   * - Opening: ASAP7 with one clock at 450 MHz
     - no top-level test, because it is a result of ``make synth`` and
       ``make pnr``
   * - The units, qlb_ingress: sequence-gap check per feed
     - errors, cover_sequences, review_gap_stale, soak_feeds, release_fields
       (64-bit compares), release_bad_type
   * - The units, qlb_ingress: instrument subscription filter
     - errors, dr1_named_commands, slide_subscription, reconfig_load,
       release_fields (32-bit instrument compares, one instrument on two
       feeds, BOUND), release_books (16 books bound at once)
   * - The units, qlb_ingress: event decode
     - basic, release_fields (unused fields and side), release_bad_type
   * - The units, qlb_order_table: 16,384 sets of 4 ways and a 32-entry CAM
     - full_sequential, full_random, errors (a full set), forwarding,
       release_books (the CAM shared between books)
   * - The units, qlb_order_table: four-deep in-flight window
     - forwarding, cover_forwarding (points ``ot_fwd_write``,
       ``ot_fwd_written`` and ``ot_fwd_cam``), full_random
       (``ot_fwd_resolve``)
   * - The units, qlb_ladder: circular ladder, aggregate quantity and order
       count per level
     - every case's level records, review_best_cancel, release_fields (sums
       above 2^32), fold_full_level (65,537 orders and more than 2^48 lots)
   * - The units, qlb_ladder: same-level forwarding
     - forwarding, cover_forwarding (points ``ld_fwd_distance1`` to ``3``)
   * - The units, qlb_ladder: window-slide scrubber
     - the slide, walk and soak cases (``slide_*``, ``walk_*``, soak_slides),
       release_reset_values (reset during a walk)
   * - The units, qlb_best: next best level after a level empties
     - dr2_best_search, corners, review_best_cancel, cover_readd_in_flight. At
       the ports the best after every slot is exact. The bound of 3 cycles is
       inside the pipeline and has no top-level test (``make formal``, proofs
       best and best_search).
   * - The units, qlb_best: locked, crossed and one-sided flags
     - random_books, corners, release_fields (locked at the top of the price
       range)
   * - The units, qlb_mid_log: mid in half ticks and ln S
     - mid_sweep (every ln S segment and exponent, mids near 2^32 and 2^33),
       deltas
   * - The units, qlb_sched: dirty rule, window and rails
     - dr4_rail_in_flight, dr5_rail_jump, dr9_last_block,
       review_rail_overwrite, review_block_skip
   * - The units, qlb_sched: restart on a newer mid, re-marking finished
       strikes
     - restarts, corners, swap_midrefresh, review_triple_dispatch,
       release_full_chain (restart of a 4,096-strike refresh). The scan rate
       of 16 strikes a cycle shows only in the latency figures.
   * - The units, qlb_delta: two lanes, d1, folded CDF table, put from parity,
       emission on change
     - every case with a chain (V, M and F lines), deltas, mid_sweep,
       release_full_chain, and ``make accuracy`` in the model
   * - The units, qlb_cfg: registers
     - registers, release_register_map, release_books, release_reset_values.
       See the gaps below.
   * - The units, qlb_cfg: shadow and active bank per underlier
     - bank_swap, dr6_swap_with_mid, swap_midrefresh, reconfig_load,
       release_generation_wrap, soak_reconfig
   * - The units, qlb_cfg: commands at a named feed sequence
     - dr1_named_commands, registers, errors, release_fields (named above
       2^40, taken by a gapped slot), release_bad_type (carried by codes 5 to
       7)
   * - Reference documents: folded tables and Baugh-Wooley multipliers
     - no top-level test of the construction, which is design. Its results
       are checked through ln S and the deltas (mid_sweep, deltas).
   * - Use case 1: delta error at most 1.0e-4 where sigma*sqrt(T) is at least
       0.005
     - the worst ``max_delta_error`` over every case of ``make test``, and
       ``make accuracy``
   * - Use case 1: first delta within 40 cycles, a 256-strike chain within
       170 cycles
     - L lines in deltas, restarts, dr5_rail_jump, dr6_swap_with_mid,
       dr9_last_block, swap_midrefresh, review_block_skip, review_gap_stale,
       unbalanced_chain, the soak cases, release_full_chain,
       latency_rail_blocks (clean strikes ahead of the dirty ones),
       latency_shared_lanes (another book's refresh in the lanes) and
       latency_three_books (two and three other refreshes in the lanes),
       latency_many_books (four to fifteen) and latency_every_book (five,
       nine and fifteen, 256- and 128-strike chains)
   * - Use case 2: no backpressure at one event every 2 cycles
     - S lines in random_books, dr1_named_commands, reconfig_load, mid_sweep,
       full_random, full_sequential, the slide and soak cases, and
       release_bursts for bursts of 16
   * - Use case 2: every depth update exact, with forwarding traffic
     - every case's level file, forwarding, cover_forwarding, full_random
   * - Use case 3: bank swaps, strike adds and removals, subscription changes
       and window slides while trading
     - reconfig_load, dr13_remove_readd, cover_readd_in_flight,
       dr1_named_commands, slide_subscription, the slide cases, soak_day,
       soak_reconfig
   * - Use case 3: every delta carries its bank generation, none from mixed
       parameters
     - every V line carries the generation and bank, release_generation_wrap
       wraps it. The bank checker of the delta_bank proof runs in every case.
   * - Use case 3: slide within 140,000 cycles at full load, no input stall,
       top of book exact
     - slide_full_entering, slide_capacity and slide_mixes (T and S lines),
       slide_guard (the guard's empty slots, bounded by a G line)
   * - Use case 4: sequence gaps, unknown IDs, double deletes, a full table
     - errors, review_gap_stale, cover_sequences, full_random,
       full_sequential, release_books
   * - Use case 4: stale flag, counts, held deltas, no hang, other books
       unchanged
     - errors, review_gap_stale, full_random and full_sequential (the other
       book's beats stay exact), soak_feeds, and the watchdog of every case
   * - SymbiYosys proofs
     - ``make formal``. Every checker is also bound into the testbench and runs
       in every case.
   * - Directed testbench with feed, host and a backpressuring consumer
     - every case. Backpressure in random_books, cover_backpressure,
       slide_up_down and the soak cases. Reset under traffic in reset and
       release_reset_values.
   * - Corner cases to cover
     - corners (modify across the best after a delete, strike added with a
       mid change, one-sided book recovering, mid returning during a
       refresh), slide_edge_modify, with the ``cc_*`` points of the test plan
   * - Verification and sign-off: lint, elab, coverage, formal, mutants, pnr
     - runs, not top-level cases: ``make lint``, ``make elab``,
       ``make coverage``, ``make formal``, ``make mutants``, ``make pnr``,
       ``make xcheck-gl``

Gaps
~~~~

These interface rules have no top-level test:

* ``o_irq``. The testbench checks it only for X. The ingress and cfg unit
  test checks its value.
* Write strobes, and a write address and data that arrive apart. The host
  model always writes all four byte lanes with address and data together. The
  ingress and cfg unit test drives both.
* Counter saturation at 0xFFFFFFFF, which needs 2^32 counts of one error.
  The ``cfg_count`` proof of ``make formal`` proves it on qlb_cfg.
* A count and a COUNTER_CLEAR, or an IRQ source and its clear, in one cycle.
  They need cycle timing that the model does not have. The ingress and cfg
  unit test checks both, and the ``cfg_count`` proof proves them.
* GUARD = 0 standing for 256, and the exact value of GUARD_CNT. The model has
  no cycles, so slide_guard bounds GUARD_CNT with a G line. The ``guard``
  proof of ``make formal`` proves the 256 on qlb_ladder_guard.
* SLIDE_STATUS bits 16 and 23:20, which the model does not follow, so every
  read masks them.
