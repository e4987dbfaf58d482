Feed handler design
===================

The feed handler is six units under ``qlb_fh_top``. Each line (A, B and the
replay line R) has its own ``qlb_fh_line``, which stores and checks packets and
offers the oldest descriptor as its head. ``qlb_fh_arb`` judges the three heads
against the next sequence N and queues the packets it takes for
``qlb_fh_reader``, which reads them from the line buffers four words a cycle
into ``qlb_fh_decode``. ``qlb_fh_recover`` watches the arbiter's decisions,
sends retransmission requests and declares gaps lost. ``qlb_fh_cfg`` holds the
registers and counters. What the ports and registers show is specified in the
feed handler interface note. This note fixes the interfaces between the units.

Types and records are in ``qlb_fh_pkg``. Every unit output in the tables below
comes from a flop unless it is marked as combinational.

::

  line A ─► qlb_fh_line ─┐ heads       ┌────────────┐ takes  ┌─────────────┐ chunks ┌──────────────┐
  line B ─► qlb_fh_line ─┼────────────►│ qlb_fh_arb ├───────►│qlb_fh_reader├───────►│qlb_fh_decode ├─► o_ev
  line R ─► qlb_fh_line ─┘ ◄── reads ──┴─────┬──────┘        └─────────────┘ credits└──────────────┘
                                             │ N, gap, lose
                               ┌─────────────┴──┐
                               │ qlb_fh_recover ├─► o_req
                               └────────────────┘

Line buffer
-----------

``qlb_fh_line`` has the parameters WORDS (buffer words, a power of two) and
HAS_READY (1 on R only). Its buffer is four ``qlb_ram_1r1w`` banks of
WORDS / 4 words, word w in bank w mod 4, and its descriptor FIFO is a
``qlb_ram_1r1w`` of WORDS / 4 entries.

=============  =====  ============================================================
Signal         Dir    Meaning
=============  =====  ============================================================
i_enable       in     CTRL.ENABLE
i_session      in     SESSION
i_flush        in     resync pulse
i_tvalid       in     beat valid
o_tready       out    beat accepted, constant 1 when HAS_READY is 0
i_beat         in     data, keep, last and user of the beat
o_head_valid   out    the line holds a descriptor that is not yet popped
o_head         out    that descriptor, with its end, held until it is popped
i_head_pop     in     pop the head this cycle (only while o_head_valid)
i_head_take    in     with i_head_pop: 1 the packet is taken and will be read,
                      0 it is a duplicate and is released in its turn
i_rd_en        in     read four words
i_rd_addr      in     first word of the four (low log2(WORDS) bits used, the
                      words wrap around the ring)
o_rd_data      out    the four words in order, 2 cycles after i_rd_en
i_read_done    in     the last read of the oldest taken packet of the line has
                      been issued, so its words may be released
o_held_words   out    words from the head's first word to the write pointer, 0
                      without a head
o_held_desc    out    descriptors stored and not popped
o_count        out    one pulse a packet, with one bit set: stored or the drop
                      reason
=============  =====  ============================================================

After a pop in cycle t, ``o_head`` shows the next descriptor in cycle t + 1
when the line holds one, so a head can be popped every cycle. A good packet's
descriptor is the head at most 4 cycles after its ``TLAST`` beat when the FIFO
was empty. The reader reads only words of packets that were taken and not yet
released, so a read never meets a write of the same word. Taken packets are
released in take order, which is the order of their ``i_read_done`` pulses.

Arbiter and recovery
--------------------

``qlb_fh_arb`` makes a decision every 2 cycles. In the first cycle it compares
the registered heads against the registered N into flops (duplicate, can be
taken, ahead), and in the second it picks the take, pops the heads and writes
N. The next compare sees the new N and the new heads, so no bypass is needed.
A flush cancels the decision in flight.

=============  =====  ============================================================
Signal         Dir    Meaning
=============  =====  ============================================================
i_head_valid   in     per line
i_head         in     per line
o_head_pop     out    per line, combinational from the decision flops
o_head_take    out    per line, with o_head_pop
o_take_valid   out    an entry for the reader queue: a packet or a skip,
                      combinational from the decision flops and high only
                      with i_take_ready
o_take         out    the entry
i_take_ready   in     the reader queue can take an entry this cycle
o_dup          out    per line, a duplicate was popped
o_based        out    N is defined
o_next         out    N
o_moved        out    N moved by a take or a loss in the previous cycle
o_stuck        out    the last decision found no head that can be taken, and A
                      or B holds a head that is ahead (a head waiting only on
                      a full reader queue can be taken, so it is no gap)
o_both_ahead   out    A and B both held heads that were ahead
o_gap_end      out    G, the lowest sequence of the heads ahead on A and B
i_lose         in     declare the gap lost, held until o_lost or until N reaches G
o_lost         out    a loss was made, a resync's lost range included
o_lost_range   out    first sequence and count of that loss
=============  =====  ============================================================

A loss is applied at a decision that finds no head that can be taken and finds
N below G, which the compare cycle flops beside the head flags. It sets N to G
and queues a skip behind the earlier takes. A loss request that meets a take
waits for the next such decision. At a flush the arbiter
clears its baseline and, when it had one, remembers the old N and queues a
skip.

Skips wait in a 16-bit count and go ahead of any take. Every waiting skip
leaves in one reader queue entry, whose ``count`` holds their number, in the
first cycle that the queue is ready, so a stalled consumer never holds back
more than one skip entry. The count saturates at 65,535 and drops the skips
beyond that, which only a stall through as many losses and resyncs can reach. The first head on A or B after the flush sets the new baseline, no lower
than the old N after a ``CTRL.RESYNC``, and reports [old N, baseline) as a loss
when the baseline is above the old N. The arbiter therefore needs to know which
kind of resync it was: ``qlb_fh_cfg`` gives ``o_flush`` and ``o_new_session``.

``qlb_fh_recover`` takes the timer registers, CTRL.RECOVER, HIGH_WATER and
the held counts of A and B. It opens, confirms and closes the gap from
``o_stuck``, ``o_both_ahead``, ``o_gap_end`` and ``o_moved``, drives
``o_req`` and asks for losses with ``i_lose``. It reports GAP_OPEN,
GAP_CONFIRMED and one pulse for each request, retry and recovered gap.

The request fields come from a three-stage pipeline on N and G, so a request
can leave no sooner than 3 cycles after either has changed. The progress timer
therefore runs 3 cycles longer after a confirmation or a move of N, and the
request they send leaves before the first timeout, down to a REQ_TIMEOUT of 1.
A retry finds the fields settled and leaves in the next cycle, and one that
falls due in the cycle of a request is sent next. Retries that fall due while a
request waits for ``i_req_tready`` are sent as one.

Reader and decoder
------------------

``qlb_fh_reader`` keeps the reader queue (4 entries) and reads the packet at
its front, four words a cycle, from the line that holds it. It turns each
packet into chunks of 32 bytes starting at the packet's first byte, the last
chunk holding the rest, and pulses ``o_read_done`` of the line once the last
read of a packet has been issued. A skip entry becomes one chunk with ``skip``
set and the entry's ``count``, whose other fields carry no meaning. The ``count`` of a take and of a
first chunk is the packet's message count, not what is left after ``first``.
A chunk is sent only with a credit, and the reader starts with 8 credits, which
cover the 5 cycles from a returned credit to the chunk it pays for at one
message a cycle.

The chunk's data is the line's registered read data through the three-way
line select, not a flop of the reader, which saves a cycle of latency and of
the credit loop. Every read takes four words, so the last read of a packet can
return words past its end, which may be under write in that cycle. The
decoder never uses them.

``qlb_fh_decode`` keeps the chunks in a byte window and walks the messages of
each packet from byte 18, one message a cycle, skipping the first ``first``
messages. A message is taken once its last byte is in the window, or once the
chunk after the one it starts in is there when it runs further, because those
two chunks hold every field of a book layout. The rest of a long message is
popped as it arrives. So a message that ends in the head chunk never waits for
the chunk behind it. Bodies shorter than 6 bytes, which no book layout has, are
the exception. One that starts after byte 24 of a chunk that is not its
packet's last waits for the next chunk. The decoder returns a credit for every
chunk that leaves its window. It moves a message on only while the event FIFO
has a free entry for it, counting the events in its own pipeline, so
backpressure on ``o_ev`` stops the window and then the reader. It numbers the
events and counts events, skipped and unknown messages. A skip chunk adds its
``count`` to the event sequence, in the same 64-bit add that steps it by one
for an event.

Registers
---------

``qlb_fh_cfg`` is the AXI4-Lite slave. It drives the configuration to the
units as levels, ``o_flush`` as a one-cycle pulse after a write of SESSION_HI
or CTRL.RESYNC with ``o_new_session`` high beside it for a SESSION_HI write,
and keeps the counters from the units' pulses.
