#!/usr/bin/env python3

import argparse
import random

HDR_BYTES = 18
CHUNK_BYTES = 32
MAX_PKT_BYTES = 1472
# A full window of 8-byte messages (32) behind a full event FIFO (16) drains in
# about 50 cycles at one message a cycle, so 96 leaves margin for the pipeline.
HOLD_CYCLES = (96, 160)

ADD, MODIFY, DELETE, EXECUTE, CLEAR = 0x41, 0x55, 0x44, 0x45, 0x43
SYSTEM, TRADE, STATUS = 0x53, 0x50, 0x48
BOOK_BODY = {ADD: 22, MODIFY: 21, DELETE: 13, EXECUTE: 17, CLEAR: 6}
BOOK_TYPE = {ADD: 0, MODIFY: 1, DELETE: 2, EXECUTE: 3, CLEAR: 4}
SKIPPED_TYPES = (SYSTEM, TRADE, STATUS)


# MESSAGES
def book_body(rng, kind, extra):
    body = bytearray(rng.getrandbits(8) for _ in range(BOOK_BODY[kind] + extra))
    body[0] = kind
    return bytes(body)


def short_body(rng, kind):
    length = rng.randint(6, BOOK_BODY[kind] - 1)
    body = bytearray(rng.getrandbits(8) for _ in range(length))
    body[0] = kind
    return bytes(body)


def other_body(rng, kind, length):
    body = bytearray(rng.getrandbits(8) for _ in range(length))
    body[0] = kind
    return bytes(body)


def unknown_type(rng):
    while True:
        kind = rng.getrandbits(8)
        if kind not in BOOK_BODY and kind not in SKIPPED_TYPES:
            return kind


def random_body(rng, mix):
    roll = rng.random()
    if roll < mix["book"]:
        kind = rng.choice(list(BOOK_BODY))
        extra = rng.randint(1, 60) if rng.random() < mix["long"] else 0
        return book_body(rng, kind, extra)
    roll -= mix["book"]
    if roll < mix["skipped"]:
        length = rng.randint(6, 40) if rng.random() < 0.7 else rng.randint(41, 300)
        return other_body(rng, rng.choice(SKIPPED_TYPES), length)
    roll -= mix["skipped"]
    if roll < mix["unknown"]:
        length = rng.randint(6, 40) if rng.random() < 0.7 else rng.randint(41, 200)
        return other_body(rng, unknown_type(rng), length)
    kind = rng.choice([k for k in BOOK_BODY if k != CLEAR])
    return short_body(rng, kind)


def packet(rng, seq, bodies):
    data = bytearray(rng.getrandbits(8) for _ in range(8))
    data += seq.to_bytes(8, "big") + len(bodies).to_bytes(2, "big")
    for body in bodies:
        data += len(body).to_bytes(2, "big") + body
    assert len(data) <= MAX_PKT_BYTES
    return bytes(data)


def taken_by(start, end):
    """Byte that must be in the window for the walk to take the message.

    That is its last byte, or the first byte of the chunk after the one it
    starts in when it runs further. Every body here has 6 bytes or more.
    """
    return min(end - 1, (start // CHUNK_BYTES + 1) * CHUNK_BYTES)


def fill_packet(rng, seq, mix, max_msgs):
    bodies = []
    size = HDR_BYTES
    for _ in range(rng.randint(1, max_msgs)):
        body = random_body(rng, mix)
        if size + 2 + len(body) > MAX_PKT_BYTES:
            break
        bodies.append(body)
        size += 2 + len(body)
    if not bodies:
        bodies.append(book_body(rng, DELETE, 0))
    return packet(rng, seq, bodies), len(bodies)


# REFERENCE MODEL
class Model:
    def __init__(self, base, feed):
        self.seq = base
        self.feed = feed
        self.events = []
        self.skipped = 0
        self.unknown = 0

    def packet(self, data, first):
        """Walk a packet and give the start, end and event flag of every message."""
        count = int.from_bytes(data[16:18], "big")
        pos = HDR_BYTES
        walked = []
        for index in range(count):
            length = int.from_bytes(data[pos:pos + 2], "big")
            body = data[pos + 2:pos + 2 + length]
            made = index >= first and self.message(body)
            walked.append((pos, pos + 2 + length, made))
            pos += 2 + length
        assert pos == len(data)
        return walked

    def message(self, body):
        kind = body[0]
        if kind in SKIPPED_TYPES:
            self.skipped += 1
            return False
        if kind not in BOOK_BODY or len(body) < BOOK_BODY[kind]:
            self.unknown += 1
            return False

        def field(offset, size):
            return int.from_bytes(body[offset:offset + size], "big")

        order = 0 if kind == CLEAR else field(5, 8)
        price = field(14, 4) if kind == ADD else field(13, 4) if kind == MODIFY else 0
        qty = {ADD: 18, MODIFY: 17, EXECUTE: 13}.get(kind)
        qty = field(qty, 4) if qty is not None else 0
        side = body[13] & 1 if kind == ADD else 0
        tdata = order | price << 64 | qty << 96
        tuser = self.seq | field(1, 4) << 64 | side << 96 | BOOK_TYPE[kind] << 97
        self.events.append((tdata, tuser, self.feed))
        self.seq = (self.seq + 1) & (2**64 - 1)
        return True

    def skip(self, count):
        self.seq = (self.seq + count) & (2**64 - 1)


# STIMULUS
class Case:
    def __init__(self, path, rng, base, feed):
        self.out = open(path, "w")
        self.rng = rng
        self.model = Model(base, feed)
        self.next_seq = rng.getrandbits(40)
        self.covered = set()

    def knob(self, name, value):
        self.out.write(f"K {name} {value}\n")

    def base(self, value):
        self.out.write(f"E {value:016x}\n")

    def hold(self, expected):
        cycles = self.rng.randint(*HOLD_CYCLES)
        self.out.write(f"H {cycles} {expected}\n")

    def hold_in_packet(self, data, first, walked, before, offset):
        """Hold before the chunk at offset: events of the messages the walk can take."""
        in_packet = sum(made for start, end, made in walked if taken_by(start, end) < offset)
        self.hold(before + in_packet)

        # Coverage of the chunk just sent
        base = offset - CHUNK_BYTES
        for start, end, made in walked:
            if not made or end > offset or end <= base:
                continue
            if start >= base:
                self.covered.add(("start", start - base))
            self.covered.add(("end", end - base))
            if offset == CHUNK_BYTES:
                self.covered.add(("head", data[start + 2]))
        if offset == CHUNK_BYTES and walked[0][2] and walked[0][1] > offset:
            self.covered.add(("head_cross", data[walked[0][0] + 2]))
        if first > 0 and in_packet > 0:
            self.covered.add(("first",))

    def packet(self, data, first, holds=()):
        count = int.from_bytes(data[16:18], "big")
        before = len(self.model.events)
        walked = self.model.packet(data, first)
        for offset in range(0, len(data), CHUNK_BYTES):
            if offset // CHUNK_BYTES in holds and offset > 0:
                self.hold_in_packet(data, first, walked, before, offset)
            piece = data[offset:offset + CHUNK_BYTES]
            sop = int(offset == 0)
            eop = int(offset + CHUNK_BYTES >= len(data))
            value = int.from_bytes(piece, "little")
            self.out.write(f"C {sop} {eop} 0 {first if sop else 0} "
                           f"{count if sop else 0} {len(piece)} {value:064x}\n")

    def random_packet(self, mix, max_msgs=12, first_rate=0.3, hold_rate=0.0):
        data, count = fill_packet(self.rng, self.next_seq, mix, max_msgs)
        first = self.rng.randint(1, count - 1) if count > 1 and self.rng.random() < first_rate else 0
        self.next_seq += count
        chunks = (len(data) + CHUNK_BYTES - 1) // CHUNK_BYTES
        holds = set()
        if hold_rate > 0:
            holds = {index for index in range(1, chunks) if self.rng.random() < hold_rate}
        self.packet(data, first, holds)

    def skip(self, count=1):
        self.out.write(f"C 0 0 1 0 {count} 0 " + "0" * 64 + "\n")
        self.model.skip(count)

    def feed(self, value):
        self.model.feed = value
        self.out.write(f"F {value} {len(self.model.events)}\n")

    def feed_in_stall(self, value, depth):
        """Stall o_ev until the FIFO is full, then change FEED: only the next events carry it."""
        self.out.write(f"Z {value} {len(self.model.events)}\n")
        self.stall_mark = (len(self.model.events) + depth, value)

    def measure_begin(self, name):
        self.mark = len(self.model.events)
        self.out.write(f"M {self.mark} {name}\n")

    def measure_end(self):
        self.out.write(f"N {len(self.model.events)}\n")

    def close(self):
        if hasattr(self, "stall_mark"):
            mark, value = self.stall_mark
            events = self.model.events
            for index in range(mark, len(events)):
                events[index] = (events[index][0], events[index][1], value)
        for tdata, tuser, tid in self.model.events:
            self.out.write(f"V {tdata:032x} {tuser:025x} {tid}\n")
        m = self.model
        self.out.write(f"T {len(m.events)} {m.skipped} {m.unknown} {m.seq:016x}\n")
        self.out.close()


MIX = {"book": 0.7, "skipped": 0.12, "unknown": 0.08, "short": 0.10, "long": 0.15}
BOOK_ONLY = {"book": 1.0, "skipped": 0.0, "unknown": 0.0, "short": 0.0, "long": 0.0}


# CASES
def case_types(case, rng):
    case.knob("ready", 100)
    every = [book_body(rng, k, 0) for k in BOOK_BODY]
    every += [book_body(rng, k, rng.randint(1, 40)) for k in BOOK_BODY]
    every += [short_body(rng, k) for k in BOOK_BODY if k != CLEAR]
    every += [other_body(rng, k, BOOK_BODY[k] - 1) for k in BOOK_BODY if k != CLEAR]
    every += [other_body(rng, k, rng.choice([6, 20, 33, 120])) for k in SKIPPED_TYPES]
    every += [other_body(rng, unknown_type(rng), rng.choice([6, 31, 64])) for _ in range(4)]
    for body in every:
        case.packet(packet(rng, case.next_seq, [body]), 0)
        case.next_seq += 1
    case.packet(packet(rng, case.next_seq, every), 0)
    case.packet(packet(rng, case.next_seq, every), 7)
    case.packet(packet(rng, case.next_seq, every), len(every) - 1)


def case_random(case, rng, packets, skips):
    case.knob("ready", rng.choice([30, 60, 90]))
    case.knob("gap", rng.choice([0, 20, 50]))
    for _ in range(packets):
        if rng.random() < skips:
            for _ in range(rng.randint(1, 2)):
                case.skip()
        case.random_packet(MIX, max_msgs=rng.choice([4, 12, 40]))


def case_long(case, rng):
    case.knob("ready", 70)
    for _ in range(40):
        bodies = []
        size = HDR_BYTES
        for _ in range(rng.randint(1, 6)):
            if rng.random() < 0.5:
                body = other_body(rng, rng.choice(SKIPPED_TYPES + (unknown_type(rng),)),
                                  rng.randint(31, 400))
            else:
                body = book_body(rng, rng.choice(list(BOOK_BODY)), rng.randint(9, 200))
            if size + 2 + len(body) <= MAX_PKT_BYTES:
                bodies.append(body)
                size += 2 + len(body)
        first = rng.randint(0, len(bodies) - 1)
        case.packet(packet(rng, case.next_seq, bodies), first)
        case.next_seq += len(bodies)


def case_skips(case, rng):
    case.knob("ready", 50)
    case.skip()
    for _ in range(60):
        for _ in range(rng.choice([0, 0, 1, 3])):
            case.skip(rng.choice([1, 1, 2, 17, rng.randint(3, 2**16 - 1), 2**16 - 1]))
        case.random_packet(MIX, max_msgs=6)
    case.skip(2**16 - 1)


def case_stall(case, rng):
    case.knob("ready", 5)
    for _ in range(80):
        case.random_packet(BOOK_ONLY, max_msgs=30, first_rate=0.1)


def case_base_feed(case, rng):
    case.knob("ready", 80)
    for _ in range(3):
        case.base(rng.getrandbits(64))
    case.base(case.model.seq)
    for feed in (rng.randint(0, 3), rng.randint(0, 3), 3):
        case.feed(feed)
        for _ in range(15):
            case.random_packet(MIX, max_msgs=8)


def case_feed_stall(case, rng):
    case.knob("ready", 100)
    for _ in range(5):
        case.random_packet(BOOK_ONLY, max_msgs=4)
    case.feed_in_stall((case.model.feed + 1) % 4, 16)
    for _ in range(20):
        case.random_packet(MIX, max_msgs=6, first_rate=0.0)


def case_rate(case, rng):
    case.knob("ready", 100)
    case.random_packet(BOOK_ONLY, max_msgs=4)
    case.measure_begin("decode_rate")
    for _ in range(80):
        count = rng.choice([1, 2, 3, 4, 5, rng.randint(1, (MAX_PKT_BYTES - HDR_BYTES) // 8)])
        bodies = [book_body(rng, CLEAR, 0) for _ in range(count)]
        case.packet(packet(rng, case.next_seq, bodies), 0)
        case.next_seq += count
    case.measure_end()


def rate_burst(case, rng, name, kinds, packets=80):
    # Packets of one or two add messages take more chunks than messages, so the
    # reader and not the decoder would set the rate. Three or more always fit.
    case.knob("ready", 100)
    case.random_packet(BOOK_ONLY, max_msgs=4)
    case.measure_begin(name)
    for _ in range(packets):
        bodies = []
        size = HDR_BYTES
        limit = rng.choice([3, 4, 5, 6, 8, rng.randint(3, 60)])
        while len(bodies) < limit:
            body = book_body(rng, rng.choice(kinds), 0)
            if size + 2 + len(body) > MAX_PKT_BYTES:
                break
            bodies.append(body)
            size += 2 + len(body)
        case.packet(packet(rng, case.next_seq, bodies), 0)
        case.next_seq += len(bodies)
    case.measure_end()


def case_rate_add(case, rng):
    rate_burst(case, rng, "decode_rate_add", [ADD])


def case_rate_mix(case, rng):
    rate_burst(case, rng, "decode_rate_mix", list(BOOK_BODY))


def fitting_body(rng, length):
    """A body of exactly length bytes, a book message when a layout fits."""
    kinds = [kind for kind in BOOK_BODY if BOOK_BODY[kind] <= length]
    if kinds and rng.random() < 0.8:
        kind = rng.choice(kinds)
        return book_body(rng, kind, length - BOOK_BODY[kind])
    kind = rng.choice(SKIPPED_TYPES + (unknown_type(rng),))
    return other_body(rng, kind, length)


def placed_packet(rng):
    """Book messages placed so that whole ones start at chosen offsets of a chunk.

    The first message starts at byte 18 of the head chunk, where only a
    clear-book of at most 14 bytes ends. Each later step crosses into a chunk,
    ends at offset 0 to 24 of it and packs whole messages behind, sometimes up
    to byte 32 exactly. Holds are placed after the head chunk and after most
    packed chunks.
    """
    bodies = []
    pos = HDR_BYTES
    holds = {1}

    def add(body):
        nonlocal pos
        bodies.append(body)
        pos += 2 + len(body)

    # HEAD CHUNK
    if rng.random() < 0.5:
        add(book_body(rng, CLEAR, 0 if rng.random() < 0.6 else rng.randint(1, 6)))
    else:
        kind = rng.choice([ADD, MODIFY, DELETE, EXECUTE])
        add(book_body(rng, kind, 0 if rng.random() < 0.7 else rng.randint(1, 20)))

    # PACKED CHUNKS
    for _ in range(rng.randint(1, 6)):
        if pos > MAX_PKT_BYTES - 5 * CHUNK_BYTES:
            break
        target = (pos // CHUNK_BYTES + 1) * CHUNK_BYTES + rng.randint(0, 24)
        while target - pos < 8:
            target += CHUNK_BYTES
        if rng.random() < 0.2:
            target += CHUNK_BYTES * rng.randint(1, 2)
        add(fitting_body(rng, target - pos - 2))
        end = (pos // CHUNK_BYTES + 1) * CHUNK_BYTES
        while end - pos >= 8:
            if rng.random() < 0.25:
                add(fitting_body(rng, end - pos - 2))
                break
            kind = rng.choice(list(BOOK_BODY))
            body = book_body(rng, kind, 0 if rng.random() < 0.8 else rng.randint(1, 6))
            if 2 + len(body) > end - pos:
                break
            add(body)
        if rng.random() < 0.8:
            holds.add(end // CHUNK_BYTES)

    # TAIL
    extra = 0 if rng.random() < 0.7 else rng.randint(1, 40)
    add(book_body(rng, rng.choice(list(BOOK_BODY)), extra))
    return bodies, holds


def case_hold(case, rng):
    case.knob("ready", 80)
    for index in range(300):
        if index > 0 and rng.random() < 0.2:
            case.hold(len(case.model.events))
            case.covered.add(("last",))
        if rng.random() < 0.15:
            if rng.random() < 0.5:
                case.hold(len(case.model.events))
                case.covered.add(("skip",))
            for _ in range(rng.randint(1, 2)):
                case.skip(rng.choice([1, 1, 3, rng.randint(1, 2**16 - 1)]))
        if rng.random() < 0.5:
            bodies, holds = placed_packet(rng)
            first = rng.randint(1, len(bodies) - 1) if rng.random() < 0.25 else 0
            case.packet(packet(rng, case.next_seq, bodies), first, holds)
            case.next_seq += len(bodies)
        else:
            case.random_packet(MIX, max_msgs=rng.choice([4, 12, 40]), hold_rate=0.3)

    # The stimulus must reach every spot that the rule is about
    wanted = {("start", offset) for offset in range(5, 25)}
    wanted |= {("end", CHUNK_BYTES), ("head", CLEAR), ("first",), ("last",), ("skip",)}
    wanted |= {("head_cross", kind) for kind in (ADD, MODIFY, DELETE, EXECUTE)}
    missing = sorted(wanted - case.covered)
    if missing:
        raise SystemExit(f"hold case misses {missing}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("seed", type=int)
    parser.add_argument("out")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    base = rng.getrandbits(64) if args.case != "types" else 1
    case = Case(args.out, rng, base, rng.randint(0, 3))
    case.base(base)
    case.feed(case.model.feed)
    name = args.case
    if name == "types":
        case_types(case, rng)
    elif name == "random":
        case_random(case, rng, 300, 0.1)
    elif name == "long":
        case_long(case, rng)
    elif name == "skips":
        case_skips(case, rng)
    elif name == "stall":
        case_stall(case, rng)
    elif name == "base_feed":
        case_base_feed(case, rng)
    elif name == "feed_stall":
        case_feed_stall(case, rng)
    elif name == "rate":
        case_rate(case, rng)
    elif name == "rate_add":
        case_rate_add(case, rng)
    elif name == "rate_mix":
        case_rate_mix(case, rng)
    elif name == "hold":
        case_hold(case, rng)
    else:
        raise SystemExit(f"unknown case {name}")
    case.close()


if __name__ == "__main__":
    main()
