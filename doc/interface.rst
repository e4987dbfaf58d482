Queenstown-LOB interface
========================

Queenstown-LOB keeps full-depth order books for up to 16 instruments (books) and
the Black-Scholes deltas of up to 4,096 option strikes written on them. Order
events enter on one AXI4-Stream port. Level records and deltas leave on two
more. The host configures the block through AXI4-Lite. This note fixes what is
seen at those ports, in enough detail to build a reference model from it.

All sizes below are the full-size build. The small build used by the formal
proofs has 2 books, 64 ticks in leaf words of 8, with window bases and slide
shifts in multiples of 8, 16 order entries with a 4-entry CAM, and 8 strikes in
blocks of 4. Port formats do not change with the build.

Clock and reset
---------------

The block has one clock, ``i_clk``, timed for 450 MHz, and one synchronous
active-low reset, ``i_rst_n``. Every output is defined from the first clock
edge with reset asserted. After reset is released the order table is swept
empty, which takes one cycle for each set of one half (8,192 cycles), and
``o_ev_tready`` stays low until the sweep is done. ``STATUS.INIT_DONE`` shows
the same.

Ports
-----

=====================  =====  =====  ===============================================
Port                   Dir    Width  Meaning
=====================  =====  =====  ===============================================
i_clk                  in     1      clock
i_rst_n                in     1      synchronous reset, active low
i_ev_tvalid            in     1      event beat valid
o_ev_tready            out    1      event beat accepted
i_ev_tdata             in     128    order ID, price, quantity
i_ev_tuser             in     100    sequence, instrument, side, type
i_ev_tid               in     2      feed
o_lvl_tvalid           out    1      level beat valid
i_lvl_tready           in     1      level beat accepted
o_lvl_tdata            out    256    two level records
o_lvl_tuser            out    144    sequence, bests, book, feed, flags
o_dlt_tvalid           out    1      delta beat valid
i_dlt_tready           in     1      delta beat accepted
o_dlt_tdata            out    128    two strike deltas
o_dlt_tuser            out    80     sequence, book, generation, bank
i_axil_awvalid         in     1      AXI4-Lite write address
o_axil_awready         out    1
i_axil_awaddr          in     16
i_axil_wvalid          in     1      AXI4-Lite write data
o_axil_wready          out    1
i_axil_wdata           in     32
i_axil_wstrb           in     4
o_axil_bvalid          out    1      AXI4-Lite write response
i_axil_bready          in     1
o_axil_bresp           out    2
i_axil_arvalid         in     1      AXI4-Lite read address
o_axil_arready         out    1
i_axil_araddr          in     16
o_axil_rvalid          out    1      AXI4-Lite read data
i_axil_rready          in     1
o_axil_rdata           out    32
o_axil_rresp           out    2
o_irq                  out    1      an enabled bit of IRQ_STATUS is set
=====================  =====  =====  ===============================================

The three streams follow AXI4-Stream. A beat moves when valid and ready are
both high, and a valid beat holds its content until it moves. The two output
ports accept backpressure at any time. Backpressure on the outputs stops the
input before any record or delta is lost.

Event stream
------------

One event is one beat.

=========  ==========  ===========================================================
Signal     Bits        Field
=========  ==========  ===========================================================
TDATA      63:0        order ID
TDATA      95:64       price in ticks, unsigned
TDATA      127:96      quantity, unsigned
TUSER      63:0        feed sequence, unsigned
TUSER      95:64       instrument
TUSER      96          side (0 bid, 1 ask)
TUSER      99:97       type
TID        1:0         feed
=========  ==========  ===========================================================

==========  ====  ===============================================================
Type        Code  Action on the book
==========  ====  ===============================================================
add         0     insert order (ID, side, price, quantity)
modify      1     replace price and quantity of a live order, keeping its side
delete      2     remove a live order
execute     3     reduce a live order by the quantity, removing it at zero
clear-book  4     remove every order of the book and clear its stale flag
==========  ====  ===============================================================

Codes 5 to 7 pass the sequence check, are counted as BAD_TYPE on the feed and
are dropped before the subscription match, so they never count as UNSUB. The
fields that an event type does not use are ignored. The side of a modify,
delete or execute is taken from the live order, not from the beat.

The input accepts one beat a cycle into a 16-beat FIFO and issues one event
every 2 cycles into the book pipeline. At a sustained rate of one event every
2 cycles ``o_ev_tready`` stays high. Bursts of up to 16 back-to-back beats are
absorbed. It falls only while the FIFO is full, which needs a sustained rate
above one event every 2 cycles, backpressure on an output, or slots left empty
by the slide guard (see Window slides).

Processing an event
-------------------

Each event is handled in three steps, in this order.

1. Book command. The head of the feed's book-command FIFO is applied if it is
   due (see Commands). At most one book command is applied per event.
2. Sequence check, per feed. The first event of a feed after reset or after
   ``CTRL.RESYNC`` sets the baseline and is accepted. Afterwards an event whose
   sequence equals the expected one is accepted. A higher sequence is a gap. It
   is counted (GAP), marks every book bound to the feed stale, and the event is
   accepted. A lower sequence (old or duplicate) is counted (OLD) and dropped.
   An accepted event sets the expected sequence to its own plus one, modulo
   2^64.
3. Subscription and book update. An accepted event whose (feed, instrument) is
   bound to a book acts on that book. An unbound one is counted (UNSUB) and
   dropped.

Only accepted events carry book or sched commands and give refresh stamps. An
event dropped for any reason still passes through the pipeline in its slot.

Order table
-----------

Orders are keyed by (book, order ID). The table has two halves of 8,192 sets of
4 ways and a 32-entry CAM. Half 0 indexes with ``fold0`` and half 1 with
``fold1`` of the order ID, each taken to its low 13 bits (its low 1 bit in the
small build). With ``c0 = id[12:0]``, ``c1 = id[25:13]``, ``c2 = id[38:26]``,
``c3 = id[51:39]`` and ``c4 = {0, id[63:52]}``, and ``rotl(x, n)`` a left
rotation of a 13-bit value::

    fold0 = c0 ^ c1 ^ c2 ^ c3 ^ c4
    fold1 = rotl(c0, 7) ^ rotl(c1, 2) ^ rotl(c2, 11) ^ rotl(c3, 5) ^ rotl(c4, 9)

An add goes to the candidate set with more free ways (half 0 on a tie), into
its lowest free way, and to the lowest free CAM entry when both candidate sets
are full. A way or CAM entry is free if it is empty or holds an order of a book
whose epoch has since advanced. An entry never moves once placed. The reference
model places orders by this rule, and so predicts exactly when an add finds the
table full.

The capacity measured by the reference model (``make capacity``) for one book
filled with adds until the first is refused:

================================  =========================================
Order IDs                         Orders placed before the first refusal
================================  =========================================
sequential from 0                 65,568 (every way and every CAM entry)
uniformly random 64-bit           44,868 (fixed seed)
================================  =========================================

Order events
------------

================  ============================================  =====================
Event             Outcome                                       Counted, book stale
================  ============================================  =====================
add               key live: dropped                             DUP_ADD
add               quantity 0: dropped                           QTY
add               both candidate sets and CAM full: dropped     FULL
add               inserted, level +quantity, +1 order           no
modify            key not live: dropped                         UNKNOWN
modify            quantity 0: dropped, order unchanged          QTY
modify            same price: level +(new - old), orders same   no
modify            new price: old level -old and -1 order, new   no
                  level +new and +1 order
delete            key not live: dropped                         UNKNOWN
delete            removed, level -quantity, -1 order            no
execute           key not live: dropped                         UNKNOWN
execute           quantity 0: dropped                           QTY
execute           below live: level -quantity                   no
execute           equal to live: removed, level -q, -1 order    no
execute           above live: removed, level -live, -1 order    QTY
clear-book        all orders of the book removed, levels empty  no, stale cleared
================  ============================================  =====================

The checks are made in the order listed for each type.

Ladder and window
-----------------

Each book has a window of 4,096 ticks, ``[base, base + 4096)``, with ``base`` a
multiple of 64 set when the instrument is added. A price inside the window maps
to level ``price mod 4096``. A window that reaches past 2^32 - 1 does not wrap
to price 0. An order whose price lies outside the window is
kept in the order table but changes no level and gives no level record. A level
holds the sum of the quantities of its live orders (49 bits) and their number
(17 bits), which cannot overflow with the table and CAM full.

Window slides
-------------

A slide moves a book's window by a signed shift ``d`` (BCMD_SHIFT), a multiple
of 64 with ``0 < |d| < 4096``. It is checked in its slot in this order and
refused with the first status that applies: UNBOUND, SLIDE_ARG, SLIDE_BUSY,
then SLIDE_BEST. SLIDE_ARG applies when ``d`` is outside that range, or when
``base + d`` is negative or ``base + d + 4096`` exceeds 2^32. SLIDE_BUSY
applies while the book has a slide in progress. SLIDE_BEST applies when a
non-empty side's best would lie outside the new window, which for ``d > 0``
means any ask below ``base + d`` or every bid below it, and for ``d < 0`` any
bid at or above ``base + d + 4096`` or every ask at or above it. Only the
levels inside the current window count for this check. A refused slide changes
nothing.

An accepted slide takes effect at once, before its slot's event. The leaving
range (in the old window and not the new) is emptied without level records,
and its orders stay in the order table outside the window. The entering range
(in the new window and not the old) is then built from the order table in the
background while events continue.

* The side whose market edge the window moves past (the bid side when
  ``d > 0``, the ask side when ``d < 0``) is built only if it holds at least
  one live order beyond that edge when the slide is accepted (a bid at or above
  ``base + 4096``, or an ask below ``base``, with ``base`` the window base
  before the slide). The other side is always built.
* On a side that is not built, the entering levels are live from the slide on,
  exactly like the rest of the window.
* On a side that is built, an entering level is quiet until it is folded. A
  quiet level has no level records and takes no part in the side's best. Once
  folded it reports like any other level.
* A side is waiting while it is built and either holds no live level, or is the
  market side and its folds have neither reached a level nor finished. A waiting
  side reports empty (best 0 and its empty flag) with its window flag set, and
  the book then has no mid, so its deltas are held.
* Each folded level gives one snapshot record with its state at the sequence
  the beat carries. The folds end with one completion record. Both come in
  beats of their own, one record each, after the slide's command beat and in
  any order with the book's event beats. Their TUSER holds the newest accepted
  sequence of the book's feed when the level was folded, the book and the feed,
  with best bid, best ask and flags 0. A level folded with sequence F can count
  in the bests of slot F's beats, or first in later ones.
* The completion record carries the new window base as its price and side 0.
  A level that the build touched but that ends empty still gives a snapshot
  with quantity 0 and 0 orders. A side with nothing to fold gives none.
* Each side folds from its market end outward, bids downward and asks upward.
  An entering level that the folds pass before the build has touched it gives
  no snapshot and is live from then on. It holds no order at that point, so
  its first level record gives its whole state.
* One slide is built at a time, in the order accepted. A slide that waits for
  another one has all its entering levels quiet until its own build.
* A clear-book or a removal of the book ends its slide at once, with no further
  snapshot and no completion record. The book's window stays where the slide
  put it and every level of the new window is live.

At one event every 2 cycles a slide completes within 140,000 cycles of its slot
with the order table full. Folds use ladder cycles that no event needs. If a
side with folds left has had no free ladder cycle for GUARD slots in a row, the
next slot is left empty, which is the only input stall a slide can cause. The
guard leaves at most one slot empty per fold. A slide that waits for the builds
of k slides before it completes within (k + 1) times 140,000 cycles of its
slot.

Level stream
------------

A level beat carries up to two records, record 0 in TDATA[127:0] and record 1
in TDATA[255:128]. A record whose kind is 0 is empty. Record 1 is used only
when record 0 is.

=========  ========  =============================================================
Field      Bits      Meaning
=========  ========  =============================================================
price      31:0      price of the level in ticks
quantity   80:32     live quantity of the level after the event
orders     97:81     live orders of the level after the event
side       98        0 bid, 1 ask
kind       103:100   0 none, 1 level, 2 clear, 3 command, 4 snapshot, 5 completion
tag        111:104   command tag (command records)
status     115:112   command status (command records)
=========  ========  =============================================================

Unused and reserved bits of the level and delta beats are zero.

===========  =========  ==========================================================
TUSER        Bits       Meaning
===========  =========  ==========================================================
sequence     63:0       feed sequence of the event in whose slot the beat was made
best bid     95:64      best bid price after the slot, 0 when the bid side is empty
best ask     127:96     best ask price after the slot, 0 when the ask side is empty
book         131:128    book the beat describes
feed         133:132    feed of the event
flags        141:134    book flags after the slot
===========  =========  ==========================================================

======  ==============================================================
Flag    Meaning
======  ==============================================================
0       stale
1       bid side empty
2       ask side empty
3       locked, best bid equals best ask
4       crossed, best bid above best ask
5       bid side waiting for a slide fold (window flag)
6       ask side waiting for a slide fold (window flag)
======  ==============================================================

Beats are made per slot, in slot order:

* A slot that applied a book command gives a command beat with one command
  record (kind 3, the command's tag and status) for the command's book.
* A slot whose event acts on a book gives one event beat for that book. An add,
  delete or execute gives one level record if the price is in the window and
  none otherwise. A modify gives one record if the price is unchanged, and a
  record for the old level then one for the new level if it moves, each only
  if in the window. A clear-book gives one clear record (kind 2). An event
  dropped by the order table (a counted error) gives a beat with no records, so
  the stale flag is seen.

A level record holds the state of the level after the slot's operation on it,
and a level that empties is reported with quantity 0 and 0 orders. Slots
dropped before the book (old sequence, unbound instrument, bad type) give no
beat. When a slot gives both beats, both carry the flags and bests of their
book after the whole slot.

Deltas
------

Every strike has, per bank, the parameters ``ln K``, ``1/(sigma*sqrt(T))`` and
``c``, and an active window ``[lo, hi]`` of ln S. The host computes them and
scales them as follows.

================  ======================  ================================================
Quantity          Format                  Meaning
================  ======================  ================================================
ln S              signed Q5.26, 32 bits   natural log of the mid in half ticks
ln K              signed Q5.26, 32 bits   ln(strike / half-tick size)
inverse mantissa  unsigned, 18 bits       M, with M * 2^-SH = (128/3)/(sigma*sqrt(T))
inverse shift     unsigned, 6 bits        SH
c                 signed Q10.21, 32 bits  (128/3) * (r + sigma^2/2) * T / (sigma*sqrt(T))
window lo, hi     signed Q5.26, 32 bits   outside [lo, hi] the call delta is at a rail
call, put delta   signed Q1.15, 16 bits   call = N(d1), put = call - 1
================  ======================  ================================================

The block computes, with every intermediate exact in two's complement:

1. Mid. ``mid = bid + ask`` in half ticks (33 bits). A book has a mid only when
   both sides are non-empty, the book is not crossed and ``mid >= 1``. A locked
   book has a mid.
2. ln S. ``e`` is the position of the leading one of ``mid`` (0 to 32) and
   ``n = mid << (32 - e)`` (33 bits, bit 32 set). With ``i = n[31:22]`` and
   ``f = n[21:0]``, ``ln S = e * L[1024] + L[i] + floor((L[i+1] - L[i]) * f / 2^22)``,
   where ``L[k] = round(ln(1 + k/1024) * 2^26)`` for k = 0 to 1,024.
3. d1. ``diff`` is ``ln S - ln K`` saturated to 32 bits signed. ``p = diff * M``
   (50 bits signed). ``q = floor(p / 2^(SH + 5))`` saturated to 32 bits signed.
   ``d1 = q + c`` saturated to 32 bits signed. d1 is in units of the CDF segment
   width 3/128, with 21 fraction bits.
4. N(d1). ``a = |d1|`` (saturated at 2^31 - 1). If ``a >= 2^29`` then
   ``P = 2^20``. Otherwise with ``j = a[28:21]`` and ``g = a[20:5]``,
   ``P = T[j] + floor((T[j+1] - T[j]) * g / 2^16)``, where
   ``T[k] = round(Phi(3k/128) * 2^20)`` for k = 0 to 256 and Phi is the standard
   normal CDF. ``N = P`` for ``d1 >= 0`` and ``N = 2^20 - P`` otherwise.
5. Deltas. ``call = min(32767, floor((N + 16) / 32))`` and
   ``put = call - 32768``.

A call delta of 0 is the low rail and 32,767 the high rail. The put delta is
``call - 32768`` exactly, so at the high rail it reads -1 (-0.00003). With these
formats the error against the double-precision delta is below 1.0e-4 wherever
sigma*sqrt(T) is at least 0.005.

When a strike is refreshed
--------------------------

A strike is dirty for a new ln S when any of these hold:

* ln S lies inside its window of the active bank, ``lo <= ln S <= hi``;
* its last result was at no rail;
* its last result was at the low rail and ``ln S > hi``, or at the high rail and
  ``ln S < lo``.

A strike that has never returned a result since it was added is at no rail.
On a new ln S of a book, every dirty strike of the book's chain is computed. A
mid that returns after the book had none gives a new ln S, even at its old
value.
A bank swap, a strike add or the book's stale flag clearing also marks strikes
dirty regardless of window: the whole chain for a swap or a clear, and the
added strikes for an add. Nothing is computed for a stale book or a book
without a mid. Its dirty strikes wait and are computed once it is neither.

A fold or a slide's completion can change a book's bests, empty flags or
window flags outside a slot of the book, and so can a slide applied in the slot
of another book's event. The block then takes the book's new bests to the mid
and the scheduler as a slot of the book would. Such a bests update applies no
command, counts nothing and changes no register. A refresh that it brings
carries as its stamp the newest accepted sequence of the book's feed when the
update is made. That is the sequence in the TUSER of the snapshot or
completion beat that changed the bests, or a later one of the feed when events
of the feed are accepted while the update waits for a cycle without a slot.
The wait is at most 72 cycles (4 cycles a book and 8 more), which an assertion
checks in every simulation. A
slot of the book that comes before the update has gone out carries the new
bests instead, with its own stamp.

A computed result is emitted if its call delta differs from the last one
emitted for the strike, or if the strike has emitted nothing since it was
added. A strike's emitted stamps strictly increase while its book stays bound
to one feed and the accepted sequences of that feed rise, and after the last
change every emitted delta equals the value computed from the last ln S and
the active bank. A RESYNC that sets the feed's sequence back, or a book bound
again to another feed, can give a strike a stamp at or below its last one.

A refresh starts in the cycle after the scheduler applies the slot token that
brings its new ln S, command or stale clear, which is 22 cycles after that
event's beat is accepted in the small build if the beat is issued into the
book pipeline in the next cycle. When it starts with the delta unit
idle (every delta credit back in the scheduler) and no sched command queued,
and the host pushes no command and writes no parameter until the strike is
dispatched, a strike that is dirty at the start is dispatched within 8 cycles
in the small build. Its result reaches the change filter 13 cycles after the
dispatch, and there it is either found equal to the last delta or pushed into
the delta FIFO. If ``i_dlt_tready`` is high at least once in every K cycles, a
beat with n beats ahead of it in the FIFO is taken within K(n + 1) cycles. A
dirty strike therefore leaves the port within 21 + K(n + 1) cycles of the
start. Every beat ahead of it comes from a dispatch of the same wait, so n is
at most 8.

Delta stream
------------

Each delta beat carries the results of one dispatch, one even strike in lane 0
(TDATA[63:0]) and one odd strike in lane 1 (TDATA[127:64]), both of one book,
one stamp and one bank.

=========  ========  =============================================================
Field      Bits      Meaning
=========  ========  =============================================================
call       15:0      call delta, signed Q1.15
put        31:16     put delta, signed Q1.15
strike     43:32     strike index
valid      44        the lane carries a delta
=========  ========  =============================================================

===========  ========  ==========================================================
TUSER        Bits      Meaning
===========  ========  ==========================================================
sequence     63:0      stamp: sequence of the event whose slot caused the refresh
book         67:64     book (underlier)
generation   75:68     generation of the bank the parameters came from
bank         76        bank the parameters came from
===========  ========  ==========================================================

A beat is sent only if at least one lane is valid, and a lane that is not
valid is zero. The stamp of a refresh is the sequence of the accepted event in
whose slot the new ln S, the command or the stale clear arrived, or for a
refresh that a bests update brings, the stamp given in When a strike is
refreshed.

Latency and throughput
----------------------

======================================================  ===================
Figure                                                  Requirement
======================================================  ===================
event beat accepted to first delta beat of its stamp,   40 cycles at most
no strike of the book waiting from a swap or stale
clear in or before that slot
event beat accepted to last delta of a 256-strike       170 cycles at most
chain, 128 even and 128 odd, engine idle
sustained event rate with no backpressure               one every 2 cycles
======================================================  ===================

We budget the path from an event beat to its first delta as follows. TDATA and
TUSER pass only through multiplexers into the ingress issue register or its
FIFO. TVALID reaches the FIFO write enables, the issue register's valid and the
TREADY flop through at most six gates, and TID also reaches the pending RESYNC
flags through a 2-bit compare. The compare stage holds
the sequence, command and instrument compares, and the apply logic after it
feeds the order table's input register directly, so ingress adds 2 cycles.

==================================================  ======
Stage                                               Cycles
==================================================  ======
ingress issue register, loaded from the port        1
ingress compare, then apply into the order table    1
order table                                         4
ladder                                              3
best tracker                                        5
mid and ln S                                        6
scheduler                                           6
delta lane and delta FIFO                           13
total                                               39
==================================================  ======

The lanes are bound to strike parity, so a chain with E even and O odd strikes
takes about ``36 + max(E, O)`` cycles. The host should place each chain's
strikes evenly between even and odd indexes. Refreshes of different books share
the lanes in turn, one dispatch of an even and an odd strike per book, and the
first pair of a new refresh goes ahead of the turns, unless another new
refresh went ahead in the cycle before. Each book has dispatch slots of its
own, so this holds however many books refresh, and each chain takes about as
many times longer as there are refreshes running.

Commands
--------

Commands are queued through registers and take effect at a named feed
sequence or, when immediate, with the next accepted event of their feed. A
push is answered when the command is queued or refused, and a refused push
leaves nothing queued.

Book commands wait in a 4-entry FIFO per feed. Every event beat is marked at
the port with the book-command pushes made before it, so a book command acts
only on beats taken after its push. A beat counts as taken after the push from
the cycle in which the push's write response is valid. The head is applied in
the slot of the first accepted event of its feed that was taken after the push
and whose sequence is at least the command's (any such event, if immediate),
just before that event. A push is refused with SLVERR when the FIFO is full or
when a named command's sequence is not above that of the last named command
queued for its feed since reset.

==============  ====  =====================================================  =================
Command         Kind  Effect                                                 Refused when
==============  ====  =====================================================  =================
add instrument  0     bind (feed, instrument) to the book, window base from  book bound, or the
                      BCMD_BASE with the low 6 bits taken as 0, book empty,  pair bound (BOUND)
                      not stale, generation and active bank kept
remove          1     unbind the book, book empty, not stale                 book not bound to
instrument                                                                   the feed (UNBOUND)
slide           2     move the book's window by BCMD_SHIFT ticks (see        see Window slides
                      Window slides)
stale clear     3     clear the book's stale flag                            book not bound to
                                                                             the feed (UNBOUND)
==============  ====  =====================================================  =================

A refused book command is counted (CMD_REJ) on its book. Every applied or
refused book command is reported with its status in its command record and in
BCMD_DONE.

==========  ====  ==============================================================
Status      Code  Meaning
==========  ====  ==============================================================
OK          0     applied
BOUND       1     add instrument refused, book or pair already bound
UNBOUND     2     refused, book not bound to the command's feed
SLIDE_BEST  3     slide refused, a best would leave the window
SLIDE_BUSY  4     slide refused, the book has a slide in progress
SLIDE_ARG   5     slide refused, shift out of range
OWNER       6     strike add refused, block owned by another book
==========  ====  ==============================================================

A push out of sequence order or to a full FIFO is refused at once with SLVERR,
so it never gets a status.

Sched commands wait in an 8-entry FIFO per feed and are applied by the slot
token of the first accepted event of their feed that reaches the scheduler
after the push and whose sequence is at least the command's (the next such
event, if immediate). Sched commands carry no push mark, so that event can be
one whose beat was accepted before the push and is still in the book pipeline.
A host that needs a sched command applied after a given event names a later
sequence, or pushes the command at least 40 cycles after that event's beat
while the outputs are not backpressured. One sched command is applied per
accepted event, so commands that name one sequence are applied in the slots of
consecutive events. A push is refused with SLVERR when the FIFO is full or
when a named command's sequence is below that of the last named command queued
for its feed.

=============  ====  =====================================================  =================
Command        Kind  Effect                                                 Refused when
=============  ====  =====================================================  =================
bank swap      0     flip the book's active bank, generation + 1 mod 256,   never
                     mark the whole chain dirty
add strike     1     strike joins the book's chain, block claimed if free,  block owned by
                     marked dirty, emits its first result in any case       another book
remove strike  2     strike leaves its chain                                never
add block      3     add strike for each strike of SCMD_MASK in the block   block owned by
                                                                            another book
remove block   4     remove every strike of the block and free the block    never
=============  ====  =====================================================  =================

Kinds 5 to 7 are reserved and must not be pushed. The block applies them as
no operation and reports them with status OK. A strike that is added while
already in a chain is removed and added again. A removal acts on the strike or
block whichever book holds it. A sched command must name the feed its book is
bound to, because its stamp comes from that feed's sequence. A command naming
another feed can give the book's deltas a stamp that does not increase. A
refused sched command is counted (CMD_REJ) on its book, and every applied or
refused sched command is reported with its status in SCMD_DONE.

Parameter writes
----------------

The host stages a strike's parameters and window in PRM registers and writes
PRM_WRITE. A write to a strike's bank is refused with SLVERR when the strike is
in a chain and the bank is the active bank of its book. Writes go to the
shadow bank while trading and take effect at the next bank swap. The write
response is given once the write has been made or refused.

Registers
---------

All registers are 32 bits. Addresses are byte addresses of words, and
AWADDR[1:0] and ARADDR[1:0] are ignored. The port has no AWPROT or ARPROT.
Reads of unmapped addresses return 0 and writes to them or to read-only
registers are ignored, both with OKAY. Byte lanes whose write strobe is low are
ignored, on write-only registers too, where such a lane counts as 0. Reserved
bits and write-only registers read as 0. The block takes one write and one read
at a time, and the write address and data may arrive in either order. Only
BCMD_PUSH, SCMD_PUSH and PRM_WRITE can be answered with SLVERR (see Commands
and Parameter writes).
Reads are always answered with OKAY.

The reset column gives the value read right after reset in the full-size build.
The C header ``sw/include/qlb_regs.h`` gives every offset, field and value of
this table.

=========  ================  ======  ==========  =================================================
Offset     Name              Access  Reset       Fields
=========  ================  ======  ==========  =================================================
0x000      ID                RO      0x514C4231  "QLB1" in ASCII
0x004      SIZE0             RO      0x00020410  [7:0] books, [15:8] feeds, [23:16] lanes
0x008      SIZE1             RO      0x10001000  [15:0] strikes, [31:16] ticks
0x00C      CTRL              WO      none        [3:0] RESYNC per feed, [8] COUNTER_CLEAR
0x010      STATUS            RO      0x00000FF0  [0] INIT_DONE, [7:4] book FIFO empty per feed,
                                                 [11:8] sched FIFO empty per feed
0x014      IRQ_STATUS        RW1C    0x00000000  [8:0] one bit per source, see below
0x018      IRQ_ENABLE        RW      0x00000000  [8:0] same bits as IRQ_STATUS
0x01C      STALE             RO      0x00000000  [15:0] stale flag per book
0x020      BOUND             RO      0x00000000  [15:0] book bound to an instrument
0x024      BCMD_DONE         RO      0x00000000  last book command applied or refused: [7:0] tag,
                                                 [11:8] status, [31] one reported since reset
0x028      SCMD_DONE         RO      0x00000000  last sched command applied or refused, same fields
0x02C      SLIDE_STATUS      RO      0x00000000  [15:0] slide in progress per book, [16] walk
                                                 active, [23:20] book of the walk, or of the last
                                                 walk while none is active
0x030      GUARD             RW      0x00000010  [7:0] slots without a free ladder cycle before a
                                                 slot is left empty, 0 means 256
0x034      SLIDE_CNT         RO      0x00000000  slides completed
0x038      GUARD_CNT         RO      0x00000000  slots left empty by the guard
0x03C      VERSION           RO      0x00010000  release: [7:0] patch, [15:8] minor, [31:16] major
0x040      BCMD_SEQ_LO       RW      0x00000000  sequence [31:0]
0x044      BCMD_SEQ_HI       RW      0x00000000  sequence [63:32]
0x048      BCMD_INSTR        RW      0x00000000  instrument
0x04C      BCMD_BASE         RW      0x00000000  window base
0x050      BCMD_SHIFT        RW      0x00000000  [12:0] signed shift in ticks
0x054      BCMD_PUSH         WO      none        [1:0] kind, [2] immediate, [5:4] feed,
                                                 [11:8] book, [23:16] tag
0x060      SCMD_SEQ_LO       RW      0x00000000  sequence [31:0]
0x064      SCMD_SEQ_HI       RW      0x00000000  sequence [63:32]
0x068      SCMD_TARGET       RW      0x00000000  [11:0] strike, or block (strike / 16) for block
                                                 kinds
0x06C      SCMD_MASK         RW      0x00000000  [15:0] strikes of the block
0x070      SCMD_PUSH         WO      none        [2:0] kind, [3] immediate, [5:4] feed,
                                                 [11:8] book, [23:16] tag
0x080      PRM_STRIKE        RW      0x00000000  [11:0] strike, [16] bank
0x084      PRM_LNK           RW      0x00000000  ln K
0x088      PRM_INV           RW      0x00000000  [17:0] mantissa, [29:24] shift
0x08C      PRM_C             RW      0x00000000  c
0x090      PRM_WLO           RW      0x00000000  window lo
0x094      PRM_WHI           RW      0x00000000  window hi
0x098      PRM_WRITE         WO      none        [0] write parameters, [1] write window
0x09C      PRM_STATE         RO      0x00000000  for PRM_STRIKE: [0] in a chain, [1] block owned,
                                                 [7:4] owner book, [8] owner's active bank
0x100+4b   BOOK_STATE        RO      0x00000000  book b: [7:0] generation, [8] active bank,
                                                 [9] bound, [10] stale, [13:12] feed
0x200+16f  FEED_CNT          RO      0x00000000  feed f: +0 GAP, +4 OLD, +8 UNSUB, +12 BAD_TYPE
0x400+32b  BOOK_CNT          RO      0x00000000  book b: +0 UNKNOWN, +4 DUP_ADD, +8 FULL, +12 QTY,
                                                 +16 CMD_REJ
=========  ================  ======  ==========  =================================================

PRM_STATE bits [7:4] and [8] are defined only while bit [1] is set. Books past
those of the build read as 0 in BOOK_STATE and BOOK_CNT. The feed field of
BOOK_STATE holds the feed of the book's last binding while it is unbound, 0
after reset.

Counters are 32 bits, saturate at 0xFFFFFFFF and clear on CTRL.COUNTER_CLEAR.
CTRL bits are pulses. RESYNC makes the first beat of the feed that is taken at
the port from the cycle in which the CTRL write's response is valid set a new
baseline. Beats of the feed taken before then are checked against the old
expected sequence. BCMD_DONE holds the command of the latest slot that carried
a book command, a slide included, even though a slide is reported only once
the ladder has decided it.

=====  ============  ================================================
Bit    IRQ source    Set when
=====  ============  ================================================
0      STALE         a book's stale flag goes from 0 to 1
1      GAP           a sequence gap is counted
2      OLD           an old or duplicate sequence is counted
3      UNSUB         an unbound instrument is counted
4      ORDER         UNKNOWN, DUP_ADD, FULL, QTY or BAD_TYPE is counted
5      CMD_REJECT    a book or sched command is refused when applied
6      BCMD_DONE     a book command is applied or refused
7      SCMD_DONE     a sched command is applied or refused
8      SLIDE_DONE    a slide's completion record is made, which can be
                     before it leaves the level port
=====  ============  ================================================

``o_irq`` is ``|(IRQ_STATUS & IRQ_ENABLE)``. SLIDE_CNT counts with SLIDE_DONE.

Requests that meet
------------------

=============================================  ==================================================
Case                                           Outcome
=============================================  ==================================================
events on one order, or on orders of one set,  each sees the results of the ones before it, as
back to back                                   if each completed before the next started, so a
                                               double delete counts UNKNOWN
two adds to one set in flight                  different ways, or the CAM
modify moving an order across the best while   best after the slot is exact, both level records
a delete empties the old best                  reported
a level emptied by one event and refilled by   one record per event, in order, the first with
the next                                       quantity 0 and 0 orders
book command and event in one slot             the command is applied first, and its beat
                                               comes before the event beat
clear-book and an in-flight add of the book    the add lands before the clear
slide command while the book's previous slide  SLIDE_BUSY unless the previous slide's completion
completes                                      record was made before the slide is decided. A
                                               slide pushed after that record has left the
                                               level port is never refused as SLIDE_BUSY
new ln S during a refresh                      the refresh restarts at the new value, and every
                                               strike of the chain that is dirty for it is
                                               computed again. Strikes still marked by a swap
                                               or stale clear are computed in the same pass,
                                               in block order from the scan's position, and one
                                               whose delta does not change gives no beat. The
                                               first beat of the new stamp can therefore come
                                               after them. A strike still waiting from its add
                                               is computed in the same pass and gives a beat
                                               with the new stamp, because its first result is
                                               always emitted
sched command or stale clear during a refresh  the refresh restarts with the command's stamp, so
of its book                                    a strike waiting for the older stamp can leave
                                               with the newer one
sched command and mid change in one slot       one refresh, the event's stamp
strike added in the slot of a mid change       computed with that mid, emitted
strike removed with a result in flight         a result still in its lane is dropped, and a beat
                                               already in the delta FIFO leaves
host parameter write and a computation         the write waits until the computation has read
reading the same strike and bank               its parameters, so no result mixes two writes
host parameter write and a sched command in    the write is checked against the chains and
one cycle                                      active banks before the command, so a write to
                                               the bank that a swap frees is refused until
                                               SCMD_DONE shows the swap
command push and the head leaving a full FIFO  the push is refused with SLVERR
in one cycle
host read and write of one register at once    the read returns the value before or after the
                                               write
host counter clear and a count in one cycle    the counter reads 0
host IRQ clear and a new source in one cycle   the bit stays set
=============================================  ==================================================
