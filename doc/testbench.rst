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

==============================================  =========================================
Line                                            Action
==============================================  =========================================
``E gap feed type side instr seq id price qty``  send one event beat ``gap`` idle cycles
                                                after the previous one (0 is back to back).
                                                instr and id are hex.
``W addr data resp``                            AXI4-Lite write (addr, data hex). resp is
                                                0 for OKAY or 2 for SLVERR and is checked.
``R addr data mask``                            AXI4-Lite read (hex). ``rdata & mask`` must
                                                equal ``data``.
``I n``                                         n idle cycles on the event port
``Q``                                           wait until both outputs have been idle
                                                for 400 cycles
``B lvl dlt``                                   consumer ready probability in percent for
                                                the level and delta ports from now on
``Z n``                                         assert reset for n cycles now, in the
                                                middle of any traffic, then wait for
                                                ``o_ev_tready``
``S rate``                                      check from now on that ``o_ev_tready``
                                                never falls (rate 1) or stop checking (0)
``L seq first last``                            the first delta with stamp seq must leave
                                                within ``first`` cycles and the last delta
                                                of that stamp within ``last`` cycles of the
                                                event beat with that sequence being accepted
``P text``                                      print text in the log
==============================================  =========================================

Expected level file (``CASE.lvl``)
----------------------------------

One line per level beat, in order::

    seq book feed flags bid ask kind0 side0 price0 qty0 count0 tag0 status0 kind1 side1 price1 qty1 count1 tag1 status1

all decimal. A line ``RESET`` marks a ``Z`` line of the stimulus. The beats
received before the reset must be a prefix of the expected beats before the
marker, and checking resumes exactly after it.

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
``RESET``                                        as in the level file, for deltas
===============================================  ========================================

Every received delta must match a ``V`` line, its stamp must be above the
previous stamp of its strike, and its call must differ from the previous call
emitted by the strike unless the delta matches an ``M`` line. A stamp that has
any ``M`` line is exact: the deltas received with that stamp must be exactly
its ``M`` lines, no more and no fewer. The model writes ``M`` lines only for
refreshes that cannot be restarted, because the next mid change of the book
comes after the refresh has ended. At the end every ``F`` must hold.

Expected error file (``CASE.err``)
----------------------------------

``D strike stamp error`` gives the model's absolute error of the fixed-point
call delta against the double-precision delta. The testbench reports the
maximum over the deltas it received.
