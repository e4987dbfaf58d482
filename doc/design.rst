Queenstown-LOB design notes
===========================

The block has two pipelines. The book pipeline (ingress, order table, ladder,
best tracker, mid and log) is in order with a fixed latency, and it carries
one event every 2 cycles. That 2-cycle slot is the unit of issue. The delta
pipeline (scheduler and delta lanes) runs on its own time, because the
scheduler keeps only the newest ln S of each book. Neither pipeline stalls
inside. A unit that feeds an output FIFO issues work only when it holds a
credit for the worst case that the work can produce, so backpressure stops new
work at the issue point and never a stage in the middle.

Units
-----

==================  =========  ====================================================
Unit                Latency    Content
==================  =========  ====================================================
qlb_ingress         2          16-beat event FIFO, issue register, issue gate
                               with level credits, per-feed sequence check,
                               subscription match, per-feed book-command FIFOs
qlb_order_table     4          two hashed halves of 4-way sets, 32-entry CAM,
                               forwarding from every operation between read and
                               write-back, epochs, reset sweep and background walk
qlb_ladder          3          per-side level and leaf RAMs, summary flops,
                               read-modify-write with same-level and same-leaf
                               forwarding, window check
qlb_best            5          summary and leaf copies, rotated two-level search,
                               flags, stale flags, level beat FIFO, slot tokens
qlb_mid_log         6          mid, leading-zero count, 1,024-segment log table
qlb_sched           6          per-feed command FIFOs, rail states, block window
                               unions, block scan, dispatch of one even and one
                               odd strike a cycle, restarts, round robin
qlb_delta           13         two lanes with the 32 x 18 Baugh-Wooley multiply,
                               shift, CDF table and interpolation, change filter
                               and delta FIFO
qlb_cfg             3 (read)   AXI4-Lite registers, counters, interrupts,
                               command staging
==================  =========  ====================================================

Latencies are in cycles from a unit's input to its output. From the event beat
to the first delta, the path is 39 cycles.

Slots and commands
------------------

A book command rides in the slot of the event it precedes and only updates
flops (subscription entry, epoch, window base), so it costs no slot of its
own. Every slot leaves the book pipeline as a token to the scheduler, with the
whole stale vector and the new ln S when the mid changed. A book whose bests a
fold or a window flag moves outside its own slots is marked, and the best
tracker sends a bests-only token for it in a cycle that has no slot token,
picked a cycle ahead by round robin. It skips the book of the token just sent
and the books of the slot two cycles on, so two tokens of one book never meet
in the mid unit, and a slot token of the book settles the mark. A bests-only
token applies no command. A sched command waits
in its feed's FIFO in the scheduler and is applied by the token of its event.
A block command updates all its strikes in the cycle the token is applied, in
the scheduler and in both lanes, so the command FIFO drains at one command per
event whatever the commands are.

Order table
-----------

Each half is one RAM row per set, read for both candidate sets in the same
cycle. An operation reads at cycle r, compares at r+1, resolves at r+2 and
writes at r+3. The compare stage takes the rows of the operations two and three
ahead, and the resolve stage the row of the operation just ahead, so every
event sees the newest state of its sets. When no event uses the port, the walk
reads a row and rewrites the entries of retired epochs as empty. It reads the
next row of its retire index or, while a slide is built, of its scan index, so
every row is visited within 2 x 8,192 walk cycles however long a slide stalls
the scan. At full load that is 16,384 slots, in which one clear a slot advances
an epoch 16,384 times, half of the 32,768 that bring a 15-bit epoch round. CAM
entries are cleared in the cycle their book's epoch advances, so the retire
walk does not visit the CAM.

A slide build reads every set index once, starting where the last build's scan
stopped, and then the CAM in groups of 8 entries. Each live order of the book
that enters the window, or lies beyond it on the market side, goes into a
64-entry add queue that sends one add a cycle to the ladder. A step is issued
only when the queue can take 8 adds from it and from every step still in
flight. An event's ladder operations are marked walked when its set or CAM
entry was read by a step that resolved before the event, so the pipeline order
decides and the forwarding gives the walk the newest state. A clear, removal or
add of the book ends its build at once, and the adds still queued are dropped
at the head by their epoch. Waiting slides are held one per book in acceptance
order, and an epoch advance of the book drops its waiting slide.

The unit is two modules under ``qlb_order_table``, which only connects them.
They are laid out as separate tops at the reduced size.

=============  ===============================================================
Module         Content
=============  ===============================================================
qlb_ot_rows    reset sweep, issue, compare, resolve and write stages, the two
               RAM halves, epochs, overflow CAM (``qlb_ot_cam``) and output
               stage (``qlb_ot_output``)
qlb_ot_walk    slide walk, waiting slides (``qlb_ot_slides``) and rebuild add
               queue (``qlb_ot_addq``)
=============  ===============================================================

Ladder and best tracker
-----------------------

The ladder owns the occupancy. A level counts only while its leaf bit is set,
and a leaf word only while its summary bit is set, so a clear is one write of
the book's summary words. The best tracker keeps its own copy of summary and
leaf words, written from every ladder update. Every update starts its own
pipelined search: a priority encode over the summary word it carries, rotated
by the window base, a leaf read and a second encode. The leaf word is written
in the cycle of its own search's read and forwarded into it, so each search
sees exactly the occupancy after its update and results land 3 cycles later in
update order. The beat and token of a slot therefore carry the bests after that
slot even while the next slot's updates arrive.

Each side runs its ops through a four-stage read-modify-write pipeline. An op
reads its level and leaf words in c0, is classified in c1, adds in c2 and
writes back in c3, one op a cycle. The three ops ahead of a read have not yet
written their words when it returns, so c1 takes the words of the ops two and
three ahead from the c3 and c4 registers, and c2 takes the word of the op just
ahead from the c3 register. A leaf word is forwarded only if no clear of its
block landed in between.

A level written during a slide holds a signed partial sum, which the fold
engine marks in a bitmap of the side's 4,096 ticks. The side reads that flag in
two steps. In c0 it takes the 64-bit flag word of the op's block, and in c1 it
selects the op's bit from the registered tick. A fold's block index comes from
a register, but its position within the block comes late from the fold pick,
which depends on the quiet op in c1. The split keeps that position out of the
4,096-way select. The word is sampled in the cycle of the RAM read, so the op
sees the same flags and no cycle is added.

During a slide the ladder sends fold and summary-word updates on a second port,
in the same cycle as an event op of the other side, so each side has its own
search pipeline and leaf copy. Bests are kept as offsets from the window base.
When a slide commits, both offsets of the book move by the shift, because an
accepted slide never moves a live best out of the window and the same level
stays best. The window flags from the ladder report a waiting side as empty in
every beat and token of its book.

Fold beats wait in a queue of FOLD_CREDITS entries and take the cycles that
slot beats leave free. The level FIFO holds LVL_FIFO_DEPTH + FOLD_CREDITS
beats, and the pop of a fold beat returns a fold credit to the ladder instead
of a level credit to ingress. Snapshots are held while an accepted slide's
command beat is still inside the unit, which keeps a slide's records behind
its command record.

Slide control
-------------

Four modules run the window slides of the ladder. qlb_ladder_slide decides
each slide in the cycle of its slot and holds the per-book window state.
qlb_ladder_phase takes the active slide through its walk, drain, fold and
completion phases. qlb_ladder_snap sends the fold snapshots and completion
records to the best tracker against FOLD_CREDITS credits, and qlb_ladder_guard
leaves a slot empty when a folding side has found no free ladder cycle for the
set number of slots.

A clear or an instrument command on the active book ends the slide in the
cycle of its slot. The active book is always pending, so the drop is decoded
by comparing the slot's books with it. Rebuild adds and beyond counts are not
gated by the drop. The rebuild RAM and the beyond counters forget the book in
the drop cycle, so an add that arrives with the drop goes with the rest of the
slide. The rebuild RAM reads at the add address through the whole build and at
the fold address while its side folds, so its read port depends only on
registered phase flags. A read that no add or fold asked for is never used.

The best tracker samples the window flags of a slot four cycles after the
slot's meta reaches the ladder, once the summary holds the slot's own level
updates, and by then the next slot may already have been accepted. The flags therefore read the pending, build and
side-done state of the book two cycles late, together with the summary as it
is, so the flags a slot carries never include the next slot's slide or clear.

Scheduler and lanes
-------------------

Strikes sit in blocks of 16. Each block keeps, per bank, the union of its
strikes' windows rounded outward to 16 bits, two rail bounds and the flags of
its strikes' rail states, so the scan compares ln S against every block of a
chain in one cycle and reads only blocks that can hold a dirty strike. A
strike at the low rail is dirty only while ln S is at or above its lo, and one
at the high rail only while ln S is at or below its hi. The low bound is the
lowest lo of the block's strikes at the low rail in the owner's active bank,
and the high bound the highest hi of those at the high rail, both kept in
their upper 12 bits. A block is read when one of its strikes is at no rail,
when a strike is at the low rail and ln S is at or above both the union's lo
and the low bound, or when a strike is at the high rail and ln S is at or
below both the union's hi and the high bound. A block whose strikes all sit at
rails away from the mid is therefore skipped even when its union holds ln S.

The bounds must never be tighter than the strikes they cover. A rail result
of a strike of the block, a claim of the block and a bank swap of its owner
each open the bound they can break (to the full range) and mark the block
loose. The scan reads a loose block again in a cycle in which the pick issues
nothing, and every scan read also counts. The exact bounds are taken from the
windows and rail states of the read over the read stage and two more
registers, and written three cycles after the read. The write is dropped when
the block was claimed, its owner swapped banks or a rail result of the block
returned in between, and an opening in the write's own cycle wins over it.
Host writes cannot move a bound, because a window of the active bank is
refused while its strike is in a chain.

A dispatch sets a strike's rail to none. A result sets it again only when no younger dispatch of the
strike is in its lane, which the scheduler reads from a history of its own
last 12 dispatches. A strike add or removal drops every result of that strike
still in the lanes, and the first dispatch after an add forces its result out.
The rail state has a fourth value for a strike not dispatched since its add,
which gives that flag, so the scheduler keeps two rail bits and a chain bit
per strike in flops and the lanes keep nothing per strike but the last-delta
RAM.

The strike state is held block by block, with a chain bit and a two-bit state
for each strike. The scan and the dispatcher each read the 48 bits of one block
through a single 256-way mux. Every block also keeps its window unions for both
banks and a copy of the upper 16 bits of its owner's ln S and of the owner's
bank. The copy takes the book's next value in the cycle that a token loads a
new ln S, a swap flips the bank or a command hands the block to a book. Each
block then compares against its own copy and none selects among the books.

The book arbiter grants the next book with work and slot room after the last
one granted. A book whose refresh has started and whose first block has not
been picked is new, and new books are granted ahead of the others. In the
next cycle the pick takes the first eligible block of that book after its
last pick, wrapping. A flag on each block records whether it
lies after its book's last pick. The pick is two prefix ORs over the 256
blocks, one over the flagged blocks and one over all of them, and the prefix
that finds the pick also gives the book's new flags.

A scanned block with dirty strikes waits in a dispatch slot, which keeps its
block and the strikes still to go. Each book has two slots of its own
(BOOK_SLOTS), kept in age order as a two-entry ring, so a new refresh finds a
slot however many other books refresh. Two slots keep the lanes busy for a
single book, because the next block is scanned while the last one is sent. The
dispatcher sends one pair a cycle from the current slot, which is the oldest
slot of the current book, and the books with slots take the lanes in turn,
one pair each. The next book is the first book with a slot after the current
one, wrapping, with the current book last, so books alternate pair by pair and
a book alone takes every cycle. The choice is a round
robin over the 16 books, made from registered state for the next cycle, and
the pop and push of the cycle only select between precomputed results.

The slots are reserved at the pick. A book takes a slot only while it holds
fewer than two, counting the block in the read stage. In the dispatcher a
book is new from the start of its refresh to its first dispatch, and a new
book jumps the turns and goes next. The cycle after a jump takes the turns up
again from the book before it, with the jumping book last, and cannot jump
itself, so jumps take at most every other cycle from the other books. A book
limited to two slots cannot keep the pick from the others by restarting
often. A block scanned again while an older scan of it still waits adds its
strikes to that slot and hands its own reservation back, so a book holds at
most one slot a block and a restart never queues a stale scan ahead of the
new one.

A host write waits for dispatches of its strike and bank in the last
PRM_GUARD cycles. A dispatch in the write's own cycle is not checked, because
its lane reads the parameters in the next cycle and sees no write from that
cycle. The scan stalls while a window write is held at the port.

Delta lanes
-----------

Each lane is a fixed pipeline of 12 registers from the dispatch to the change
filter's output, and the delta FIFO adds one cycle. The parameter RAM is read
in the dispatch cycle and ln S - ln K is taken on its output. The Baugh-Wooley
multiply takes two stages (carry-save from 19 rows to 2, then the 50-bit add),
and the shift by SH + 5 and the add of c take one stage each. The CDF takes
five stages: magnitude, table read, span and folded base, interpolation
multiply, and fold and round. The filter reads the last-delta RAM one stage
ahead of its compare. The scheduler's history of LANE_DEPTH = 12 dispatches
must equal this depth, so a change of the lane depth changes both.
