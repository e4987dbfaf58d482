Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each line below was shown with a worked failing
case, and the architecture was changed where the case needed it.

The last column names the runs that set up the failing case and check the
behaviour that the fix gives. Each is a make target, with the top-level cases
of ``dv/tests/cases`` that it runs or the part of a unit test in parentheses.
A row that has no such run says so with the reason, and then lists the
related runs. Every run named in the three tables was made on the current
tree and passed (see the last section).

.. list-table::
   :header-rows: 1
   :widths: 32 8 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Events arrive at one every 2 cycles while the host schedules commands.
       Each command took a slot of its own, the backlog never drained and
       ``o_ev_tready`` fell after about ten commands.
     - high
     - Book commands ride in the slot of the event they precede, one per feed
       sequence. Sched commands wait in the scheduler for the slot token of
       their event.
     - make test (dr1_named_commands)
   * - The bid best at 100 empties and a modify moves the same order to 130.
       The search started at the removal returned 99 three cycles later and
       overwrote the best of 130.
     - high
     - Every ladder update gets its own pipelined search over the occupancy
       after that update, with the leaf write forwarded into its read. Results
       land in update order, so an older search can never overwrite a later
       add.
     - make test (dr2_best_search, corners)
   * - A clear-book reached the best tracker's summary three cycles after an
       add at the same level entered the ladder, which then read the stale
       level and revived it.
     - high
     - The ladder owns the summary flops and leaf RAM and forwards them in its
       read-modify-write. The best tracker keeps a copy for searching.
     - make test (dr3_clear_after_add)
   * - A strike at a rail is dispatched and a second mid arrives before its
       result. The scan still sees the old rail and skips it, so the stale
       result stands.
     - high
     - The rail state becomes none at dispatch and the in-order lane result
       sets it again.
     - make test (dr4_rail_in_flight, restarts)
   * - A strike at rail 0 with window 103.6 to 116.8 while the mid jumps from
       100 to 120. It is neither inside the window nor off a rail, so it stays
       at 0 where the true delta is 1.
     - high
     - The rail state records low or high, and a strike is also dirty when
       ln S lies beyond its window on the side away from its rail.
     - make test (dr5_rail_jump)
   * - A bank swap after the last mid change at sequence 12 re-emitted strikes
       with sequence 12, and commands had no ordered path to the scheduler.
     - high
     - Every slot sends a token to the scheduler. A command and its event's
       own mid change are one refresh stamped with that event's sequence.
     - make test (swap_midrefresh, reconfig_load, dr6_swap_with_mid). The first
       two swap in slots without a mid change, dr6_swap_with_mid in the slot of
       one.
   * - A slide with 65,536 entering orders while a fifth of the events are
       price-moving modifies on the sliding side took 163,840 cycles.
     - high
     - Scrubber adds go to a rebuild RAM of their own and a fold pass adds it
       into the level RAM. Level beats carry two records. Only the fold takes
       ladder cycles that events also use, and its guard is a listed
       limitation.
     - make test (slide_full_entering). One book holds 65,500 orders with
       sequential IDs, 65,404 of them asks in the 2,048 ticks that enter when
       the window slides up, and 70,000 events follow the slide at one every 2
       cycles, 14,096 of them price-moving modifies of asks. Its T line bounds
       the completion at 140,000 cycles, which the old design would miss at
       2.5 cycles an add (163,510 cycles for these orders), and its S line
       checks o_ev_tready for the whole slide. It measured 70,464 cycles with
       no fall and GUARD_CNT 0. With the T limit cut to 50,000 the same case
       fails as late. Also make test (slide_capacity, slide_guard,
       slide_mixes) and make unit-ladder (budget).
   * - Two 256-strike chains starting together, or a chain of 136 even and 120
       odd strikes, end after 170 cycles.
     - medium
     - No hardware fix. The figure is stated for one refresh on an idle
       engine, chains share the lanes block by block, and the host balances
       strike parity.
     - make test (unbalanced_chain, deltas), make unit-sched (round robin of
       two chains refreshing at once)
   * - A chain whose only dirty strikes sit in its 16th block scans 15 clean
       blocks first, and its first delta leaves at 51 cycles.
     - high
     - Per-block window unions and non-rail flags in flops, so the scan skips
       clean blocks.
     - make test (dr9_last_block)
   * - Both sides' ladder pipelines read and write one leaf RAM in the same
       cycle during a slide.
     - medium
     - One leaf RAM per side in each copy.
     - make test (slide_both_sides), make unit-ladder (both_sides).
       random_books does not set this up, because it has no slide.
   * - With random order IDs one hash overflows the 32-entry CAM at about
       14,000 live orders.
     - high
     - Two candidate sets in two halves of 8,192 sets. The model measures the
       capacity for sequential and random IDs (``make capacity``).
     - make test (full_random, errors), make capacity. full_random adds random
       IDs to one book up to its first refusal, and errors fills both candidate
       sets of one ID and the CAM. make capacity runs the model only.
   * - A clear-book during a slide left a queued scrubber add, which later
       wrote a phantom level for a dead order.
     - high
     - A clear-book or removal ends the book's slide and drops its rebuild
       state, and each queued add carries the book epoch.
     - make test (walk_clear_queued, walk_remove_readd, slide_clear_remove),
       make unit-order_table (slides), make unit-ladder (clear_build_and_fold),
       make unit-ot_addq
   * - A strike removed and re-added in the same slot whose first result equals
       the old last delta emitted nothing, and an in-flight result of the old
       strike could be emitted for the new one.
     - medium
     - The first dispatch after an add is forced out, and an add or removal
       drops every result of its strikes still in the lanes.
     - make test (dr13_remove_readd). The strike is added again in the slot
       after its removal, because one sched command is applied per event.

Second review of the plan
-------------------------

A second reading of the plan against the requirements gave the cases below.
Each was turned into a directed top-level case and run on the RTL, and most
also into a case of a unit test.

.. list-table::
   :header-rows: 1
   :widths: 32 8 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Book 0 empties its best bid 100 and the next slot, two cycles later,
       empties book 1's best bid 500. If one search per side were shared by all
       books, the newer search would cancel the older and book 0 would keep 100.
     - high
     - No change was needed. Every occupancy update starts its own pipelined
       search per side, none is cancelled, and results land three cycles later
       in update order.
     - make test (review_best_cancel), make unit-best (searches two cycles
       apart)
   * - A block's windows span 9,000 to 10,500 ticks with every rail low at a mid
       of 8,800. The ask side empties and the book comes back at 10,800. A test
       on the union and the non-rail flags alone skips the block, so all 16
       deltas stay at 0.
     - high
     - Already in the design. Each block also keeps the OR of its low rails and
       of its high rails, and is a candidate above its union with a low rail or
       below it with a high rail.
     - make test (review_block_skip), make unit-sched (skip jump)
   * - A gap on feed 0 makes books 0 and 1 stale, but the slot token names book
       0 only, so book 1's refresh runs on and its bank swap is applied.
     - high
     - Every slot token carries the stale flags of all books (already so). A
       dispatch could still leave in the cycle its stale-marking token was
       applied, so books that a token makes stale or leaves without a mid are
       now held from that cycle.
     - make test (review_gap_stale), make unit-sched (gap), make
       unit-ingress_cfg (random traffic, where a gap marks both books of feed 0
       stale)
   * - The window slides up by 2,048 and the next event adds a bid at 4,100 in
       the entering range. The level is quiet until its fold, so the block
       reports the old best bid, uncrossed, and keeps emitting deltas.
     - high
     - The side that the window moves past is built only if it holds an order
       beyond that edge when the slide is accepted. Otherwise its entering
       levels are live at once. A side being built reports empty with its window
       flag until it is exact, so the book has no mid.
     - make test (slide_review_cross)
   * - A strike is dispatched at a mid below its window and again at a mid
       inside it. The older result sets the rail low while the newer is in
       flight, a third mid below the window finds the strike clean, and the
       newer 0.3 stands.
     - high
     - A result sets the rail only if no younger dispatch of its strike is in
       its lane (a 12-cycle history), which replaces the per-strike flight
       counts.
     - make test (review_rail_overwrite), make unit-sched (overtaken).
       dr4_rail_in_flight does not set this up, because its mids never go
       below, inside and below a window again within a lane latency.
   * - An immediate bank swap rides on a late duplicate (sequence 95 after 100)
       and its refresh is stamped 95.
     - high
     - Already in the design for commands, which are applied only by accepted
       events. A token of a dropped event now also updates no mid and no stamp,
       and an assertion checks that it names no book.
     - make test (review_old_stamp), make unit-sched (dropped)

Review of the landed RTL and the slide design
---------------------------------------------

A reading of the landed RTL, and the design of the window slides, gave these.

.. list-table::
   :header-rows: 1
   :widths: 32 8 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The event inputs reached the 64-bit sequence compare and the slot
       register through an empty skid buffer, so the integrator had to drive the
       port from flops.
     - medium
     - Beats land in an issue register or the FIFO, o_ev_tready comes from a
       flop, and the apply logic feeds the order table's input register, so the
       first delta stays within 40 cycles.
     - make elab (event port), which fails if a bit of the event port reaches
       any logic but multiplexers before the FIFO or the issue register, with
       the small allowance for i_ev_tvalid and i_ev_tid given in syn/README.rst.
       It failed on a copy of the RTL whose sequence compare read i_ev_tuser,
       and on one that loaded the compare results on an accepted beat.
       make unit-ingress_cfg (input probe) shows that o_ev_tready and the slot
       do not follow the event inputs within a cycle, and make test (deltas)
       measures the first delta at 39 cycles. The PORTS section of make synth
       times the logic, and on the release tree no event input bit reached an
       output or another unit before a flop, with 10 cells at most
       (i_ev_tvalid).
   * - Strike state was held three times over in flops (73,765 flop bits in
       qlb_sched and 33,133 in qlb_delta), which needed a frontend unroll limit
       of 65,536.
     - medium
     - One chain bit and a two-bit rail state per strike in qlb_sched only,
       written through decoded per-block enables. The lanes keep only the last-
       delta RAM. The counts fell to 37,158 and 8,573 flop bits.
     - make test (review_triple_dispatch, dr13_remove_readd, restarts), make
       unit-sched, make unit-delta. The flop counts come from Yosys on each
       unit alone and were not measured again.
   * - No top-level case filled the order table, so the RTL had never run with a
       full table.
     - medium
     - Two cases fill one book, one with random IDs past the first refusal and
       one with sequential IDs to 65,568 live orders, then clear and refill it.
     - make test (full_random, full_sequential)
   * - A slide is reported by the ladder four cycles after ingress reports a
       command. A command in the next slot was reported first, so BCMD_DONE held
       the older slide.
     - medium
     - The register block delays the ingress reports by that lag and asserts
       that the two sources never meet.
     - make unit-ingress_cfg (slot order)
   * - A waiting slide's book is cleared and slid again while another build
       runs, and a queue sized one per book overflows.
     - medium
     - One waiting slide per book, dropped in the cycle the book's epoch
       advances. The ladder sends the next request only after the previous slide
       has ended, so a second walk never adds into a rebuild RAM that is still
       folding.
     - make test (walk_two_books, slide_queued), make unit-order_table
       (slides). walk_two_books clears the waiting book and slides it again
       during the other book's walk, and slide_queued queues three slides one
       behind the other.
   * - A dense book stalls the walk behind 65,568 rebuild adds for about 82,000
       cycles. Another book cleared in every slot meanwhile brings its 15-bit
       epoch round, and a retired entry comes back to life.
     - high
     - The retire walk keeps its own index, separate from the slide scan, so
       every set is visited within 16,384 slots.
     - make unit-order_table (epoch_wrap). A full book 0 holds its walk
       behind 65,562 adds for 65,572 cycles. Book 1 has six orders in set
       indices 1 to 3, which the scan passes in its first steps, and is
       cleared in each of the next 32,768 slots, so its epoch is back at
       theirs while the walk still waits. A modify, delete or execute of each
       old ID must then give UNKNOWN, and an add of it must be placed as a new
       order. On a copy of qlb_order_table whose retire steps read the scan
       index during a build, a_walk_behind stops the part, and with the
       assertions let run on, every old ID is found again.
   * - A side with no update in a slide's slot keeps its best as an offset from
       the old base, so its beats report a price off by the shift.
     - high
     - Both sides' offsets move by the shift when the slide commits.
     - make unit-best (slide cases), make test (slide_up_down)
   * - Fold and summary updates arrive in the same cycle as an event update of
       the other side, but one search pipeline takes one update a cycle.
     - high
     - One search pipeline and leaf copy per side.
     - make unit-best (slide cases, with folds in the cycles of a slot's ops),
       make formal-best (bid, ask). The proof leaves slides and folds free,
       but none of its covers reaches a fold, so a fold beside an event update
       is not shown within its 13 steps.
   * - An entering level passed by the folds while empty and later given an
       order reports a record with no snapshot.
     - low
     - Such a level is live from the pass on, which the interface note now
       states.
     - make test (slide_mixes), which reports 46 such levels (passed_untouched)
   * - The other book of the small build restarts twice while the checked
       strike waits, and its blocks take their turns in the block queue. The
       strike is dispatched 9 cycles after its refresh starts, past the stated
       bound of 8.
     - low
     - No RTL change. The bound in the interface note is 9 cycles to dispatch,
       and the bound to the delta port adds the lane and the FIFO wait.
     - make formal-sched_bound (the cover reaches exactly 9), make
       formal-delta_port
   * - A RESYNC sets a feed's sequence back, or a book is bound again to
       another feed, and a strike of that book leaves with a stamp at or below
       its last one, where the interface note promised a strict rise.
     - low
     - No RTL change. The interface note states the condition under which the
       stamps of a strike rise.
     - make formal-sched_order, make formal-delta_stamp. Both assume the
       condition that the interface note states.

Feed handler plan
-----------------

The feed handler plan was read by one reviewer who had only the requirements,
the plan and ``qlb_top``'s event input. The plan was fixed before design work.
The last column names the runs that set up each case. ``make fh-test`` runs the
top-level cases of ``dv/tests/cases/fh``, and ``make unit-fh_arb`` and
``make unit-fh_decode`` the unit testbenches, with the part in parentheses.

.. list-table::
   :header-rows: 1
   :widths: 32 8 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A retried request is answered twice. The first copy is taken, the output
       stalls, and the second copy is popped as a duplicate by moving the read
       pointer past it, which frees the first copy's words before the reader
       has read them.
     - high
     - Buffer space is released in packet order. A packet's words are freed
       once it has been read or dropped and every packet before it on the
       line has been released.
     - make fh-test (fh1_answer_twice), make unit-fh_arb (fh1_1, fh1_twice_2)
   * - A resync during an open gap flushes the held packets, and the next
       packet sets a baseline 250 messages on, none of them counted. The event
       sequence restarted at EVENT_BASE, so ``qlb_top`` either drops every
       event as old or sees no gap.
     - high
     - A resync is a lost gap. The range up to the new baseline is counted,
       the event sequence keeps running and skips one number, and EVENT_BASE
       takes effect only until the first packet after reset. After a reset of
       the feed handler alone, EVENT_BASE is written above the sequence that
       ``qlb_top`` expects next, so ``qlb_top`` counts the loss as a gap.
     - make fh-test (fh2_resync_gap, session_change), make unit-fh_arb
       (fh2_3, fh2_plain_4), make fh-sys
   * - A leads B by 2,000 cycles at full line rate and loses one packet. A
       reader of 8 bytes a cycle gains only the skipped header bytes on the
       arriving line, so the backlog takes about 100,000 cycles to drain, and
       15-byte deletes cap an 8-byte decoder at 0.53 events a cycle.
     - medium
     - The line buffer is four interleaved banks, the reader takes four words
       a cycle, and the decoder walks one message a cycle from a 32-byte
       window.
     - make fh-test (fh3_lead_loss, drain_behind_gap, event_rate), make
       unit-fh_decode (rate_9)
   * - HIGH_WATER compared the free space of a line buffer. During an output
       stall the buffer fills with taken but unread packets and a gap is
       declared lost at once with no request. With small packets the
       descriptor FIFO fills long before the words do.
     - medium
     - The guard compares the words and descriptors held behind the gap, from
       the first packet that is ahead to the write pointer, and the descriptor
       FIFO holds a buffer full of the smallest book packets.
     - make fh-test (fh4_hold_stall, fh4_hold_words, hold_descriptors), make
       unit-fh_arb (fh4_words_5, fh4_desc_6, fh4_stall_7)
   * - A gap of 1,000 messages with REQ_MAX 256 and a server that answers at
       once. The next chunk was requested only after a timeout, each timeout
       used a retry, and 232 messages were declared lost although every request
       was answered.
     - medium
     - The next chunk is requested as soon as N reaches the end of the last
       one, the timer restarts whenever N moves, and only a timeout with no
       progress uses a retry.
     - make fh-test (fh5_chunks), make unit-fh_arb (fh5_8, chunks_17)
   * - A drop decided at TLAST was followed by a discard up to the next TLAST,
       which threw away the next good packet, so an error on A at packet k and
       on B at packet k + 1 lost k + 1 on both lines.
     - low
     - A drop decided at TLAST resumes at the next beat. Only a drop decided
       before TLAST, a reset or a resync discards up to a TLAST.
     - make fh-test (fh6_tlast_errors, drop_order)

Feed handler protocol models
----------------------------

The arbitration and recovery rules were model-checked in Murphi before the
arbiter and recovery RTL was written (``make model``, described in
``formal/murphi/README.rst``). Each counterexample changed a rule of the
interface note and became a directed test.

.. list-table::
   :header-rows: 1
   :widths: 32 8 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With recovery disabled, a loss at confirmation meets a head that can be
       taken and is dropped. The take moves N only part of the way to G, and
       the gap stays confirmed with no request and no timeout, so it hangs
       until the hold guard or a resync.
     - high
     - A loss that meets a take waits, and is made at the next decision that
       takes nothing while N is below G.
     - make model (qlb_fh_protocol), make unit-fh_arb (m1_pending_loss), make fh-test
       (m1_pending_loss)
   * - After a resync the lagging copy on B arrives first, its sequence below
       the old N sets the baseline, and messages already delivered are
       delivered again.
     - high
     - After ``CTRL.RESYNC`` the baseline is never below the old N, and a head
       ending at or below it is a duplicate. A SESSION_HI write starts a new
       sequence space.
     - make model (qlb_fh_protocol), make unit-fh_arb (m2_resync_floor), make fh-test
       (m2_resync_floor)
   * - A loss raised in the decision that takes the head closing the gap is
       applied at the next decision with G equal to N, so an empty range is
       counted and the event sequence skips with nothing missing.
     - medium
     - The decision applies a loss only while N is below G, which the compare
       cycle flops beside the head flags.
     - make model (qlb_fh_arb_pipe), make unit-fh_arb (m3_empty_loss), make fh-test
       (m3_empty_loss)

Feed handler closure
--------------------

The proofs, the netlist runs, the deliberate test bugs and the stress cases
of the feed handler gave these. Each changed the interface note or the RTL, or
added a test.

.. list-table::
   :header-rows: 1
   :widths: 32 8 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - REQ_TIMEOUT 0 and REQ_RETRIES 14. Every cycle of a confirmed gap is a
       timeout, and the gap stands 17 cycles without N moving before its
       loss, past the stated bound of (REQ_RETRIES + 1) x REQ_TIMEOUT + 16.
       No design can use 14 retries in 16 cycles.
     - low
     - The interface note takes a REQ_TIMEOUT of 0 as 1 and states the
       bounds with max(REQ_TIMEOUT, 1). The RTL already acted so, and the
       model and the testbench's progress measure follow.
     - make formal-fh_progress (zero task)
   * - The netlist started from unknown values. The line check loaded its
       message walk pointer and count only at a packet's first beat, and
       synthesis folded that load into the increment, so the count stayed
       unknown, and the verdict of lines A and B at the first TLAST, then
       ``o_irq``, ``o_req_tvalid`` and ``o_ev_tvalid``, went unknown.
     - medium
     - The walk pointer and count are reset, as control state.
     - make fh-xcheck-gl
   * - A high word of a 64-bit pair released by a read of another pair, an
       unmapped counter slot reading line R's counters, and MSGS_LOST
       saturating late all passed every top-level case, because the host
       reads registers only after the drain, a low word before its high word.
     - medium
     - No RTL fault. A register unit testbench checks the register rules of
       the interface note, and two top-level cases read the unmapped slot and
       run with SESSION at its reset value.
     - make unit-fh_cfg, make fh-test (line_slot_unmapped, session_reset),
       make formal-fh_regs
   * - REQ_TIMEOUT 0 to 3 with a silent server. The recovery unit sent fewer
       requests than timeouts, because a retry that fell due in the cycle of a
       request was dropped, and the first retries after a confirmation merged
       into the request that the confirmation made.
     - medium
     - A retry that falls due in the cycle of a request becomes the next
       request, and the first timeout after a confirmation or a move of N
       starts 3 cycles later. The interface note states both rules.
     - make fh-test (stress_timeout_sweep, stress_timers_zero,
       stress_retries_max), make formal-fh_progress

Feed handler release review
---------------------------

A reading of the feed handler's RTL against its interface note before the
release gave these. Each row has a directed top-level case, written by the
model's generator.

.. list-table::
   :header-rows: 1
   :widths: 32 8 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A consumer stall keeps the reader queue full while 17 resyncs, or 17
       losses, each make a skip. The arbiter counted waiting skips in 4 bits,
       so the count wrapped and ``qlb_top`` would have seen no gap for 16 of
       them.
     - medium
     - Every waiting skip leaves in one reader queue entry that carries their
       number, and the decoder adds that number to the event sequence. The
       count saturates only after 65,535 skips behind a full queue.
     - make fh-test (resync_skips_stalled, loss_skips_stalled),
       make formal-fh_evseq, make formal-fh_order
   * - ARB_WAIT lowered during an open gap, and REQ_TIMEOUT lowered while a
       request is unanswered. The timers keep the value they were loaded
       with, which the interface note did not say.
     - low
     - No RTL change. The interface note states that each timer takes its
       register when it starts, and the model follows it.
     - make fh-test (wait_lowered_open, timeout_lowered_confirmed)
   * - CTRL.RECOVER cleared during a confirmed gap. The design declares the
       gap lost at once, which the interface note did not list.
     - low
     - No RTL change. The interface note lists it as a loss, and the model
       follows it.
     - make fh-test (recover_cleared_confirmed)
   * - HIGH_WATER exceeded by the words of a packet still being written. The
       design counts them, as the interface note says, and the model did not.
     - low
     - Model fix.
     - make fh-test (hold_partial_frame)
   * - FEED written while events wait in the event FIFO. The design gives an
       event the FEED of the cycle it entered the FIFO, as the note says, and
       the model that of the take.
     - low
     - Model fix. The events in flight at the write may carry either value,
       and the stream changes value once.
     - make fh-test (feed_write_backlog)
   * - CTRL.RESYNC while a consumer stall keeps heads waiting for a full
       reader queue. The design drops them at the resync and counts them
       lost, as the note says, and the model had taken them.
     - low
     - Model fix. The model holds takes behind a full reader queue.
     - make fh-test (resync_queue_full)
   * - A packet whose first book message follows skipped messages gives its
       first event 49 cycles after its last beat, past the 16 cycles of the
       latency target.
     - low
     - No change. The walk takes a cycle a message, as planned, and the
       README lists the miss.
     - make fh-test (latency_leading_skipped, a listed known failure)

The same reading corrected the interface note where it differed from the
design without a fault: retries that fall due while a request waits are sent
as one request behind it, the first timeout comes 2 and 1 cycles late at the
two largest values of REQ_TIMEOUT, G is lowered only at decisions that take
nothing, and reset defines the valid, ready and interrupt outputs rather than
every output. It also drove three outputs of the line unit from registers of
their own and added messages to the top level's assertions. A request and an
overlap take across 2^32 got a passing case (seq_carry_32).

Faults found at the ports after the release
-------------------------------------------

Directed cases at ``qlb_top``'s ports after the release gave these. Each case
fails on the release RTL and passes after its fix, except where the row says
otherwise. The fixes changed the best tracker's tokens and the scheduler's
block queue, and the scheduler's dispatch-bound proof on the merged design
found the row of the three restarts.

.. list-table::
   :header-rows: 1
   :widths: 32 8 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A book's ask leaves the window, a slide brings it back, and the fold of
       that level ends the ask side's wait. The book's bests change with no
       slot of the book, so no token reaches the mid unit and the scheduler,
       and the deltas stay at the old mid until the book's next event.
     - high
     - The best tracker marks a book whose search result or window flags land
       outside its own slots and sends a bests-only token for it in a cycle
       without a slot token. The refresh is stamped with the newest accepted
       sequence of the book's feed. A slide carried by another book's event
       that leaves its book waiting clears that book's mid in its token.
     - make tb-test (refresh_fold_mid, soak_slides), make unit-best
   * - 65,536 orders of quantity 1 at one price enter the window in a slide.
       The fold check read bit 16 of the count and bit 48 of the quantity as
       signs and stopped the simulation at a legal fold.
     - medium
     - The check takes both fields as unsigned and asks that the folded level
       hold no more orders than quantity and no more quantity than its orders
       can carry. A planted negative fold in the ladder unit test still trips
       it.
     - make tb-test (fold_full_level), make unit-ladder (full_level,
       full_quiet, empty_fold, the fold check)
   * - 190 strikes at rails, K alternating between 4 times and a quarter of the
       mid, ahead of two strikes near the money. Every block's window union
       holds ln S, so the scan read twelve clean blocks first and the first
       delta took 50 cycles (102 with 1,024 strikes).
     - medium
     - Each block also keeps the lowest lo of its strikes at the low rail and
       the highest hi of those at the high rail, opened on every change that
       can break them and made exact again by a rescan, and the scan reads a
       block only if one of its strikes can be dirty.
     - make tb-test (latency_rail_blocks), make unit-sched
   * - One book's 256-strike refresh fills the 4-deep block queue, and a second
       book's best moves. Its first block waits behind up to four blocks of the
       first, and its first delta took 54 to 74 cycles.
     - medium
     - The queue became 4 dispatch slots that the books with slots take in
       turn, one pair each, with the last free slot kept for a book that holds
       none. With two or more other books refreshing, a new refresh could
       still wait for a slot (next row).
     - make tb-test (latency_shared_lanes), make unit-sched
   * - Two or three other books refresh 256-strike chains and a fourth book's
       best moves. The others hold every slot, so its first block waits until
       one of their blocks is done, and its first delta took 41 to 58 cycles
       (latency_three_books).
     - medium
     - A book takes at most two slots, 8 at full size, with the last free one
       kept for a book that holds none. A book whose refresh has started goes
       ahead of the others' turns in the pick until its first block is
       scanned, and in the dispatcher until its first pair is sent. With five
       or more other books refreshing, a new refresh could still wait for a
       slot (see the row on five to fifteen refreshes).
     - make tb-test (latency_three_books), make unit-sched (new book beside
       two and four chains)
   * - A book restarts three times in a row, each restart scanning its first
       block into a slot with the old ln S, and the scan of the new ln S waits
       behind them. A dirty strike was dispatched 9 cycles after its refresh
       started, against the 8 that the proof states.
     - medium
     - A block scanned again while an older scan of it still waits adds its
       strikes to that slot, so a book holds at most one slot a block. The
       proof's environment also takes the best tracker's token rules.
     - make formal-sched_bound, make unit-sched
   * - The SDC gave the ports no minimum delay, so the tools took 444 ps for
       hold too, and hold at the ports and unit boundaries was never checked.
     - medium
     - Minimum port delays model the neighbouring flop at the fast corner, and
       the layout report gives the port slacks and fails on a negative one.
     - make pnr-<unit> (see the layout notes)
   * - Five to fifteen other books refresh 128- or 256-strike chains, and a
       last book's best moves 0 to 58 cycles after the last of their events.
       The others hold all 8 slots, so its first block waits until one of
       their blocks is done, and its first delta took 44 to 109 cycles.
     - medium
     - Each book has two dispatch slots of its own, kept as a two-entry ring,
       and the next book is a round robin over the books with slots, so a
       new refresh always finds a slot and its first block goes ahead of the
       turns.
     - make tb-test (latency_many_books, latency_every_book), make unit-sched
       (new book beside 8 and 15 chains)
   * - A slide of book 0 folds while book 0 sends an event every 2 cycles, so
       fold beats and the book's slot tokens alternate. Each fold marked the
       book owed in the cycle of one of its slot tokens, the owed flag never
       fell, and a_owed_served stopped the run 81 cycles after the first
       snapshot beat, although every beat and delta was right.
     - low
     - The check's age restarts whenever a token or clear of the book
       carries its updates, so it measures the wait of the oldest update that
       nothing has carried.
     - make tb-test (slide_own_events)

Runs behind the tables
----------------------

We ran every case, unit test and proof named in the tables on the release
tree, and each passed:

* ``make tb-test`` on all 76 top-level cases, among them every case named
  above, on seed 1, with 76 passed and 0 failed, and the coverage run of the
  same cases in ``make ci`` with the same result;
* ``make unit`` (``make unit-ingress_cfg``, ``make unit-sched``,
  ``make unit-best``, ``make unit-delta``, ``make unit-ladder``,
  ``make unit-order_table`` and ``make unit-ot_addq``) at both sizes, with no
  failed check;
* ``make formal``, every task of every proof;
* ``make elab``, with its event-port check;
* ``make capacity``, which places 65,568 orders with sequential IDs and 44,868
  with random IDs before the first refusal;
* ``make synth``, whose PORTS section found no event input bit that reaches an
  output or another unit before a flop.

The feed handler plan and model rows were run on the tree that added the
feed handler: ``make fh-test`` on its 64 top-level cases with 64 passed and 0
failed, ``make unit-fh_arb`` with 33 passed and ``make unit-fh_decode`` with
12 passed, ``make fh-sys`` with 4 passed, and ``make model`` with both models
passing. The closure and release review rows were run on this tree:
``make fh-test`` with 100 passed, 0 failed and latency_leading_skipped failing
as listed, ``make unit-fh_arb`` with 34 passed, ``make unit-fh_decode`` with 12
passed, ``make unit-fh_cfg`` with 3 passed, and every task of the feed
handler's proofs in ``make formal``. ``make model`` was not run again.

The rows of the faults found at the ports after the release were run on this
tree in ``.ci/run``: the top-level cases with 84 passed and none failing,
every unit test of ``make unit`` with no failed check, and every task of
``make formal``. The port-hold row was run
as
``make pnr-<unit>`` on the units that the layout notes list for this tree.

The Yosys flop counts of qlb_sched and qlb_delta in the strike-state row were
measured by hand on an earlier tree and not repeated. Every row now names a
directed test. The old design of the slide row was never built, so
its 163,510 cycles are computed from its 2.5 cycles an add, not measured.
