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
