import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fh_wire as w
from fh_model import (ARB_WAIT, CTRL, EVENT_BASE_HI, EVENT_BASE_LO, EVENT_SEQ_LO, FEED, FRAME, HIGH_WATER, IRQ_STATUS,
                      LOST_COUNT, LOST_FIRST_LO, MALFORMED, NEXT_SEQ_HI, NEXT_SEQ_LO, OVERFLOW, OVERSIZE, REQ_MAX,
                      REQ_RETRIES, REQ_TIMEOUT, RUNT, SESSION, SESSION_HI, SESSION_LO, STATUS, FeedHandler,
                      ReplayServer, check_packet, decode)

SID = 0x1122334455667788
FAILS = []


def check(name, got, want):
    if got != want:
        FAILS.append('%s: got %r, want %r' % (name, got, want))


def book(index):
    return w.add(7, 1000 + index, index & 1, 500 + index, 10 + index)


def pkt(seq, count, session=SID):
    return w.packet(session, seq, [book(seq + i) for i in range(count)])


def block(server=None, ctrl=3, **regs):
    model = FeedHandler(server or ReplayServer(session=SID))
    cycle = 0
    for addr, value in regs.items():
        model.write(cycle, globals()[addr], value)
        cycle += 20
    model.write(cycle, SESSION_LO, SID & 0xFFFFFFFF)
    model.write(cycle + 20, SESSION_HI, SID >> 32)
    cycle += 40
    model.write(cycle, CTRL, ctrl)
    for line in 'AB':
        model.packet(line, cycle + 100, w.heartbeat(SID, 0))
    model.packet('R', cycle + 100, w.heartbeat(SID, 0))
    return model


def stream(model, line, start, packets, spacing=200):
    for index, payload in enumerate(packets):
        model.packet(line, start + index * spacing, payload)


def back_to_back(model, line, start, packets):
    for payload, user in packets:
        start = model.packet(line, start, payload, user) + 1


def seqs(model):
    return [tdata & 0xFFFFFFFFFFFFFFFF for _, tdata, _, _, _ in model.events]


def event_seqs(model):
    return [tuser & 0xFFFFFFFFFFFFFFFF for _, _, tuser, _, _ in model.events]


# LINE CHECKS

good = pkt(10, 3)
check('good packet', check_packet(good, 0, SID), (None, None))
check('frame flag', check_packet(good, 1, SID), (FRAME, w.words(len(good))))
check('runt', check_packet(good[:17], 0, SID), (RUNT, 3))
check('runt with bad session', check_packet(w.packet(5, 1, [])[:17], 0, SID), (SESSION, 1))
check('one-beat runt skips session', check_packet(b'\x00' * 8, 0, SID), (RUNT, 1))
check('session', check_packet(pkt(10, 3, session=SID + 1), 0, SID), (SESSION, 1))

long_body = w.other(w.TRADE, 1480 - 20)
check('oversize at TLAST', check_packet(w.packet(SID, 1, [long_body]), 0, SID), (OVERSIZE, 185))
check('frame before oversize at one beat', check_packet(w.packet(SID, 1, [long_body]), 1, SID), (FRAME, 185))
check('oversize before frame', check_packet(w.packet(SID, 1, [w.other(w.TRADE, 1600)]), 1, SID), (OVERSIZE, 185))
check('1472 bytes pass', check_packet(w.packet(SID, 1, [w.other(w.TRADE, 1452)]), 0, SID), (None, None))

short_len = w.packet(SID, 1, [b'\x00\x05' + b'\x41' * 5])
check('length below 6', check_packet(short_len, 0, SID), (MALFORMED, 3))
second_short = w.packet(SID, 1, [book(0), b'\x00\x03abc'], count=2)
check('length below 6 at its beat', check_packet(second_short, 0, SID), (MALFORMED, 6))
check('more messages than count', check_packet(w.packet(SID, 1, [book(0), book(1)], count=1), 0, SID),
      (MALFORMED, 6))
fewer = w.packet(SID, 1, [book(0)], count=2)
check('fewer messages than count', check_packet(fewer, 0, SID), (MALFORMED, w.words(len(fewer))))
overrun = pkt(1, 2)[:-3]
check('messages past the last byte', check_packet(overrun, 0, SID), (MALFORMED, w.words(len(overrun))))
check('bad keep', check_packet(good, 0, SID, keep=0x05), (MALFORMED, w.words(len(good))))
check('heartbeat with a trailer', check_packet(w.heartbeat(SID, 4) + b'\x00' * 8, 0, SID), (MALFORMED, 3))
check('session before a late frame flag', check_packet(pkt(1, 2, session=3), 1, SID), (SESSION, 1))

# DECODER

check('side is bit 0', decode(w.add(3, 9, 0xFE, 5, 6)[2:])[4], 0)
check('add fields', decode(w.add(3, 9, 0x01, 5, 6)[2:]), ('event', 0, 3, 9, 1, 5, 6))
check('long modify', decode(w.modify(3, 9, 5, 6, extra=b'xyz')[2:]), ('event', 1, 3, 9, 0, 5, 6))
check('execute fields', decode(w.execute(3, 9, 6)[2:]), ('event', 3, 3, 9, 0, 0, 6))
check('clear-book fields', decode(w.clear(3)[2:]), ('event', 4, 3, 0, 0, 0, 0))
check('short delete', decode(w.delete(3, 9)[2:-1]), ('unknown',))
check('trade skipped', decode(w.other(w.TRADE, 40)[2:]), ('skipped',))
check('unknown type', decode(w.other(0x7A, 8)[2:]), ('unknown',))

# BASELINE AND DUPLICATES

model = block()
stream(model, 'A', 1000, [pkt(5, 2), pkt(7, 3)])
stream(model, 'B', 1000, [pkt(5, 2), pkt(7, 3)])
model.run()
check('throw-away heartbeat not counted', model.line_count('A', 'PACKETS'), 2)
check('A wins at skew 0', model.line_count('B', 'DUP'), 2)
check('baseline from the first head', seqs(model), [1005, 1006, 1007, 1008, 1009])
check('no skip for the setup resync', event_seqs(model), [1, 2, 3, 4, 5])
check('next sequence', model.read(NEXT_SEQ_LO), 10)
check('based', model.read(STATUS), 1)

model = block()
model.packet('R', 600, pkt(3, 1))
stream(model, 'A', 1000, [pkt(5, 2)])
model.run()
check('R before the baseline is a duplicate', model.line_count('R', 'DUP'), 1)

model = block()
stream(model, 'A', 1000, [pkt(5, 2), pkt(7, 2)])
stream(model, 'B', 1300, [pkt(5, 4)])
model.run()
check('overlap counts as duplicate', model.line_count('B', 'DUP'), 1)

model = block()
stream(model, 'A', 1000, [pkt(5, 2), pkt(9, 2)])
stream(model, 'B', 1500, [pkt(5, 5)])
model.run()
check('take from the index of N', seqs(model), [1005, 1006, 1007, 1008, 1009, 1010])
check('one-line loss sends no request', model.requests, [])

# GAP RECOVERY

server = ReplayServer(session=SID)
for s in range(1, 2000):
    server.copies[s] = book(s)
model = block(server)
stream(model, 'A', 1000, [pkt(1, 2), pkt(6, 2)])
stream(model, 'B', 1000, [pkt(1, 2), pkt(6, 2)])
model.run()
check('both lines confirm at once', [(s, c) for _, s, c, _ in model.requests], [(3, 3)])
check('request at the TLAST after the gap', model.requests[0][3], 1208)
check('recovered', model.counts['RECOVERED'], 1)
check('recovered order', seqs(model), [1001, 1002, 1003, 1004, 1005, 1006, 1007])

model = block(server, REQ_MAX=256)
stream(model, 'A', 1000, [pkt(1, 2), pkt(603, 1)])
stream(model, 'B', 1000, [pkt(1, 2), pkt(603, 1)])
model.run()
check('chunks', [(s, c) for _, s, c, _ in model.requests], [(3, 256), (259, 256), (515, 88)])
check('chunks use no retry', model.counts['RETRIES'], 0)
check('chunks deliver all', len(model.events), 603)

model = block(ReplayServer(session=SID), REQ_TIMEOUT=5000, REQ_RETRIES=2)
stream(model, 'A', 1000, [pkt(1, 2), pkt(8, 2)])
stream(model, 'B', 1000, [pkt(1, 2), pkt(8, 2)])
model.run()
check('retries', (model.counts['REQUESTS'], model.counts['RETRIES']), (3, 2))
check('retry spacing', [t for _, _, _, t in model.requests], [1208, 6208, 11208])
check('lost after the retries', (model.counts['GAPS_LOST'], model.counts['MSGS_LOST']), (1, 5))
check('lost range', (model.read(LOST_FIRST_LO), model.read(LOST_COUNT)), (3, 5))
check('lost irq', model.read(IRQ_STATUS), 1)
check('skip at the loss', event_seqs(model), [1, 2, 4, 5])

model = block(server, ctrl=1)
stream(model, 'A', 1000, [pkt(1, 2), pkt(8, 2)])
stream(model, 'B', 1000, [pkt(1, 2), pkt(8, 2)])
model.run()
check('recovery disabled', (model.requests, model.counts['GAPS_LOST']), ([], 1))

model = block(server, ARB_WAIT=1000)
stream(model, 'A', 1000, [pkt(1, 2), pkt(6, 2)])
model.run()
check('one-line gap waits ARB_WAIT', model.requests[0][3], 1208 + 1000)

server_late = ReplayServer(session=SID)
server_late.copies = server.copies
server_late.answers = {0: ('twice', 40, 0)}
model = block(server_late)
stream(model, 'A', 1000, [pkt(1, 2), pkt(6, 2)])
stream(model, 'B', 1000, [pkt(1, 2), pkt(6, 2)])
model.run()
check('second answer is a duplicate on R', model.line_count('R', 'DUP'), 1)

# The retry's answer is due before the first answer, so it goes first on R
server_order = ReplayServer(session=SID)
server_order.copies = server.copies
server_order.answers = {0: ('full', 3000, 0), 1: ('full', 40, 0)}
model = block(server_order, REQ_TIMEOUT=1000)
stream(model, 'A', 1000, [pkt(1, 2), pkt(6, 2)])
stream(model, 'B', 1000, [pkt(1, 2), pkt(6, 2)])
model.run()
check('answer due first is sent first', (model.events[2][4] < 3000, model.line_count('R', 'DUP')), (True, 1))

model = block(server, ARB_WAIT=1000, ctrl=1)
stream(model, 'A', 1000, [pkt(1, 2), pkt(6, 2)])
stream(model, 'B', 4000, [pkt(1, 2), pkt(3, 3)])
model.run()
check('late copy after a loss', (model.line_count('B', 'DUP'), model.counts['GAPS_LOST']), (2, 1))

# Each timer takes its register when it starts
model = block(server, ARB_WAIT=1000)
stream(model, 'A', 1000, [pkt(1, 2), pkt(6, 2)])
model.write(1500, ARB_WAIT, 100)
stream(model, 'A', 5000, [pkt(20, 1)])
model.run()
check('ARB_WAIT written in an open gap waits for the next gap', [t for _, _, _, t in model.requests], [2208, 5105])
check('ARB_WAIT written in an open gap is no hazard', model.hazards, [])

model = block(ReplayServer(session=SID), REQ_TIMEOUT=5000, REQ_RETRIES=2)
stream(model, 'A', 1000, [pkt(1, 2), pkt(8, 2)])
stream(model, 'B', 1000, [pkt(1, 2), pkt(8, 2)])
model.write(2000, REQ_TIMEOUT, 1000)
model.run()
check('REQ_TIMEOUT written in a confirmed gap waits for the retry', [t for _, _, _, t in model.requests],
      [1208, 6208, 7208])
check('REQ_TIMEOUT written in a confirmed gap, loss', (model.counts['GAPS_LOST'], model.events[2][4]), (1, 8208))

model = block(server, ARB_WAIT=1000)
stream(model, 'A', 1000, [pkt(1, 2), pkt(6, 2)])
model.write(1200, ARB_WAIT, 100)
model.run()
check('ARB_WAIT written as the gap opens is a hazard', sorted(set(h for _, h in model.hazards)),
      ['ARB_WAIT written as its timer starts'])

# RECOVER cleared while a gap is confirmed loses it at once
model = block(ReplayServer(session=SID), REQ_TIMEOUT=5000)
stream(model, 'A', 1000, [pkt(1, 2), pkt(8, 2)])
stream(model, 'B', 1000, [pkt(1, 2), pkt(8, 2)])
model.write(2000, CTRL, 1)
model.run()
check('RECOVER cleared while confirmed', (model.counts['REQUESTS'], model.counts['GAPS_LOST'], model.events[2][4]),
      (1, 1, 2004))
check('RECOVER cleared while confirmed, skip', event_seqs(model), [1, 2, 4, 5])

model = block(server, ARB_WAIT=1000)
stream(model, 'A', 1000, [pkt(1, 2), pkt(6, 2)])
model.write(1500, CTRL, 1)
model.run()
check('RECOVER cleared while open waits for the confirmation',
      (model.requests, model.counts['GAPS_LOST'], model.events[2][4]), ([], 1, 2208))

model = block(server)
stream(model, 'A', 1000, [pkt(1, 2), w.heartbeat(SID, 5)])
stream(model, 'B', 1000, [pkt(1, 2), w.heartbeat(SID, 5)])
model.run()
check('heartbeats open a gap', [(s, c) for _, s, c, _ in model.requests], [(3, 2)])
check('heartbeat duplicate at N', model.line_count('A', 'DUP'), 1)

# A run of takes after a gap waits on the reader queue in the design, so a copy
# on a higher line arriving after the model's take, but before the design's,
# is a hazard


def cascade(a_copy_after):
    fresh = ReplayServer(session=SID)
    fresh.copies = server.copies
    model = block(fresh, ARB_WAIT=400)
    stream(model, 'A', 1000, [pkt(1, 2)])
    stream(model, 'B', 1000, [pkt(1, 2)])
    back_to_back(model, 'B', 1200, [(pkt(5 + 8 * i, 8), 0) for i in range(6)])
    if a_copy_after is not None:
        model.packet('A', a_copy_after - w.words(len(pkt(45, 8))) + 1, pkt(45, 8))
    return model.run()


take = cascade(None).events[2][4]
check('cascade copy in the reader queue wait', [h for _, h in cascade(take + 85).hazards],
      ['skew below 64 cycles against A'])
check('cascade copy after the reader queue wait', cascade(take + 140).hazards, [])

# The reader's 4 words a cycle, not the message walk, times a packet of one
# long message
model = block()
last = model.packet('A', 1000, w.packet(SID, 1, [w.other(w.TRADE, 1400)]))
model.run()
check('reader rate bounds a long packet', model.decode_free, last + 8 + 45)

# A run of takes that ends at a second gap opens it later in the design
fresh = ReplayServer(session=SID)
fresh.copies = server.copies
fresh.answers = {0: ('full', 1000, 0)}
model = block(fresh)
held = [(pkt(5 + 8 * i, 8), 0) for i in range(12)] + [(pkt(102, 1), 0)]
for line in 'AB':
    stream(model, line, 1000, [pkt(1, 2)])
    back_to_back(model, line, 1200, held)
model.run()
check('gap behind a run of takes', sorted(set(h for _, h in model.hazards)),
      ['gap behind a run of takes', 'request behind a run of takes'])

# A decision pops A's heartbeat at N and B's copy is taken, but with the reader
# queue full A's copy would win
model = block(server)
stream(model, 'A', 1000, [pkt(1, 2)])
stream(model, 'B', 1000, [pkt(1, 2), pkt(5, 2)])
back_to_back(model, 'A', 1200, [(w.heartbeat(SID, 5), 0), (pkt(5, 2), 0)])
model.run()
check('one head a line per decision', (model.line_count('A', 'DUP'), model.line_count('B', 'DUP')), (2, 1))
check('take behind a duplicate is a hazard', [h for _, h in model.hazards], ['take on B behind a duplicate on A'])

model = block(server)
stream(model, 'A', 1000, [pkt(1, 2)])
stream(model, 'B', 1000, [pkt(1, 2), pkt(5, 2)])
back_to_back(model, 'A', 1200, [(w.heartbeat(SID, 5), 0), (w.heartbeat(SID, 5), 0), (pkt(5, 2), 0)])
model.run()
check('take behind two duplicates is a hazard', [h for _, h in model.hazards], ['take on B behind a duplicate on A'])

# An event carries the FEED of the cycle it entered the event FIFO
model = block()
last = model.packet('A', 1000, pkt(1, 8))
model.write(last - 3, FEED, 2)
model.packet('A', 3000, pkt(9, 1))
model.write(5000, FEED, 3)
model.packet('A', 7000, pkt(10, 1))
model.run()
check('FEED written while events are in flight', (model.tid_either, model.hazards),
      (dict((index, (0, 2)) for index in range(8)), []))
check('FEED after the write and after a settled write', [tid for _, _, _, tid, _ in model.events[8:]], [2, 3])

model = block()
last = model.packet('A', 1000, pkt(1, 1))
model.write(last - 3, FEED, 2)
model.run()
check('FEED written as a packet arrives', model.tid_either, {0: (0, 2)})

# With no cycle of i_ev_tready, only the first EV_FIFO events of a backlog can
# have entered the FIFO before the write, and the model allows 3 more
model = block()
model.exact_reads = False
model.ready = lambda cycle: False
last = model.packet('A', 1000, pkt(1, 40))
model.write(last + 10, FEED, 2)
model.run()
check('FEED written during a backlog', (sorted(model.tid_either), [tid for _, _, _, tid, _ in model.events[19:]]),
      (list(range(19)), [2] * 21))

# A resync drops the heads that wait behind a full reader queue. With no cycle
# of i_ev_tready, the first packet of 40 adds is surely not read, so the fifth
# and sixth packets wait and [161, 165) is lost at the next baseline.


def queue_full(slow, ready):
    model = block()
    model.exact_reads = not slow
    model.ready = ready
    model.margin += 8000 if slow else 0  # as the generator gives a slow consumer
    stream(model, 'A', 1000, [pkt(1 + 40 * i, 40) for i in range(4)] + [pkt(161, 2), pkt(163, 2)])
    model.write(2400, CTRL, 7)
    model.packet('A', 2600, w.heartbeat(SID, 0))
    model.packet('A', 2800, pkt(165, 1))
    return model.run()


model = queue_full(True, lambda cycle: False)
check('resync behind a full reader queue', (len(model.events), model.counts['GAPS_LOST'], model.counts['MSGS_LOST'],
                                            model.read(LOST_FIRST_LO), model.hazards), (161, 1, 4, 161, []))
check('resync behind a full reader queue, skip', event_seqs(model)[159:], [160, 162])
model = queue_full(False, None)
check('resync with room in the reader queue', (len(model.events), model.counts['GAPS_LOST'], model.hazards),
      (165, 0, []))
check('resync behind a reader queue of unknown state', sorted(set(h for _, h in queue_full(True, None).hazards)),
      ['resync behind a full reader queue'])

# A read of NEXT_SEQ_LO holds the high word for the next read of NEXT_SEQ_HI
model = block()
stream(model, 'A', 1000, [w.packet(SID, (1 << 32) - 3, [w.clear(1)] * 2)])
stream(model, 'A', 5000, [w.packet(SID, (1 << 32) - 1, [w.clear(1)] * 2)])
model.probe(3000, NEXT_SEQ_LO, 'low')
model.probe(8000, NEXT_SEQ_HI, 'held')
model.probe(8100, NEXT_SEQ_HI, 'live')
model.probe(8200, NEXT_SEQ_LO, 'busy')
model.probe(8201, NEXT_SEQ_HI, 'unknown')
model.packet('A', 8150, w.packet(SID, (1 << 32) + 1, [w.clear(1)]))
model.run()
check('reads during traffic', model.probes, {'low': 0xFFFFFFFF, 'held': 0, 'live': 1, 'busy': None,
                                             'unknown': None})

# HOLD GUARD AND OVERFLOW

model = block(ReplayServer(session=SID), HIGH_WATER=100)
stream(model, 'A', 1000, [pkt(1, 1), pkt(3, 1), pkt(4, 1), pkt(5, 1)] + [pkt(6 + i, 1) for i in range(30)], 50)
stream(model, 'B', 1000, [pkt(1, 1), pkt(3, 1), pkt(4, 1), pkt(5, 1)] + [pkt(6 + i, 1) for i in range(30)], 50)
model.run()
check('word guard', (model.counts['GAPS_LOST'], model.counts['REQUESTS'], len(model.events)), (1, 1, 34))
# Sixteen packets of 6 words are held, and the fifth beat of the next one
# makes 101
check('guard fires when held words pass the mark', model.events[1][4], 1000 + 50 * 17 + 4)

# The words of a packet being written are held, also one that is then dropped


def partial_frame(body):
    model = block(ReplayServer(session=SID), HIGH_WATER=100, ARB_WAIT=1000)
    stream(model, 'A', 1000, [pkt(1, 2), pkt(6, 2)])
    model.packet('A', 1400, w.packet(SID, 8, [w.other(w.TRADE, body)]), 1)
    return model.run()


model = partial_frame(1150)
check('guard counts a packet being written',
      (model.counts['GAPS_LOST'], model.counts['MSGS_LOST'], model.requests, model.events[2][4]), (1, 3, [], 1491))
check('guard counts a packet being written, frame drop', model.line_count('A', FRAME), 1)
check('guard in the last beats of a dropped packet', sorted(set(h for _, h in partial_frame(740).hazards)),
      ['hold guard in the last beats of a packet on A'])

small = [w.packet(SID, 3 + i, [w.clear(1)]) for i in range(1600)]
model = block(ReplayServer(session=SID), HIGH_WATER=0xFFFF)
stream(model, 'A', 1000, [w.packet(SID, 1, [w.clear(1)])] + small, 4)
model.run()
check('descriptor guard', (model.counts['GAPS_LOST'], model.events[1][4]), (1, 1000 + 4 * 1537 + 3))

big = [w.packet(SID, 3 + i, [w.other(w.TRADE, 1400)]) for i in range(50)]
model = block(ReplayServer(session=SID), HIGH_WATER=0xFFFF, REQ_TIMEOUT=50000)
stream(model, 'A', 1000, [pkt(1, 1)] + big, 200)
stream(model, 'B', 1000, [pkt(1, 1)] + big, 200)
model.run()
check('overflow behind a gap', model.line_count('A', OVERFLOW), 50 - 8192 // 178)

# RESYNC, EVENT SEQUENCE AND REGISTERS

model = block(ReplayServer(session=SID), EVENT_BASE_LO=100, EVENT_BASE_HI=0)
stream(model, 'A', 1000, [pkt(1, 2)])
model.write(3000, CTRL, 7)
model.packet('A', 3200, w.heartbeat(SID, 50))
stream(model, 'A', 3400, [pkt(20, 1)])
model.write(5000, EVENT_BASE_LO, 7)
model.run()
check('resync lost range', (model.read(LOST_FIRST_LO), model.read(LOST_COUNT)), (3, 17))
check('one skip for a resync', event_seqs(model), [100, 101, 103])
check('EVENT_BASE after start has no effect', model.read(EVENT_SEQ_LO), 104)

# A lagging copy after a resync is a duplicate, and N never moves back
model = block()
stream(model, 'A', 1000, [pkt(1, 2), pkt(3, 1)])
model.write(2000, CTRL, 7)
model.packet('B', 2200, w.heartbeat(SID, 0))
stream(model, 'B', 2400, [pkt(3, 1), pkt(4, 1)])
model.run()
check('resync floor delivers once', seqs(model), [1001, 1002, 1003, 1004])
check('resync floor duplicate', model.line_count('B', 'DUP'), 1)
check('resync floor loses nothing', model.counts['GAPS_LOST'], 0)

# Lagging copies well below the old N, then a resync and a session write before any head
model = block()
stream(model, 'A', 1000, [pkt(1, 2), pkt(3, 1), pkt(4, 3)])
model.write(2000, CTRL, 7)
model.packet('A', 2200, w.heartbeat(SID, 0))
model.packet('B', 2200, w.heartbeat(SID, 0))
stream(model, 'B', 2400, [pkt(3, 1), pkt(4, 3)])
stream(model, 'A', 2800, [pkt(7, 1)])
model.write(3000, CTRL, 7)
model.write(3100, SESSION_HI, SID >> 32)
model.packet('A', 3300, w.heartbeat(SID, 0))
model.packet('B', 3300, w.heartbeat(SID, 0))
stream(model, 'A', 3500, [pkt(2, 2)])
model.run()
check('lagging copies are duplicates', model.line_count('B', 'DUP'), 2)
check('lagging copies deliver once', seqs(model), [1001, 1002, 1003, 1004, 1005, 1006, 1007, 1002, 1003])
check('one skip for the resync with a baseline', event_seqs(model), [1, 2, 3, 4, 5, 6, 8, 10, 11])
check('session write drops the floor', (model.counts['GAPS_LOST'], model.read(NEXT_SEQ_LO)), (0, 4))

# A session write starts a new sequence space
model = block()
stream(model, 'A', 1000, [pkt(5, 2)])
model.write(2000, SESSION_HI, SID >> 32)
stream(model, 'A', 2200, [pkt(0, 1), pkt(1, 1)])
model.run()
check('session write clears N', seqs(model), [1005, 1006, 1001])

model = block()
stream(model, 'A', 1000, [pkt(1, 2)])
model.write(2000, SESSION_LO, 5)
model.write(2020, SESSION_HI, 0)
model.packet('A', 2200, w.heartbeat(5, 0))
stream(model, 'A', 2400, [pkt(3, 1), w.packet(5, 1, [book(1)])])
model.run()
check('session change', (model.line_count('A', SESSION), model.counts['GAPS_LOST'], seqs(model)[-1]),
      (1, 0, 1001))

model = block(REQ_MAX=0, ARB_WAIT=0x12345678)
model.write(500, IRQ_STATUS, 0)
stream(model, 'A', 1000, [w.packet(SID, 1, [book(1)], count=2)])
model.run()
check('REQ_MAX of 0 stores 1', model.read(REQ_MAX), 1)
check('ARB_WAIT field', model.read(ARB_WAIT), 0x345678)
check('drop irq', model.read(IRQ_STATUS), 2)
model.write(model.now + 10, IRQ_STATUS, 2)
model.write(model.now + 30, CTRL, 0x0B)
model.run()
check('irq cleared by a one', model.read(IRQ_STATUS), 0)
check('counter clear', model.line_count('A', MALFORMED), 0)

# Lanes with a low strobe are ignored, and SESSION_HI resyncs whatever its strobes
model = block(ARB_WAIT=0x123456)
model.write(500, IRQ_STATUS, 0)
stream(model, 'A', 1000, [w.packet(SID, 1, [book(1)], count=2)])
model.write(2000, CTRL, 0, 0xE)
model.write(2020, IRQ_STATUS, 7, 0xE)
model.write(2040, ARB_WAIT, 0xFFFFFF, 0x2)
model.write(2060, SESSION_HI, 0xFFFFFFFF, 0x0)
model.run()
check('strobes', (model.read(CTRL), model.read(IRQ_STATUS), model.read(ARB_WAIT), model.read(SESSION_HI)),
      (3, 2, 0x12FF56, SID >> 32))
check('a SESSION_HI write without lanes resyncs', model.counts['RESYNCS'], 2)

model = block()
stream(model, 'A', 1000, [pkt(1, 2)])
model.reset(2000, 20)
model.run()
check('reset restarts the event sequence', model.read(EVENT_SEQ_LO), 1)
check('reset clears the baseline', model.read(STATUS), 0)

model = block()
back_to_back(model, 'A', 1000, [(pkt(1, 2), 0), (pkt(3, 1), 0), (pkt(4, 1), 1), (pkt(5, 1), 0)])
back_to_back(model, 'B', 1000, [(pkt(1, 2), 0), (pkt(3, 1), 0), (pkt(4, 1), 0),
                                (w.packet(SID, 5, [book(5)], count=2), 0)])
model.run()
check('errors at TLAST on both lines lose nothing', (len(model.events), model.requests), (5, []))

if FAILS:
    print('\n'.join(FAILS))
    print('test_fh_model: %d failed' % len(FAILS))
    sys.exit(1)
print('test_fh_model: all checks passed')
