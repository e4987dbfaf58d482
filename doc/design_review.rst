Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each line below was shown with a worked failing
case, and the architecture was changed to fix it. The last column names the
top-level case in ``dv/tests/cases`` (run by ``make test``) that exercises the
fix.

.. list-table::
   :header-rows: 1
   :widths: 40 8 36 16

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
     - dr1_named_commands
   * - The bid best at 100 empties and a modify moves the same order to 130.
       The search started at the removal returned 99 three cycles later and
       overwrote the best of 130.
     - high
     - Every ladder update gets its own pipelined search over the occupancy
       after that update, with the leaf write forwarded into its read. Results
       land in update order, so an older search can never overwrite a later
       add.
     - dr2_best_search, corners
   * - A clear-book reached the best tracker's summary three cycles after an
       add at the same level entered the ladder, which then read the stale
       level and revived it.
     - high
     - The ladder owns the summary flops and leaf RAM and forwards them in its
       read-modify-write. The best tracker keeps a copy for searching.
     - dr3_clear_after_add
   * - A strike at a rail is dispatched and a second mid arrives before its
       result. The scan still sees the old rail and skips it, so the stale
       result stands.
     - high
     - The rail state becomes none at dispatch and the in-order lane result
       sets it again.
     - dr4_rail_in_flight, restarts
   * - A strike at rail 0 with window 103.6 to 116.8 while the mid jumps from
       100 to 120. It is neither inside the window nor off a rail, so it stays
       at 0 where the true delta is 1.
     - high
     - The rail state records low or high, and a strike is also dirty when
       ln S lies beyond its window on the side away from its rail.
     - dr5_rail_jump
   * - A bank swap after the last mid change at sequence 12 re-emitted strikes
       with sequence 12, and commands had no ordered path to the scheduler.
     - high
     - Every slot sends a token to the scheduler. A command and its event's
       own mid change are one refresh stamped with that event's sequence.
     - dr6_swap_with_mid, swap_midrefresh, reconfig_load
   * - A slide with 65,536 entering orders while a fifth of the events are
       price-moving modifies on the sliding side took 163,840 cycles.
     - high
     - Scrubber adds go to a rebuild RAM of their own and a fold pass adds it
       into the level RAM. Level beats carry two records.
     - not covered: slides are not built
   * - Two 256-strike chains starting together, or a chain of 136 even and 120
       odd strikes, end after 170 cycles.
     - medium
     - No hardware fix. The figure is stated for one refresh on an idle
       engine, chains share the lanes block by block, and the host balances
       strike parity.
     - unbalanced_chain, deltas
   * - A chain whose only dirty strikes sit in its 16th block scans 15 clean
       blocks first, and its first delta leaves at 51 cycles.
     - high
     - Per-block window unions and non-rail flags in flops, so the scan skips
       clean blocks.
     - dr9_last_block
   * - Both sides' ladder pipelines read and write one leaf RAM in the same
       cycle during a slide.
     - medium
     - One leaf RAM per side in each copy.
     - random_books (both sides at full rate), slides not built
   * - With random order IDs one hash overflows the 32-entry CAM at about
       14,000 live orders.
     - high
     - Two candidate sets in two halves of 8,192 sets. The model measures the
       capacity for sequential and random IDs (``make capacity``).
     - errors (full set), ``make capacity``
   * - A clear-book during a slide left a queued scrubber add, which later
       wrote a phantom level for a dead order.
     - high
     - A clear-book or removal ends the book's slide and drops its rebuild
       state, and each queued add carries the book epoch.
     - not covered: slides are not built
   * - A strike removed and re-added in the same slot whose first result equals
       the old last delta emitted nothing, and an in-flight result of the old
       strike could be emitted for the new one.
     - medium
     - A per-strike flag forces the first result out after an add, and a
       per-strike add count drops stale results.
     - dr13_remove_readd
