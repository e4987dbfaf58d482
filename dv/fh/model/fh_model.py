import bisect
import heapq
import struct
from collections import deque

from fh_wire import (BODY_BYTES, EVENT_TYPE, HDR_BYTES, MAX_PKT_BYTES, MIN_BODY, SKIPPED_TYPES, ADD, MODIFY,
                     EXECUTE, words)

MASK64 = (1 << 64) - 1
CNT_MAX = 0xFFFFFFFF

# SIZES
LINE_WORDS = 8192
REPLAY_WORDS = 2048
MAX_BEATS = MAX_PKT_BYTES // 8

LINES = ('A', 'B', 'R')

# REGISTERS
ID = 0x000
VERSION = 0x004
CTRL = 0x008
STATUS = 0x00C
SESSION_LO = 0x010
SESSION_HI = 0x014
FEED = 0x018
EVENT_BASE_LO = 0x020
EVENT_BASE_HI = 0x024
NEXT_SEQ_LO = 0x028
NEXT_SEQ_HI = 0x02C
EVENT_SEQ_LO = 0x030
EVENT_SEQ_HI = 0x034
ARB_WAIT = 0x038
REQ_TIMEOUT = 0x03C
REQ_RETRIES = 0x040
REQ_MAX = 0x044
HIGH_WATER = 0x048
LOST_FIRST_LO = 0x050
LOST_FIRST_HI = 0x054
LOST_COUNT = 0x058
IRQ_STATUS = 0x060
IRQ_ENABLE = 0x064
LINE_CNT = 0x100
EVENTS = 0x180
SKIPPED = 0x184
UNKNOWN = 0x188
REQUESTS = 0x18C
RETRIES = 0x190
RECOVERED = 0x194
GAPS_LOST = 0x198
MSGS_LOST = 0x19C
RESYNCS = 0x1A0

WIDE_LOW = (SESSION_LO, EVENT_BASE_LO, NEXT_SEQ_LO, EVENT_SEQ_LO, LOST_FIRST_LO)

# Only host writes and resets change these, so a read has one value at any time
HOST_ONLY = (ID, VERSION, CTRL, SESSION_LO, SESSION_HI, FEED, EVENT_BASE_LO, EVENT_BASE_HI, ARB_WAIT, REQ_TIMEOUT,
             REQ_RETRIES, REQ_MAX, HIGH_WATER, IRQ_ENABLE)

CTRL_ENABLE, CTRL_RECOVER, CTRL_RESYNC, CTRL_COUNTER_CLEAR = 1, 2, 4, 8
IRQ_LOST, IRQ_DROP, IRQ_OVERFLOW = 1, 2, 4

# Drop reasons in the order in which they are taken at one beat
FRAME, RUNT, OVERSIZE, SESSION, MALFORMED, OVERFLOW = 'FRAME', 'RUNT', 'OVERSIZE', 'SESSION', 'MALFORMED', 'OVERFLOW'
LINE_COUNTERS = ('PACKETS', 'DUP', FRAME, RUNT, OVERSIZE, SESSION, MALFORMED, OVERFLOW)
REASON_RANK = {FRAME: 0, RUNT: 1, OVERSIZE: 2, SESSION: 3, MALFORMED: 4, OVERFLOW: 5}
BLOCK_COUNTERS = ('EVENTS', 'SKIPPED', 'UNKNOWN', 'REQUESTS', 'RETRIES', 'RECOVERED', 'GAPS_LOST', 'MSGS_LOST',
                  'RESYNCS')

# Margins, in cycles, that keep an exact case away from the design's own latencies
WRITE_LATENCY = 4
REQ_LATENCY = 2
EDGE = 40
READ_LATENCY = 8  # cycles from a take to its first event
READER_QUEUE = 4
EV_FIFO = 16
DECODE_WINDOW = 320  # bytes the decoder may hold unwalked: 8 chunks of 32, and one more with a margin
READ_WORDS = 4  # words the reader takes a cycle
TAKE_LAG = 64  # cycles the design's last take may trail the model's
WRITE_SLACK = 10  # cycles a host write may land after the model applies it
GUARD_EDGE = 4  # beats from the end of a packet where the hold guard is not exact
SETTLED = 1000  # quiet cycles before a read during traffic has one value


def keep_ok(keep):
    return keep in (0x01, 0x03, 0x07, 0x0F, 0x1F, 0x3F, 0x7F, 0xFF)


def last_keep(length):
    rest = length % 8 or 8
    return (1 << rest) - 1


# LINE CHECKS
# Returns (reason, beat) of the first reason found, overflow left out, or
# (None, None) for a good packet. Beats count from 1.

def check_packet(payload, user, session, keep=None):
    beats = words(len(payload))
    if keep is None:
        keep = last_keep(len(payload))
    # The last beat's bytes count up to its highest TKEEP lane that is set
    length = 8 * (beats - 1) + keep.bit_length()
    payload = payload[:length]
    found = []
    if user:
        found.append((beats, FRAME))
    if length < HDR_BYTES:
        found.append((beats, RUNT))
    if beats > MAX_BEATS:
        found.append((MAX_BEATS + 1, OVERSIZE))
    if beats > 1 and struct.unpack('>Q', payload[:8])[0] != session:
        found.append((1, SESSION))
    if not keep_ok(keep):
        found.append((beats, MALFORMED))
    if length >= HDR_BYTES:
        beat = walk(payload)
        if beat is not None:
            found.append((beat, MALFORMED))
    if not found:
        return None, None
    beat, reason = min(found, key=lambda f: (f[0], REASON_RANK[f[1]]))
    return reason, beat


def walk(payload):
    length = len(payload)
    last = words(length)
    count = struct.unpack('>H', payload[16:18])[0]
    offset, started = HDR_BYTES, 0
    while offset < length:
        if started == count:
            return offset // 8 + 1
        started += 1
        if offset + 1 >= length:
            return last
        body = struct.unpack('>H', payload[offset:offset + 2])[0]
        if body < MIN_BODY:
            return (offset + 1) // 8 + 1
        offset += 2 + body
    if offset != length or started < count:
        return last
    return None


def messages_of(payload):
    offset, out = HDR_BYTES, []
    while offset < len(payload):
        body = struct.unpack('>H', payload[offset:offset + 2])[0]
        out.append(payload[offset + 2:offset + 2 + body])
        offset += 2 + body
    return out


# DECODER
# Returns ('event', type, fields), ('skipped',) or ('unknown',)

def decode(body):
    msg_type = body[0]
    if msg_type in SKIPPED_TYPES:
        return ('skipped',)
    need = BODY_BYTES.get(msg_type)
    if need is None or len(body) < need:
        return ('unknown',)
    instrument = struct.unpack('>I', body[1:5])[0]
    order_id = struct.unpack('>Q', body[5:13])[0] if need >= 13 else 0
    side = price = quantity = 0
    if msg_type == ADD:
        side = body[13] & 1
        price, quantity = struct.unpack('>II', body[14:22])
    elif msg_type == MODIFY:
        price, quantity = struct.unpack('>II', body[13:21])
    elif msg_type == EXECUTE:
        quantity = struct.unpack('>I', body[13:17])[0]
    return ('event', EVENT_TYPE[msg_type], instrument, order_id, side, price, quantity)


def event_beat(decoded, event_seq, feed):
    _, ev_type, instrument, order_id, side, price, quantity = decoded
    tdata = order_id | price << 64 | quantity << 96
    tuser = event_seq | instrument << 64 | side << 96 | ev_type << 97
    return tdata, tuser, feed


# REPLAY SERVER
# Answers from its message copies with packets of at most replay_msgs
# messages and MAX_PKT_BYTES, in its own session, stopping at the first
# message it has no copy of.

class ReplayServer:
    def __init__(self, session=0, replay_msgs=8, r_valid=100):
        self.session = session
        self.replay_msgs = replay_msgs
        self.r_valid = r_valid
        self.copies = {}
        self.answers = {}
        self.free = 0

    def answer_packets(self, seq, count):
        payloads, group, size, first = [], [], HDR_BYTES, seq
        for index in range(seq, seq + count):
            msg = self.copies.get(index)
            if msg is None:
                break
            if group and (len(group) == self.replay_msgs or size + len(msg) > MAX_PKT_BYTES):
                payloads.append(self.pack(first, group))
                first, group, size = index, [], HDR_BYTES
            group.append(msg)
            size += len(msg)
        if group:
            payloads.append(self.pack(first, group))
        return payloads

    def pack(self, seq, group):
        return struct.pack('>QQH', self.session, seq, len(group)) + b''.join(group)

    def beats(self, payload):
        # Beats of one packet follow back to back, slowed by r_valid
        return -(-words(len(payload)) * 100 // self.r_valid)

    def request(self, index, seq, count):
        # Returns the answer's delay and its packets
        mode, delay, part = self.answers.get(index, ('full', 40, 0))
        if mode == 'none':
            return delay, []
        if mode == 'part':
            count = min(count, part)
        payloads = self.answer_packets(seq, count)
        if mode == 'twice':
            payloads = payloads + payloads
        return delay, payloads


# LINE

class Desc:
    __slots__ = ('seq', 'count', 'end', 'words', 'payload', 'arrival')

    def __init__(self, seq, count, nwords, payload, arrival):
        self.seq, self.count, self.end = seq, count, seq + count
        self.words, self.payload, self.arrival = nwords, payload, arrival


class Line:
    def __init__(self, name, nwords):
        self.name = name
        self.cap_words = nwords
        self.cap_desc = nwords // 4
        self.descs = deque()
        self.used = 0
        self.discard = True
        self.writing = None  # the packet being written: (first cycle, words written, cycle its words go)
        self.writing_dropped = False
        self.writing_seq = None
        self.releases = deque()
        self.pending = deque()  # popped, words still in use: (cycle freed, words)
        self.last_release = 0
        self.counts = dict.fromkeys(LINE_COUNTERS, 0)

    def head(self):
        return self.descs[0] if self.descs else None

    # Words are freed in packet order, a taken packet's once the reader has
    # read it, so a duplicate behind it waits too
    def pop(self, now, release=None):
        desc = self.descs.popleft()
        self.last_release = max(now if release is None else release, self.last_release)
        self.pending.append((self.last_release, desc.words))
        self.settle(now)
        return desc

    def settle(self, now):
        while self.pending and self.pending[0][0] <= now:
            cycle, nwords = self.pending.popleft()
            self.used -= nwords
            self.releases.append((cycle, nwords))

    # The reader can free a packet a window of chunks before the model does
    def release_soon(self, now):
        return sum(nwords for cycle, nwords in self.pending if cycle <= now + EDGE)

    # What a line holds runs from its head to its write pointer, so the words
    # of a packet being written count, one a beat, until it is stored or dropped
    def held(self, now):
        return self.held_stored() + self.partial(now)

    def held_stored(self):
        return self.used - sum(nwords for _, nwords in self.pending)

    def partial(self, now):
        if self.writing is None:
            return 0
        first, written, gone = self.writing
        if now < first or now > gone:
            return 0
        return min(now - first + 1, written)

    def flush(self, now):
        while self.descs:
            self.pop(now)

    def recent_release(self, now):
        while self.releases and self.releases[0][0] < now - EDGE:
            self.releases.popleft()
        return sum(w for _, w in self.releases)


# FEED HANDLER

class FeedHandler:
    def __init__(self, server=None, margin=256):
        self.server = server or ReplayServer()
        self.margin = margin
        self.queue = []
        self.order = 0
        self.arrivals = {name: [] for name in LINES}
        self.events = []
        self.event_done = []  # cycle the model's decoder has walked each event's packet
        self.tid_either = {}  # event index to the old and new FEED it may carry
        self.requests = []
        self.hazards = []
        self.probes = {}
        self.exact_reads = True  # cleared for a slow consumer, whose backlog the model does not time
        self.ready = None  # whether i_ev_tready can be high in a cycle, when the consumer's rule is known
        self.r_plan = []  # (start, last, due, order, payload, user, token) of each packet on R
        self.r_cancelled = set()
        self.r_unasked = []
        self.segment = 0
        self.holds = []  # (segment, first cycle, last cycle) in which the design's reader queue is full
        self.new_holds = []
        self.stimulus = None
        self.req_index = 0
        self.now = 0
        self.last_activity = 0
        self.activity_before_write = 0
        self.reset_state()

    def reset_state(self):
        self.lines = {'A': Line('A', LINE_WORDS), 'B': Line('B', LINE_WORDS), 'R': Line('R', REPLAY_WORDS)}
        self.enable = False
        self.recover = True
        self.session = 0
        self.session_lo = 0
        self.feed = 0
        self.event_base = 1
        self.event_base_lo = 1
        self.arb_wait = 0x1000
        self.req_timeout = 0x10000
        self.req_retries = 3
        self.req_max = 0x100
        self.high_water = LINE_WORDS * 3 // 4
        self.irq_status = 0
        self.irq_enable = 0
        self.lost_first = 0
        self.lost_count = 0
        self.counts = dict.fromkeys(BLOCK_COUNTERS, 0)
        self.event_seq = None
        self.decode_free = 0
        self.take_free = 0
        self.finishes = deque(maxlen=READER_QUEUE)
        self.last_take = 0
        self.take_log = []  # (model's take cycle, stream bytes at its end, design's take estimate, queue full)
        self.stream_start = 0
        self.stream_bytes = 0
        self.stream_ends = []  # stream bytes at the end of each message taken, and book messages up to it
        self.stream_books = []
        self.based = False
        self.next_seq = 0
        self.had_base = False
        self.keep_floor = False
        self.old_next = 0
        self.close_gap()
        self.last_move = self.now
        self.in_reset = False
        self.held_high = {}
        self.feed_written = None  # (cycle, old FEED) of the last FEED change
        self.timer_writes = {ARB_WAIT: None, REQ_TIMEOUT: None}
        self.high_water_written = None

    def close_gap(self):
        self.gap_open = False
        self.gap_end = 0
        self.gap_confirmed = False
        self.gap_start = 0
        self.req_active = False
        self.req_end = 0
        self.retries_left = 0
        self.timer_start = 0
        self.timer_alt = 0
        self.wait_value = 0
        self.timeout_value = 1
        self.wait_loaded = 0
        self.timeout_loaded = 0

    # STIMULUS

    def push(self, cycle, kind, data):
        heapq.heappush(self.queue, (cycle, self.order, kind, data))
        self.order += 1

    def write(self, cycle, addr, data, strobe=0xF):
        self.push(cycle + WRITE_LATENCY, 'write', (addr, data, strobe))

    def packet(self, line, first, payload, user=0, keep=None):
        last = first + words(len(payload)) - 1
        if line != 'R':
            self.push(first, 'start', (line, first, payload, user, keep))
        self.push(last, 'packet', (line, first, payload, user, keep))
        self.note_arrival(line, last, payload)
        return last

    def note_arrival(self, line, last, payload):
        record = self.arrival_record(last, payload)
        if record is not None:
            bisect.insort(self.arrivals[line], record)

    @staticmethod
    def arrival_record(last, payload):
        if len(payload) < HDR_BYTES:
            return None
        _, seq, count = struct.unpack('>QQH', payload[:HDR_BYTES])
        return (last, seq, seq + count, payload)

    # A packet that the replay server sends unasked, queued on R from the start
    def unasked(self, cycle, payload, user=0):
        self.r_unasked.append((cycle, payload, user))

    def reset(self, cycle, length):
        self.push(cycle, 'reset', length)
        self.push(cycle + length, 'reset_end', None)

    # A host read during traffic. Its value is kept only where the block has
    # been settled for SETTLED cycles, so the design's latency cannot change it,
    # or where only the host changes the register. A read made after a write in
    # the same step leaves that write out of the settled test.
    def probe(self, cycle, addr, key, after_write=False):
        self.push(cycle, 'probe', (addr, key, after_write))

    # HAZARDS

    def hazard(self, text):
        self.hazards.append((self.now, text))

    def takeable_arrivals(self, start, stop, lines=LINES):
        hits = []
        for name in lines:
            items = self.arrivals[name]
            index = bisect.bisect_left(items, (start, -1))
            while index < len(items) and items[index][0] <= stop:
                last, seq, end, payload = items[index]
                if seq <= self.next_seq < end and check_packet(payload, 0, self.session)[0] is None:
                    hits.append((name, last))
                index += 1
        return hits

    def check_timer_edge(self, what, low, high):
        hits = self.takeable_arrivals(low - self.margin, high + self.margin)
        if hits:
            self.hazard('%s near a takeable packet on %s' % (what, hits[0][0]))

    # RUN

    # A resync may find the design's reader queue full and heads that can be
    # taken still waiting, which the model has taken. The model then runs again
    # from the same stimulus with its takes held back from the first such head
    # to the resync.
    def run(self):
        if self.stimulus is None:
            self.stimulus = (list(self.queue), {name: list(items) for name, items in self.arrivals.items()},
                             list(self.r_unasked), self.order)
        elif self.new_holds:
            self.hazard('reader queue full in a later run')
        self.run_steps()
        for _ in range(8):
            if not self.new_holds:
                break
            fresh = FeedHandler(self.server, self.margin)
            fresh.exact_reads, fresh.ready = self.exact_reads, self.ready
            queue, arrivals, unasked, order = self.stimulus
            fresh.queue, fresh.r_unasked, fresh.order = list(queue), list(unasked), order
            fresh.arrivals = {name: list(items) for name, items in arrivals.items()}
            fresh.holds = self.holds + self.new_holds
            fresh.stimulus = self.stimulus
            fresh.run_steps()
            self.__dict__ = fresh.__dict__
        if self.new_holds:
            self.hazard('reader queue full at every run')
        return self

    def run_steps(self):
        if self.r_unasked:
            self.replay_plan(self.r_unasked)
            self.r_unasked = []
        while True:
            deadline = self.deadline()
            guard = self.guard_deadline()
            wake = min(cycle for cycle in (deadline, guard, float('inf')) if cycle is not None)
            if not self.queue and wake == float('inf'):
                break
            if wake != float('inf') and (not self.queue or wake <= self.queue[0][0]):
                self.now = max(self.now, wake)
                if deadline is not None and deadline <= wake:
                    self.fire_timer()
                self.decide()
                continue
            self.now = self.queue[0][0]
            while self.queue and self.queue[0][0] == self.now:
                _, _, kind, data = heapq.heappop(self.queue)
                getattr(self, 'do_' + kind)(data)
            if not self.in_reset:
                self.decide()
        return self

    # REGISTER WRITES

    def do_write(self, data):
        addr, value, strobe = data
        addr &= 0xFFC
        self.activity_before_write = self.last_activity
        self.last_activity = max(self.last_activity, self.now)
        if self.in_reset:
            return
        # Byte lanes with a low strobe keep the register's bytes, and write no
        # ones to IRQ_STATUS. The low words of the 64-bit registers are held
        # whole, so the model takes no partial write of them.
        lanes = sum(0xFF << 8 * lane for lane in range(4) if strobe >> lane & 1)
        if addr == IRQ_STATUS:
            value &= lanes
        elif strobe != 0xF:
            if addr in WIDE_LOW or addr == EVENT_BASE_HI:
                raise ValueError('partial write of a 64-bit register at %03x' % addr)
            value = self.read(addr) & ~lanes | value & lanes
        if addr == CTRL:
            enable = bool(value & CTRL_ENABLE)
            if enable and not self.enable:
                self.edge_check('ENABLE rise')
                for line in self.lines.values():
                    line.discard = True
                    line.writing = None
            self.enable = enable
            recover, self.recover = self.recover, bool(value & CTRL_RECOVER)
            if recover and not self.recover and self.gap_open and self.gap_confirmed:
                # A resync in the same write closes the gap, and the note does
                # not order the two
                if value & CTRL_RESYNC:
                    self.hazard('RECOVER cleared by a resync')
                self.check_timer_edge('RECOVER clear', self.now, self.now + WRITE_LATENCY)
                self.lose(self.next_seq, self.gap_end)
            if value & CTRL_COUNTER_CLEAR:
                self.counts = dict.fromkeys(BLOCK_COUNTERS, 0)
                for line in self.lines.values():
                    line.counts = dict.fromkeys(LINE_COUNTERS, 0)
            if value & CTRL_RESYNC:
                self.resync(new_session=False)
        elif addr == SESSION_LO:
            self.session_lo = value
        elif addr == SESSION_HI:
            self.session = value << 32 | self.session_lo
            self.resync(new_session=True)
        elif addr == FEED:
            if value & 3 != self.feed:
                self.feed_changed(value & 3)
            self.feed = value & 3
        elif addr == EVENT_BASE_LO:
            self.event_base_lo = value
        elif addr == EVENT_BASE_HI:
            self.event_base = value << 32 | self.event_base_lo
        elif addr == ARB_WAIT:
            old, self.arb_wait = self.arb_wait, value & 0xFFFFFF
            self.timer_written(ARB_WAIT, old, self.arb_wait)
        elif addr == REQ_TIMEOUT:
            old, self.req_timeout = self.req_timeout, value & 0xFFFFFF
            self.timer_written(REQ_TIMEOUT, old, self.req_timeout)
        elif addr == REQ_RETRIES:
            self.req_retries = value & 0xFF
        elif addr == REQ_MAX:
            self.req_max = (value & 0xFFFF) or 1
        elif addr == HIGH_WATER:
            if value & 0xFFFF != self.high_water:
                self.high_water_written = self.now
            self.high_water = value & 0xFFFF
        elif addr == IRQ_STATUS:
            self.irq_status &= ~value & 7
        elif addr == IRQ_ENABLE:
            self.irq_enable = value & 7

    def edge_check(self, what):
        for name in LINES:
            items = self.arrivals[name]
            index = bisect.bisect_left(items, (self.now - EDGE, -1))
            if index < len(items) and items[index][0] <= self.now + EDGE:
                self.hazard('%s near a TLAST on %s' % (what, name))

    def resync(self, new_session):
        if self.enable:
            self.edge_check('resync')
        self.check_queue()
        for line in self.lines.values():
            line.flush(self.now)
            line.discard = True
            line.writing = None
        # A resync that finds no baseline keeps the old N and skips nothing
        if self.based:
            self.had_base = True
            self.old_next = self.next_seq
            self.keep_floor = not new_session
            self.skip()
        else:
            self.keep_floor = self.keep_floor and not new_session
        self.based = False
        self.close_gap()
        self.bump('RESYNCS')

    def do_reset(self, length):
        self.edge_check('reset')
        self.reset_state()
        self.in_reset = True
        self.segment += 1

    def do_reset_end(self, _):
        self.in_reset = False

    def do_probe(self, data):
        addr, key, after_write = data
        addr &= 0xFFC
        activity = self.activity_before_write if after_write else self.last_activity
        # An open gap keeps its state while its timer is far off, counted from
        # the earliest start that the design may take
        window = self.deadline_window()
        settled = (self.exact_reads and not self.in_reset and (window is None or window[0] - self.now >= SETTLED)
                   and self.now - activity >= SETTLED and self.now >= self.decode_free + SETTLED)
        if not self.in_reset and (addr in HOST_ONLY or not self.mapped(addr)):
            settled = True
        value = self.read(addr) if settled else None
        # A read of a low word holds its high word for the next read of the
        # high word, and an unsettled read holds a word the model cannot know
        if addr in WIDE_LOW:
            self.held_high[addr + 4] = self.read(addr + 4) if settled else None
        elif addr in self.held_high:
            value = self.held_high.pop(addr)
        self.probes[key] = value

    # COUNTERS

    def bump(self, name, amount=1):
        self.counts[name] = min(CNT_MAX, self.counts[name] + amount)

    def bump_line(self, line, name):
        line.counts[name] = min(CNT_MAX, line.counts[name] + 1)

    # LINE INPUT

    # The words a packet on A or B writes before it is stored or dropped. A drop
    # found before TLAST stops the writes at its beat, and a full buffer stops
    # them where it fills.
    def do_start(self, data):
        name, first, payload, user, keep = data
        line = self.lines[name]
        line.writing = None
        if self.in_reset or not self.enable or line.discard:
            return
        beats = words(len(payload))
        reason, beat = check_packet(payload, user, self.session, keep)
        line.settle(self.now)
        if reason is not None and beat < beats:
            written, gone = beat - 1, first + beat - 2
        else:
            written, gone = beats, first + beats - 1
        written = min(written, max(0, line.cap_words - line.used))
        line.writing = (first, written, gone)
        line.writing_dropped = reason is not None
        line.writing_seq = struct.unpack('>Q', payload[8:16])[0] if len(payload) >= HDR_BYTES else None

    def do_packet(self, data):
        name, first, payload, user, keep = data
        line = self.lines[name]
        self.last_activity = max(self.last_activity, self.now)
        line.writing = None
        if self.in_reset or not self.enable:
            return
        if line.discard:
            line.discard = False
            return
        reason, beat = check_packet(payload, user, self.session, keep)
        nwords = words(len(payload))
        line.settle(self.now)
        if name != 'R':
            over = self.overflow_beat(line, nwords, self.lines[name].used)
            slack = self.overflow_beat(line, nwords, line.used + line.recent_release(self.now))
            early = self.overflow_beat(line, nwords, line.used - line.release_soon(self.now))
            if (over is None) != (slack is None) or (over is None) != (early is None):
                self.hazard('overflow on %s at a release' % name)
            if over is not None and (reason is None or over < beat):
                reason, beat = OVERFLOW, over
        elif line.used + nwords > line.cap_words or len(line.descs) >= line.cap_desc:
            self.hazard('R buffer full')
        if reason is not None:
            self.bump_line(line, reason)
            self.irq_status |= IRQ_OVERFLOW if reason == OVERFLOW else IRQ_DROP
            return
        _, seq, count = struct.unpack('>QQH', payload[:HDR_BYTES])
        line.descs.append(Desc(seq, count, nwords, payload, self.now))
        line.used += nwords
        self.bump_line(line, 'PACKETS')

    def overflow_beat(self, line, nwords, used):
        if used + nwords > line.cap_words:
            if abs(used + nwords - line.cap_words) <= 4:
                self.hazard('overflow edge on %s' % line.name)
            return line.cap_words - used + 1
        if abs(used + nwords - line.cap_words) <= 4:
            self.hazard('overflow edge on %s' % line.name)
        if len(line.descs) >= line.cap_desc:
            return nwords
        return None

    # ARBITER

    def decide(self):
        while True:
            while self.decision():
                pass
            if not self.hold_guard():
                break

    def decision(self):
        lines = self.lines
        if not self.based:
            while lines['R'].descs:
                lines['R'].pop(self.now)
                self.bump_line(lines['R'], 'DUP')
            base = lines['A'].head() or lines['B'].head()
            if base is None:
                return False
            self.based = True
            self.next_seq = base.seq
            # Within one session a resync never moves N back
            if self.had_base and self.keep_floor:
                self.next_seq = max(base.seq, self.old_next)
            self.last_move = self.now
            if self.had_base and base.seq > self.old_next:
                self.lose(self.old_next, base.seq, skip=False)
            self.had_base = False
            self.keep_floor = False

        # A decision judges one head a line. A line whose head is a duplicate
        # offers its next head only at the next decision, so another line's
        # head that can be taken wins this one.
        popped = set()
        for name, line in lines.items():
            if line.descs and line.descs[0].end <= self.next_seq:
                line.pop(self.now)
                self.bump_line(line, 'DUP')
                popped.add(name)

        for name in LINES:
            head = lines[name].head()
            if name not in popped and head is not None and head.seq <= self.next_seq < head.end:
                # While the reader queue is full the design pops duplicates and
                # waits, so a line of higher priority can catch up and win
                if self.held_back():
                    return bool(popped)
                for higher in LINES[:LINES.index(name)]:
                    other = next((desc for desc in lines[higher].descs if desc.end > self.next_seq), None)
                    if higher in popped and other is not None and other.seq <= self.next_seq:
                        self.hazard('take on %s behind a duplicate on %s' % (name, higher))
                self.take(lines[name], head)
                return True
        if popped:
            return True

        ahead = [lines[n].head() for n in ('A', 'B') if lines[n].head() is not None]
        if ahead:
            self.gap_end = min(h.seq for h in ahead)
            if not self.gap_open:
                self.check_lag('gap')
                self.gap_open = True
                self.gap_confirmed = False
                self.gap_start = self.now
                self.load_wait()
            if len(ahead) == 2 and not self.gap_confirmed:
                self.confirm()
                return True
        return False

    def take(self, line, head):
        self.check_skew(line.name)
        # The reader frees a packet's words as the decoder walks it, a message a
        # cycle, and it reads no more than 4 words a cycle, which long messages
        # make the slower of the two
        walk = max(head.count, -(-head.words // READ_WORDS))
        self.decode_free = max(self.now + READ_LATENCY, self.decode_free) + walk
        self.finishes.append(self.decode_free)
        line.pop(self.now, self.decode_free)
        self.log_take(head, self.next_seq - head.seq)
        self.deliver(head, self.next_seq - head.seq)
        self.next_seq = head.end
        self.moved()

    # READER QUEUE
    # The stream is every message taken since reset, from its first delivered
    # one. A packet leaves the reader queue once the reader has read it, and by
    # then every message ending DECODE_WINDOW bytes before its end has been
    # walked, and all but EV_FIFO + 2 of their events have left in cycles with
    # i_ev_tready high.

    def log_take(self, head, first):
        if not self.take_log:
            self.stream_start = self.now
        for body in messages_of(head.payload)[first:]:
            self.stream_bytes += 2 + len(body)
            self.stream_ends.append(self.stream_bytes)
            books = self.stream_books[-1] if self.stream_books else 0
            self.stream_books.append(books + (decode(body)[0] == 'event'))
        self.take_log.append((self.now, self.stream_bytes, self.last_take, self.last_take > self.take_free))

    def held_back(self):
        return any(segment == self.segment and first <= self.now <= last for segment, first, last in self.holds)

    def ready_cycles(self, first, last):
        if self.ready is None:
            return max(0, last - first + 1)
        return sum(1 for cycle in range(first, last + 1) if self.ready(cycle))

    def surely_unread(self, end, left):
        index = bisect.bisect_right(self.stream_ends, end - DECODE_WINDOW)
        walked = self.stream_books[index - 1] if index else 0
        return walked - EV_FIFO - 2 > left

    # At a resync every take must be one the design has surely made, or one it
    # surely holds back behind a full queue, which then holds back every take
    # after it. With a fast consumer a take that found room in the model's
    # queue is made at once, and one that waited is made once the decoder has
    # walked the packet 4 before, within TAKE_LAG. With a slow consumer, whose
    # queue the model does not time, a take is surely made only after the
    # margin of the slow timers.
    def check_queue(self):
        if not self.take_log:
            return
        made = -1
        for index in range(len(self.take_log) - 1, -1, -1):
            taken, _, latest, queued = self.take_log[index]
            if self.exact_reads and (not queued or self.now >= latest + TAKE_LAG):
                made = index
                break
            if not self.exact_reads and self.now >= taken + self.margin:
                made = index
                break

        # The first take after those, unless it had no 4 before it
        first = max(made + 1, READER_QUEUE)
        if first >= len(self.take_log):
            return
        left = self.ready_cycles(self.stream_start, self.now + WRITE_SLACK)
        if self.surely_unread(self.take_log[first - READER_QUEUE][1], left):
            self.new_holds.append((self.segment, self.take_log[first][0], self.now))
        else:
            self.hazard('resync behind a full reader queue')

    def check_skew(self, name):
        # A copy arriving a few cycles later on a line of higher priority could
        # have won the decision in the design. A copy on a line of lower
        # priority loses whenever both are there, so it needs no margin.
        # The design takes one head a decision and holds a take while its
        # reader queue of 4 is full, so in a run of takes the margin starts
        # once the decoder has walked the packet taken 4 before.
        higher = LINES[:LINES.index(name)]
        self.take_free = max(self.now, self.take_free) + 2
        latest = max(self.take_free, self.finishes[0] if len(self.finishes) == READER_QUEUE else 0)
        self.last_take = latest
        hits = self.takeable_arrivals(self.now + 1, latest + 63, lines=higher)
        if hits:
            self.hazard('skew below 64 cycles against %s' % hits[0][0])

    def moved(self):
        if self.gap_open and self.deadline() is not None:
            low, _ = self.deadline_window()
            if low - self.now < self.margin:
                self.hazard('progress near a timer edge')
        self.last_move = self.now
        if not self.gap_open:
            return
        if self.next_seq >= self.gap_end:
            if self.gap_confirmed:
                self.bump('RECOVERED')
            self.close_gap()
            return
        self.retries_left = self.req_retries
        self.timer_start = self.timer_alt = self.now
        if self.gap_confirmed:
            self.load_timeout()
        else:
            self.load_wait()
        if self.gap_confirmed and self.req_active and self.next_seq >= self.req_end:
            self.send_request(retry=False)

    def confirm(self):
        self.gap_confirmed = True
        if self.recover:
            self.retries_left = self.req_retries
            self.send_request(retry=False)
        else:
            self.lose(self.next_seq, self.gap_end)

    # The model makes a run of takes at once, and the design one a decision at
    # the decoder's pace, so N reaches the gap later there and its timers start
    # later
    def check_lag(self, what):
        if self.last_take - self.now > TAKE_LAG:
            self.hazard('%s behind a run of takes' % what)

    def send_request(self, retry):
        self.check_lag('request')
        count = min(self.gap_end - self.next_seq, self.req_max)
        seq = self.next_seq
        self.req_active = True
        self.req_end = seq + count
        self.timer_start = self.now
        self.timer_alt = self.now if retry else self.last_move
        self.load_timeout()
        self.bump('REQUESTS')
        if retry:
            self.bump('RETRIES')
        self.requests.append((self.segment, seq, count, self.now))
        moved = self.now + REQ_LATENCY
        delay, payloads = self.server.request(self.req_index, seq, count)
        self.replay_plan([(moved + delay, payload, 0) for payload in payloads])
        self.req_index += 1

    # REPLAY LINE
    # Answers and unasked packets share line R as in the testbench's server:
    # whenever the line is free, the waiting packet with the earliest cycle is
    # sent, ties in the order they were queued. A new answer can go before
    # packets planned but not yet started, so those are planned again.
    def replay_plan(self, items):
        started = [item for item in self.r_plan if item[0] <= self.now]
        waiting = [item for item in self.r_plan if item[0] > self.now]
        for start, last, due, order, payload, user, token in waiting:
            self.r_cancelled.add(token)
            self.arrivals['R'].remove(self.arrival_record(last, payload))
        queue = [(due, order, payload, user) for _, _, due, order, payload, user, _ in waiting]
        for due, payload, user in items:
            queue.append((due, self.order, payload, user))
            self.order += 1
        queue.sort(key=lambda item: item[:2])
        free = max([item[1] + 1 for item in started] + [self.now + 1])
        self.r_plan = started
        while queue:
            ready = [item for item in queue if item[0] <= free]
            item = min(ready, key=lambda entry: entry[:2]) if ready else queue[0]
            queue.remove(item)
            due, order, payload, user = item
            start = max(free, due)
            last = start + self.server.beats(payload) - 1
            self.r_plan.append((start, last, due, order, payload, user, self.order))
            self.push(last, 'replay', (self.order, ('R', start, payload, user, None)))
            self.note_arrival('R', last, payload)
            free = last + 1

    def do_replay(self, data):
        token, packet = data
        if token in self.r_cancelled:
            self.r_cancelled.discard(token)
            return
        self.do_packet(packet)

    def lose(self, first, end, skip=True):
        self.check_lag('loss')
        count = end - first
        self.bump('GAPS_LOST')
        self.bump('MSGS_LOST', count)
        self.lost_first = first
        self.lost_count = min(CNT_MAX, count)
        self.irq_status |= IRQ_LOST
        if skip:
            self.skip()
        self.next_seq = end
        self.close_gap()
        self.last_move = self.now

    def hold_guard(self):
        if not self.gap_open:
            return False
        for name in ('A', 'B'):
            line = self.lines[name]
            line.settle(self.now)
            if line.held(self.now) > self.high_water or len(line.descs) > line.cap_desc * 3 // 4:
                self.check_timer_edge('hold guard', self.now - MAX_BEATS, self.now)
                self.check_guard_edge(line)
                if self.high_water_written is not None and self.now - self.high_water_written <= WRITE_SLACK:
                    self.hazard('hold guard at a HIGH_WATER write')
                window = self.deadline_window()
                if window is not None and window[0] - self.margin < self.now:
                    self.hazard('hold guard near a timer edge')
                self.lose(self.next_seq, self.gap_end)
                return True
        return False

    # The first beat at which the words held on A or B pass HIGH_WATER while a
    # packet is written
    def guard_deadline(self):
        if not self.gap_open:
            return None
        found = None
        for name in ('A', 'B'):
            line = self.lines[name]
            if line.writing is None:
                continue
            first, written, gone = line.writing
            crossing = first + self.high_water - line.held_stored()
            if self.now < crossing <= min(gone, first + written - 1):
                found = crossing if found is None else min(found, crossing)
        return found

    # The design counts the held words a few cycles after the write, so a
    # crossing in the last beats of a packet that is then dropped, taken or
    # popped may go unseen there
    def check_guard_edge(self, line):
        if line.partial(self.now) == 0 or line.held_stored() > self.high_water:
            return
        first, written, gone = line.writing
        ahead = line.writing_seq is not None and line.writing_seq > self.next_seq
        if min(gone, first + written - 1) - self.now < GUARD_EDGE and (line.writing_dropped or not ahead):
            self.hazard('hold guard in the last beats of a packet on %s' % line.name)

    # TIMERS
    # Each timer takes its register when it starts. A host write may land up
    # to WRITE_SLACK after the model applies it, and the design may start a
    # timer up to TAKE_LAG later behind a run of takes, so a write that changes
    # the register that close to a start may land on either side of it.

    def load_wait(self):
        self.wait_value = self.arb_wait
        self.wait_loaded = self.now
        self.check_timer_write(ARB_WAIT)

    def load_timeout(self):
        self.timeout_value = max(self.req_timeout, 1)  # a timeout of 0 acts as 1
        self.timeout_loaded = self.now
        self.check_timer_write(REQ_TIMEOUT)

    def check_timer_write(self, addr):
        written = self.timer_writes[addr]
        if written is not None and self.now - written <= WRITE_SLACK:
            self.hazard('%s written as its timer starts' % ('ARB_WAIT' if addr == ARB_WAIT else 'REQ_TIMEOUT'))

    def timer_written(self, addr, old, new):
        if old == new:
            return
        self.timer_writes[addr] = self.now
        if addr == ARB_WAIT and self.gap_open and not self.gap_confirmed:
            started = self.wait_loaded
        elif addr == REQ_TIMEOUT and self.gap_open and self.gap_confirmed and self.req_active:
            started = self.timeout_loaded
            old, new = max(old, 1), max(new, 1)
        else:
            return
        if old != new and self.now - started <= TAKE_LAG + EDGE:
            self.hazard('%s written as its timer starts' % ('ARB_WAIT' if addr == ARB_WAIT else 'REQ_TIMEOUT'))

    def deadline_window(self):
        # The model counts the wait and the timeout from the later of the last
        # move of N and the start of the step, and the design may count from
        # the move alone. Both ends are kept for the edge check.
        if not self.gap_open:
            return None
        if not self.gap_confirmed:
            low = min(self.gap_start, self.last_move)
            high = max(self.gap_start, self.last_move)
            return low + self.wait_value, high + self.wait_value
        if self.req_active:
            high = max(self.timer_start, self.last_move)
            return min(self.timer_alt, high) + self.timeout_value, high + self.timeout_value
        return None

    def deadline(self):
        window = self.deadline_window()
        return None if window is None else window[1]

    def fire_timer(self):
        low, high = self.deadline_window()
        if not self.gap_confirmed:
            self.check_timer_edge('ARB_WAIT', low, high)
            self.confirm()
        elif self.retries_left > 0:
            self.check_timer_edge('REQ_TIMEOUT', low, high)
            self.retries_left -= 1
            self.send_request(retry=True)
        else:
            self.check_timer_edge('REQ_TIMEOUT', low, high)
            self.lose(self.next_seq, self.gap_end)
        self.last_activity = max(self.last_activity, self.now)

    # An event carries the FEED of the cycle it entered the event FIFO, which
    # the model does not time. The events taken before a FEED change may carry
    # either value, back to those that the decoder has surely walked with a
    # fast consumer, or to the last change with a slow one, and the testbench
    # checks that the value changes once in the stream.
    def feed_changed(self, new):
        index = len(self.events) - 1
        while index >= 0 and self.events[index][0] == self.segment:
            if self.exact_reads and self.event_done[index] + TAKE_LAG + EDGE < self.now:
                break
            if index in self.tid_either:
                self.hazard('FEED written twice while events are in flight')
                break
            self.tid_either[index] = (self.feed, new)
            index -= 1
        self.feed_written = (self.now, self.feed)
        self.entered_after(index + 1, new)

    # An event enters the event FIFO only once all but EV_FIFO - 1 of the events
    # ahead of it have left, each in a cycle with i_ev_tready high, so the
    # later events of a long backlog surely take the new FEED. Three more are
    # allowed for an output stage and a cycle of slack.
    def entered_after(self, start, new):
        if start >= len(self.events):
            return
        stop = self.now + WRITE_SLACK
        if self.ready is None:
            left = stop - self.events[start][4]
        else:
            left = sum(1 for cycle in range(self.events[start][4], stop + 1) if self.ready(cycle))
        for index in range(start + left + EV_FIFO + 3, len(self.events)):
            segment, tdata, tuser, _, cycle = self.events[index]
            self.events[index] = (segment, tdata, tuser, new, cycle)
            del self.tid_either[index]

    # DECODER

    def start_sequence(self):
        if self.event_seq is None:
            self.event_seq = self.event_base

    def skip(self):
        self.start_sequence()
        self.event_seq = (self.event_seq + 1) & MASK64

    def deliver(self, desc, first):
        self.start_sequence()
        for body in messages_of(desc.payload)[first:]:
            decoded = decode(body)
            if decoded[0] == 'skipped':
                self.bump('SKIPPED')
            elif decoded[0] == 'unknown':
                self.bump('UNKNOWN')
            else:
                tdata, tuser, tid = event_beat(decoded, self.event_seq, self.feed)
                # The design's write may land after the model's take of a packet
                # that arrives just after it
                if self.feed_written is not None and self.now - self.feed_written[0] <= WRITE_SLACK:
                    self.tid_either[len(self.events)] = (self.feed_written[1], self.feed)
                self.events.append((self.segment, tdata, tuser, tid, self.now))
                self.event_done.append(self.decode_free)
                self.event_seq = (self.event_seq + 1) & MASK64
                self.bump('EVENTS')
        self.last_activity = max(self.last_activity, self.now)

    # REGISTER READS

    def read(self, addr):
        addr &= 0xFFC
        seq = self.event_base if self.event_seq is None else self.event_seq
        value = {
            ID: 0x514C4648,
            VERSION: 0x00010000,
            CTRL: (CTRL_ENABLE if self.enable else 0) | (CTRL_RECOVER if self.recover else 0),
            STATUS: int(self.based) | int(self.gap_open) << 1 | int(self.gap_open and self.gap_confirmed) << 2,
            SESSION_LO: self.session & CNT_MAX,
            SESSION_HI: self.session >> 32,
            FEED: self.feed,
            EVENT_BASE_LO: self.event_base & CNT_MAX,
            EVENT_BASE_HI: self.event_base >> 32,
            NEXT_SEQ_LO: self.next_seq & CNT_MAX,
            NEXT_SEQ_HI: self.next_seq >> 32 & CNT_MAX,
            EVENT_SEQ_LO: seq & CNT_MAX,
            EVENT_SEQ_HI: seq >> 32,
            ARB_WAIT: self.arb_wait,
            REQ_TIMEOUT: self.req_timeout,
            REQ_RETRIES: self.req_retries,
            REQ_MAX: self.req_max,
            HIGH_WATER: self.high_water,
            LOST_FIRST_LO: self.lost_first & CNT_MAX,
            LOST_FIRST_HI: self.lost_first >> 32,
            LOST_COUNT: self.lost_count,
            IRQ_STATUS: self.irq_status,
            IRQ_ENABLE: self.irq_enable,
        }
        if addr in value:
            return value[addr]
        for index, name in enumerate(LINES):
            base = LINE_CNT + 32 * index
            if base <= addr < base + 32:
                return self.lines[name].counts[LINE_COUNTERS[(addr - base) // 4]]
        if EVENTS <= addr <= RESYNCS:
            return self.counts[BLOCK_COUNTERS[(addr - EVENTS) // 4]]
        return 0

    @staticmethod
    def mapped(addr):
        addr &= 0xFFC
        return (addr <= FEED or EVENT_BASE_LO <= addr <= HIGH_WATER or LOST_FIRST_LO <= addr <= LOST_COUNT
                or addr in (IRQ_STATUS, IRQ_ENABLE) or LINE_CNT <= addr < LINE_CNT + 32 * len(LINES)
                or EVENTS <= addr <= RESYNCS)

    def irq(self):
        return bool(self.irq_status & self.irq_enable)

    def line_count(self, name, counter):
        return self.lines[name].counts[counter]
