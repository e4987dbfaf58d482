Queenstown-LOB feed handler interface
=====================================

The feed handler (``qlb_fh_top``) receives one exchange feed twice, on
redundant multicast lines A and B, and turns it into the normalized order
events of ``qlb_top``'s event input. It keeps the first copy of every message
from either line, drops the second, holds what arrives beyond a gap while the
gap is fetched from a retransmission server on a third input (R), and gives up
on a gap only after a stated time, counting what was lost. It is a block of its
own and can be used without ``qlb_top``. This note fixes what is seen at its
ports and registers, in enough detail to build a reference model from it.

Sizes are those of the full-size build unless stated. The reduced build
(``QLB_REDUCED``) has 512-word buffers on every line and a 4-entry event FIFO.
It changes nothing else that is seen at the ports, apart from the limits
derived from the buffer size and the earlier backpressure of the smaller FIFO.

Clock and reset
---------------

The block has one clock, ``i_clk``, timed for 450 MHz, and one synchronous
active-low reset, ``i_rst_n``. Every valid, ready and interrupt output is
defined from the first clock edge with reset asserted, and a data output
whenever its valid is high. After reset the lines take no packet until
``CTRL.ENABLE`` is set, and there is no baseline.

Ports
-----

================  =====  =====  ====================================================
Port              Dir    Width  Meaning
================  =====  =====  ====================================================
i_clk             in     1      clock
i_rst_n           in     1      synchronous reset, active low
i_a_tvalid        in     1      line A beat valid (no TREADY)
i_a_tdata         in     64     line A payload bytes, byte 0 in bits 7:0
i_a_tkeep         in     8      line A byte enables, read at TLAST only
i_a_tlast         in     1      line A last beat of a packet
i_a_tuser         in     1      line A frame flag, read at TLAST only
i_b_tvalid        in     1      line B, same as line A
i_b_tdata         in     64
i_b_tkeep         in     8
i_b_tlast         in     1
i_b_tuser         in     1
i_r_tvalid        in     1      replay line R beat valid
o_r_tready        out    1      replay line R beat accepted
i_r_tdata         in     64     replay line R, same format as line A
i_r_tkeep         in     8
i_r_tlast         in     1
i_r_tuser         in     1
o_req_tvalid      out    1      retransmission request valid
i_req_tready      in     1      retransmission request accepted
o_req_tdata       out    80     [63:0] first sequence, [79:64] message count
o_ev_tvalid       out    1      event beat valid
i_ev_tready       in     1      event beat accepted
o_ev_tdata        out    128    order ID, price, quantity
o_ev_tuser        out    100    event sequence, instrument, side, type
o_ev_tid          out    2      feed, from the FEED register
i_axil_awvalid    in     1      AXI4-Lite write address
o_axil_awready    out    1
i_axil_awaddr     in     12
i_axil_wvalid     in     1      AXI4-Lite write data
o_axil_wready     out    1
i_axil_wdata      in     32
i_axil_wstrb      in     4
o_axil_bvalid     out    1      AXI4-Lite write response
i_axil_bready     in     1
o_axil_bresp      out    2
i_axil_arvalid    in     1      AXI4-Lite read address
o_axil_arready    out    1
i_axil_araddr     in     12
o_axil_rvalid     out    1      AXI4-Lite read data
i_axil_rready     in     1
o_axil_rdata      out    32
o_axil_rresp      out    2
o_irq             out    1      an enabled bit of IRQ_STATUS is set
================  =====  =====  ====================================================

Lines A and B carry one UDP payload a packet and cannot be stopped, so the
block takes a beat in every cycle in which ``TVALID`` is high. Line R follows
AXI4-Stream with ``TREADY``. The request and event outputs follow AXI4-Stream
and accept backpressure at any time. A valid output beat holds its content
until it moves.

Every beat before the last carries 8 bytes, whatever its ``TKEEP``. At
``TLAST``, ``TKEEP`` must be a run of ones from lane 0 (0x01, 0x03, up to
0xFF), and gives the bytes of that beat. The packet's length counts the last
beat's bytes up to its highest lane that is set, also when ``TKEEP`` is not
such a run, so a ``TKEEP`` of 0 adds no byte. ``TUSER`` set at ``TLAST`` marks a
frame that the network stack found bad. ``TUSER`` and ``TKEEP`` of other beats
are ignored.

Wire format
-----------

Multi-byte fields are big-endian. A packet is a header of 18 bytes followed by
its messages.

=======  =====  ==========================================================
Bytes    Field  Meaning
=======  =====  ==========================================================
0-7      -      session
8-15     -      sequence of the first message
16-17    -      message count
=======  =====  ==========================================================

A packet with count 0 is a heartbeat, exactly 18 bytes long, and its sequence
is the next one the sender will use. Sequences do not wrap, so the end of a
packet (its sequence plus its count) must not pass 2^64 - 1. The message with
index i in a packet has sequence ``packet sequence + i``.

A message is a 2-byte length of its body followed by the body. The body starts
with a type byte and is at least 6 bytes long, so every message takes at least
8 bytes and at most one message starts in any beat. The messages of a packet
must end exactly at its last byte, and their number must equal the count.

Book messages carry the fields of ``qlb_top``'s event of their type. Offsets
are in bytes from the start of the body.

==========  ====  ======  ===================================================
Message     Type  Body    Body layout
==========  ====  ======  ===================================================
add         0x41  22      1-4 instrument, 5-12 order ID, 13 side, 14-17
                          price, 18-21 quantity
modify      0x55  21      1-4 instrument, 5-12 order ID, 13-16 price, 17-20
                          quantity
delete      0x44  13      1-4 instrument, 5-12 order ID
execute     0x45  17      1-4 instrument, 5-12 order ID, 13-16 quantity
clear-book  0x43  6       1-4 instrument, 5 reserved
==========  ====  ======  ===================================================

The side is bit 0 of its byte (0 bid, 1 ask), and the other bits are ignored.
A book message whose body is longer than its layout is decoded from the layout,
and its extra bytes are ignored. System event (0x53), trade (0x50) and trading
status (0x48) messages, of any body length, are skipped and counted as SKIPPED.
Any other type, and a book message whose body is shorter than its layout, is
skipped and counted as UNKNOWN. Skipped messages still use their sequence
numbers. Only delivered messages are counted, so the first messages of a
packet that overlaps one already taken are not.

Line checks and buffering
-------------------------

Each line stores every packet whole in its buffer and checks it while it
arrives, so no message of a packet leaves before its last beat has been
checked. The buffer is a ring of 64-bit words, 8,192 for A and B and 2,048 for
R. A packet of L bytes takes ceil(L / 8) words. A packet that passes every check
is stored with a descriptor (its sequence, count, place and length) in the
line's descriptor FIFO, which holds a quarter of the buffer's words in
descriptors (2,048 on A and B, 512 on R).

A packet that fails a check is dropped and counted under the first reason
found. Reasons found at one beat are taken in the order of the table.

===========  ==============================================================
Counter      Reason, and the beat at which it is found
===========  ==============================================================
FRAME        ``TUSER`` set at ``TLAST``
RUNT         at ``TLAST``, a packet shorter than 18 bytes
OVERSIZE     the 185th beat of a packet (more than 1,472 bytes)
SESSION      the first beat of a packet that is not its last, when bytes 0-7
             differ from SESSION
MALFORMED    a message length below 6 (at the beat that completes the length
             field); a message starting when count messages have already
             started (at the beat where it starts); at ``TLAST``, a
             ``TKEEP`` that is not a run of ones from lane 0, messages that do
             not end exactly at the last byte, or fewer messages than the count
OVERFLOW     a beat that finds the buffer full, or on A and B a ``TLAST``
             that finds the descriptor FIFO full
===========  ==============================================================

A drop found at ``TLAST`` takes effect at once, and the next beat starts a new
packet. A drop found before ``TLAST`` discards the rest of the packet up to and
including its ``TLAST``. After reset, when ``CTRL.ENABLE`` rises, and after a
resync, a line cannot know where a packet starts, so it discards beats up to
and including the next ``TLAST`` without counting them. While ``CTRL.ENABLE``
is 0 every beat is discarded without counting.

Line R never drops for overflow. It holds ``o_r_tready`` low while its buffer
has no free word or its descriptor FIFO is full, and otherwise keeps it high,
also while it discards.

Buffer space is released in packet order. The words of a packet are freed
once the packet has been read (a taken packet) or popped (a duplicate), and
every packet before it on the same line has been released. Dropping a
duplicate therefore never frees a packet that is still to be read.

Arbitration
-----------

The arbiter holds N, the sequence of the next message to deliver, and looks at
the oldest descriptor (the head) of each line. A head's end is its sequence
plus its count. At every decision, which is made at least once every 2 cycles:

- a head whose end is at most N is a duplicate. It is popped without being
  read, and counted as DUP on its line;
- a head whose sequence is at most N and whose end is above N can be taken. Of
  several, A goes before B and B before R. One head is taken a decision. Its
  messages are delivered from index N - sequence, and N becomes its end;
- a head whose sequence is above N is ahead and is held. A head ahead on R
  holds line R until N reaches it.

Duplicates of all three lines are popped at every decision, also in the one
that makes a take. An in-order heartbeat has its end equal to N, so it is
popped and counted as a duplicate too. A taken packet waits in a reader queue
of 4 packets, and while the queue is full a head that can be taken waits too.
That is not a gap.

After reset and after a resync there is no baseline. The first head on A or B
(A first when both are there) sets N to its sequence and is then judged as
above, so its messages are delivered from its first. After a ``CTRL.RESYNC``
the baseline is never below the old N (see Resync and reset), so a lagging copy
that arrives first after the resync is a duplicate and no message is delivered
twice. A head on R before the
baseline is popped and counted as DUP on R. STATUS.BASED shows the baseline.

The reader takes up to four words a cycle from the line of the packet at the
front of the queue into the decoder, only while the decoder has room for them,
and the decoder moves a message on only while the event FIFO has a free entry
for it and for every event ahead of it in its pipeline. Backpressure on
``o_ev`` therefore stops the decoder and then the reader, the line buffers
fill, and no message is lost between them.

Gap recovery
------------

A gap opens when a decision finds no head that can be taken and line A or B
holds a head that is ahead. Its end G is the lowest sequence among the heads
ahead on A and B. G is set when the gap opens and lowered at every decision
that takes nothing and finds a lower one. Heads on R do not set G. The gap is confirmed at once
when both A and B hold heads that are ahead, and otherwise after ARB_WAIT
cycles counted from the decision that opened it, which allows for skew between
the lines. The wait restarts whenever N moves. A gap closes when N reaches G,
whatever line delivered the messages, and a confirmed gap that closes so is
counted as RECOVERED.

With ``CTRL.RECOVER`` set, the confirmation sends a request for the messages
[N, N + min(G - N, REQ_MAX)), within 4 cycles. As soon as N reaches the end of
the last request and the gap is still open, the next request is sent in the
same way within 4 cycles, so a gap longer than REQ_MAX is fetched in chunks
with no wait between them. A progress timer starts at the confirmation and
restarts whenever N moves, and the budget of REQ_RETRIES retries is restored
whenever N moves. When REQ_TIMEOUT cycles pass without N moving, one retry is
used, [N, N + min(G - N, REQ_MAX)) is requested again, and the timer starts
over. The first timeout after the confirmation or a move of N comes 3 cycles
later than REQ_TIMEOUT, so the request sent then has left before a retry can
fall due, even at a REQ_TIMEOUT of 1. At the two largest values of REQ_TIMEOUT
the timer saturates, and that timeout comes 2 and 1 cycles later. A request
waits while ``i_req_tready`` is low, and the retries that fall due while a
request is still waiting are sent as one request behind it. REQUESTS counts
every request that leaves and RETRIES the ones sent by a timeout.

Each timer takes its register when it starts, so a write of ARB_WAIT or
REQ_TIMEOUT reaches an open gap only at the next start of its timer. The wait
starts when the gap opens and when N moves, and the progress timer at the
confirmation, at a move of N and at a retry.

A gap is declared lost:

- at a timeout when no retry is left;
- at its confirmation when ``CTRL.RECOVER`` is clear, and at once when
  ``CTRL.RECOVER`` is cleared while it is confirmed;
- at once while it is open (confirmed or not) when the words held behind it
  on line A or B exceed HIGH_WATER, or the descriptors held exceed three
  quarters of the line's descriptor FIFO (1,536 on A and B). What a line
  holds runs from the first word of its head to its write pointer, the words
  of a packet being written included. Taken packets waiting for the reader
  are not held.

A lost gap sets N to G. GAPS_LOST counts it, MSGS_LOST adds G - N, LOST_FIRST
and LOST_COUNT record its first sequence and count, and IRQ_STATUS.LOST is
set. A loss that meets a head that can be taken waits while the head is
taken, and is made at the next decision that takes nothing while N is still
below G. It is dropped once N reaches G, so a loss never covers an empty
range. One gap is open at a time, and a second gap behind
the first is found when the heads reach it. A late packet for a range that has
been delivered or declared lost is a duplicate.

Within these rules a gap is confirmed within ARB_WAIT + 16 cycles of opening
or of the last move of N, and while a gap is confirmed no more than
(REQ_RETRIES + 1) x max(REQ_TIMEOUT, 1) + 16 cycles pass without N moving or
the gap being declared lost, while ``i_req_tready`` is high. A gap on one line
can therefore wait up to ARB_WAIT + (REQ_RETRIES + 1) x max(REQ_TIMEOUT, 1) +
32 cycles in all. A REQ_TIMEOUT of 0 acts as 1, because every timeout takes at
least one cycle.

Events
------

The decoder walks the messages of each taken packet from the first one to
deliver, one message a cycle, and makes one event from each book message.
Events wait in a 16-entry FIFO before ``o_ev``. The beat is the event beat of
``qlb_top``'s event input.

=========  ==========  ===========================================================
Signal     Bits        Field
=========  ==========  ===========================================================
TDATA      63:0        order ID (0 for clear-book)
TDATA      95:64       price (add and modify, 0 otherwise)
TDATA      127:96      quantity (add, modify and execute, 0 otherwise)
TUSER      63:0        event sequence
TUSER      95:64       instrument
TUSER      96          side (add, 0 otherwise)
TUSER      99:97       type: 0 add, 1 modify, 2 delete, 3 execute, 4 clear-book
TID        1:0         FEED when the event entered the FIFO
=========  ==========  ===========================================================

The event sequence is the block's own. It increases by exactly one from one
event to the next, and skips one extra number at each lost gap and at each
resync made with a baseline, placed after every event of the packets taken
before the loss or the resync. ``qlb_top``'s ingress therefore sees a
contiguous feed and one sequence gap for each loss, at the point of the loss.
From reset until the first packet or skip reaches the decoder the event
sequence follows EVENT_BASE, and later writes of EVENT_BASE have no effect
until the next reset. EVENT_SEQ reads the sequence that the next event will
carry.

From the last beat of an in-order packet on an idle block to the first event's
``TVALID`` at most 16 cycles pass when the packet's first message is a book
message. Messages skipped ahead of it add about a cycle each (see the README's
known issues).

Resync and reset
----------------

A write of SESSION_HI or of ``CTRL.RESYNC`` resyncs the block:

- every descriptor not yet popped on the three lines is dropped, and each line
  discards beats up to its next ``TLAST``;
- packets already taken are read and delivered, and their events leave
  through the FIFO as usual;
- the gap and the request state are closed, and the baseline is cleared;
- when the block had a baseline, the event sequence skips one number after the
  events of the packets already taken. A resync before the first baseline, such
  as the SESSION write of the set-up, skips nothing;
- the next head on A or B sets the new baseline. After ``CTRL.RESYNC`` the
  baseline is the larger of that head's sequence and the old N, and a head
  that ends at or below the old N is a duplicate. After a SESSION_HI write,
  which starts a new sequence space, the baseline is the head's sequence;
- a baseline B above the old N counts [old N, B) as a lost gap in the
  registers and counters, as above, with no second skip. The
  old N is the N of the last baseline since reset, and a resync that finds no
  baseline keeps it, and keeps the floor only while no SESSION_HI write came
  after that baseline.

A reset of the feed handler alone loses every packet and event it held and
restarts its event sequence at EVENT_BASE. Before ``CTRL.ENABLE`` is set again,
EVENT_BASE must be written above the sequence that ``qlb_top`` expects next on
the feed (any value far above the last sequence seen at ``qlb_top``'s level
port serves), and ``qlb_top``'s feed is not resynced. ``qlb_top`` then counts
one gap and marks the feed's books stale. A resync of ``qlb_top``'s feed would
make the first event a new baseline, so the loss would never be counted.

Registers
---------

All registers are 32 bits. Addresses are byte addresses of words, and
AWADDR[1:0] and ARADDR[1:0] are ignored. Reads of unmapped addresses return 0
and writes to them or to read-only registers are ignored. Byte lanes whose
write strobe is low are ignored. Reserved bits and pulse bits read as 0. The
block takes one write and one read at a time, and the write address and data
may arrive in either order. Every response is OKAY.

A 64-bit register is two words. A write of its low word is held and takes
effect with the next write of its high word, which takes the low word last
written since reset (its reset value if there was none). A low-word write with
a strobe low leaves that byte of the held low word as it was. A read of its low word
returns the low word and holds the high word, which the next read of the high
word returns once. A read of the high word with no low-word read before it
returns the live high word. A low word waiting for its high word is not seen in
reads. A write of SESSION_HI resyncs whatever its strobes.

The C header ``sw/include/qlb_fh_regs.h`` gives every offset, field and value
of this table. The reset column is the full-size build.

=========  ================  ======  ==========  =================================================
Offset     Name              Access  Reset       Fields
=========  ================  ======  ==========  =================================================
0x000      ID                RO      0x514C4648  "QLFH" in ASCII
0x004      VERSION           RO      0x00010000  release: [7:0] patch, [15:8] minor, [31:16] major
0x008      CTRL              RW      0x00000002  [0] ENABLE, [1] RECOVER, [2] RESYNC (pulse),
                                                 [3] COUNTER_CLEAR (pulse)
0x00C      STATUS            RO      0x00000000  [0] BASED, [1] GAP_OPEN, [2] GAP_CONFIRMED
0x010      SESSION_LO        RW      0x00000000  session [31:0]
0x014      SESSION_HI        RW      0x00000000  session [63:32], a write resyncs
0x018      FEED              RW      0x00000000  [1:0] feed sent as TID
0x020      EVENT_BASE_LO     RW      0x00000001  first event sequence [31:0]
0x024      EVENT_BASE_HI     RW      0x00000000  first event sequence [63:32]
0x028      NEXT_SEQ_LO       RO      0x00000000  N [31:0], defined while STATUS.BASED is set
0x02C      NEXT_SEQ_HI       RO      0x00000000  N [63:32]
0x030      EVENT_SEQ_LO      RO      0x00000001  next event sequence [31:0]
0x034      EVENT_SEQ_HI      RO      0x00000000  next event sequence [63:32]
0x038      ARB_WAIT          RW      0x00001000  [23:0] cycles before a gap on one line is
                                                 confirmed
0x03C      REQ_TIMEOUT       RW      0x00010000  [23:0] cycles without progress before a retry,
                                                 0 acts as 1
0x040      REQ_RETRIES       RW      0x00000003  [7:0] retries
0x044      REQ_MAX           RW      0x00000100  [15:0] messages a request, a write of 0 stores 1
0x048      HIGH_WATER        RW      0x00001800  [15:0] words held behind a gap on A or B
0x050      LOST_FIRST_LO     RO      0x00000000  first sequence of the last lost gap [31:0]
0x054      LOST_FIRST_HI     RO      0x00000000  first sequence of the last lost gap [63:32]
0x058      LOST_COUNT        RO      0x00000000  messages of the last lost gap, saturating
0x060      IRQ_STATUS        RW1C    0x00000000  [0] LOST, [1] DROP, [2] OVERFLOW
0x064      IRQ_ENABLE        RW      0x00000000  [2:0] same bits as IRQ_STATUS
0x100+32l  LINE_CNT          RO      0x00000000  line l (0 A, 1 B, 2 R): +0 PACKETS, +4 DUP,
                                                 +8 FRAME, +12 RUNT, +16 OVERSIZE, +20 SESSION,
                                                 +24 MALFORMED, +28 OVERFLOW
0x180      EVENTS            RO      0x00000000  events sent
0x184      SKIPPED           RO      0x00000000  system, trade and status messages skipped
0x188      UNKNOWN           RO      0x00000000  unknown and short messages skipped
0x18C      REQUESTS          RO      0x00000000  requests sent, retries included
0x190      RETRIES           RO      0x00000000  requests sent by a timeout
0x194      RECOVERED         RO      0x00000000  confirmed gaps closed by N reaching G
0x198      GAPS_LOST         RO      0x00000000  gaps declared lost, resync ranges included
0x19C      MSGS_LOST         RO      0x00000000  messages declared lost, saturating
0x1A0      RESYNCS           RO      0x00000000  resyncs
=========  ================  ======  ==========  =================================================

HIGH_WATER resets to three quarters of the A and B buffer (0x00000180 in the
reduced build). PACKETS counts the packets stored, heartbeats included. The
counters are 32 bits, saturate at 0xFFFFFFFF and clear on
``CTRL.COUNTER_CLEAR``. MSGS_LOST and LOST_COUNT saturate in the same way.
LOST_FIRST and LOST_COUNT record the last loss and are not cleared.

=====  ==========  ==============================================================
Bit    IRQ source  Set when
=====  ==========  ==============================================================
0      LOST        a gap is declared lost, a resync's lost range included
1      DROP        a packet is dropped as FRAME, RUNT, OVERSIZE, SESSION or
                   MALFORMED on any line
2      OVERFLOW    a packet is dropped as OVERFLOW
=====  ==========  ==============================================================

``o_irq`` is ``|(IRQ_STATUS & IRQ_ENABLE)``.

Requests that meet
------------------

=============================================  ==================================================
Case                                           Outcome
=============================================  ==================================================
a take and a duplicate pop in one decision     both are made. The duplicate's words are freed
                                               only once every earlier packet of its line,
                                               the taken one included, has been read
a late packet on a line while its gap is       the late head is taken first, and the loss
being declared lost                            waits for the next decision that takes nothing.
                                               It is made for what is still missing, or
                                               dropped when nothing is. A packet arriving
                                               after the loss is a duplicate
a retried request answered twice               the first copy that can be taken is delivered,
                                               and the other is a duplicate on R
a resync and a packet in progress on a line    the packet is abandoned without counting, and
                                               the line discards to its next ``TLAST``
a resync and a request in flight               the request is not retried. Its answers are
                                               checked like any packet on R, so they are
                                               dropped as SESSION after a session change, and
                                               otherwise popped as duplicates before the new
                                               baseline or judged against the new N after it
a resync and events in the reader or the       they leave as usual, and the skip comes after
event FIFO                                     them
losses and resyncs while a stalled consumer    the event sequence still skips one number for
keeps the reader queue full                    each of them, and those that waited together
                                               in one jump. Past 65,535 waiting skips the
                                               count saturates and the further skips are
                                               dropped, although GAPS_LOST and RESYNCS count
                                               them all
a reset of the feed handler alone              what it held is lost, so EVENT_BASE must be
                                               written above the sequence that ``qlb_top``
                                               expects next before the feed handler is enabled
                                               again, and ``qlb_top`` then counts one gap (see
                                               Resync and reset)
a gap on both lines at once                    confirmed at once, without ARB_WAIT
host counter clear and a count in one cycle    the counter reads 0
host IRQ clear and a new source in one cycle   the bit stays set
host read and write of one register at once    the read returns the value before or after the
                                               write
=============================================  ==================================================
