#!/usr/bin/env python3

import argparse
import random

HDR_BYTES = 18
MAX_PKT_BYTES = 1472
LINE_A, LINE_B, LINE_R = 0, 1, 2


class Case:
    def __init__(self, path, rng):
        self.rng = rng
        self.records = []
        self.expect = {}
        self.seq = rng.getrandbits(48) + 1000
        self.time = [20, 20]  # next free cycle of A and B
        self.last = 0

    def knob(self, name, value):
        self.records.append(f"K {name} {value}")

    def config(self, cycle, name, value):
        self.records.append(f"C {cycle} {name} {value}")

    def server(self, index, mode, delay, count=0):
        self.records.append(f"S {index} {mode} {delay} {count}")

    def flush(self, cycle, session_write=False):
        self.records.append(f"H {cycle} {int(session_write)}")

    def request(self, first, count):
        self.records.append(f"Q {first} {count}")

    def loss(self, first, count):
        self.records.append(f"L {first} {count}")

    def arrive(self, line, cycle, seq, count, length):
        self.records.append(f"P {line} {cycle} {seq} {count} {length}")
        self.last = max(self.last, cycle)

    # FEED
    def packet_length(self, count, small):
        length = HDR_BYTES
        for _ in range(count):
            length += 8 if small else self.rng.choice([8, 15, 19, 24, 24, 40])
        return min(length, MAX_PKT_BYTES)

    def send(self, count=None, lose=(False, False), skew=0, idle=(0, 6), small=False):
        """One packet on A and B. skew is B's delay behind A in cycles, negative if B leads."""
        if count is None:
            count = self.rng.choice([0] + [1, 2, 3, 4, 6, 8] * 3)
        length = self.packet_length(count, small)
        beats = (length + 7) // 8
        start = max(self.time[0], self.time[1] - skew)
        start += self.rng.randint(*idle)
        self.time[0] = start + beats
        self.time[1] = start + skew + beats
        if count:
            self.records.append(f"O {self.seq} {count} {length}")
        for line, cycle in ((LINE_A, start + beats), (LINE_B, start + skew + beats)):
            if not lose[line]:
                self.arrive(line, cycle, self.seq, count, length)
        seq = self.seq
        self.seq += count
        return seq

    def pause(self, cycles):
        self.time = [t + cycles for t in self.time]

    def close(self, end_margin=3000):
        self.records.append(f"F {self.seq}")
        for name, value in self.expect.items():
            self.records.append(f"X {name} {value}")
        self.records.append(f"E {self.last + end_margin}")
        return "\n".join(self.records) + "\n"


def settings(case, arb_wait, timeout, retries, req_max, high_water=0x1800, recover=1):
    for name, value in (("arb_wait", arb_wait), ("req_timeout", timeout),
                        ("req_retries", retries), ("req_max", req_max),
                        ("high_water", high_water), ("recover", recover)):
        case.config(0, name, value)


# DIRECTED CASES
def case_fh1(case, rng):
    """A retried request answered twice: the late first answer and the retry's answer."""
    settings(case, 400, 1000, 3, 64)
    case.knob("exact", 1)
    for _ in range(20):
        case.send()
    first = case.send(count=5, lose=(True, True))
    case.send(count=3, lose=(True, True))
    for _ in range(30):
        case.send()
    case.server(0, "full", 1500)
    case.server(1, "full", 800)
    case.request(first, 8)
    case.request(first, 8)
    case.expect.update(lost_msgs=0, retries=1, recovered=1)
    case.knob("take_ready", 60)


def case_fh1_twice(case, rng):
    """A request answered twice at once, with the reader queue stalling."""
    settings(case, 300, 4000, 2, 16)
    case.knob("exact", 1)
    case.knob("take_ready", 30)
    for _ in range(10):
        case.send()
    first = case.send(count=6, lose=(True, True))
    for _ in range(20):
        case.send()
    case.server(0, "twice", 30)
    case.request(first, 6)
    case.expect.update(lost_msgs=0, retries=0, recovered=1)


def case_fh2(case, rng):
    """Resync while a confirmed gap waits for a request in flight."""
    settings(case, 200, 3000, 2, 32)
    case.knob("exact", 1)
    for _ in range(15):
        case.send()
    first = case.send(count=4, lose=(True, True))
    for _ in range(10):
        case.send()
    case.server(0, "full", 900)
    case.request(first, 4)
    flush_at = max(case.time) + 200
    case.flush(flush_at)
    case.time = [flush_at + 100, flush_at + 100]
    old_n = first
    case.seq = first + 250
    for _ in range(20):
        case.send()
    case.loss(old_n, 250)
    case.expect.update(retries=0, resync_losses=1)


def case_fh2_plain(case, rng):
    """Resync on a quiet feed, the new baseline 250 messages on, then one at the old N."""
    settings(case, 200, 3000, 2, 32)
    case.knob("exact", 1)
    for _ in range(20):
        case.send()
    flush_at = max(case.time) + 100
    case.flush(flush_at)
    case.time = [flush_at + 100, flush_at + 100]
    old_n = case.seq
    case.seq += 250
    for _ in range(20):
        case.send()
    case.loss(old_n, 250)
    flush_at = max(case.time) + 100
    case.flush(flush_at)
    case.time = [flush_at + 100, flush_at + 100]
    for _ in range(10):
        case.send()
    case.expect.update(retries=0, lost_msgs=250, resync_losses=1)


def case_fh4_words(case, rng):
    """Hold guard on words: a silent server, the lines fill beyond HIGH_WATER."""
    settings(case, 200, 200000, 3, 64, high_water=400)
    case.knob("exact", 1)
    for _ in range(10):
        case.send()
    first = case.send(count=3, lose=(True, True))
    gap_end = case.seq
    for _ in range(120):
        case.send(count=rng.choice([4, 6, 8]))
    case.server(0, "none", 0)
    case.request(first, 3)
    case.loss(first, gap_end - first)
    case.expect.update(retries=0, lost_msgs=3, guard=1)


def case_fh4_desc(case, rng):
    """Hold guard on descriptors: small packets fill three quarters of the FIFO first."""
    settings(case, 200, 200000, 3, 64, high_water=0xFFFF)
    case.knob("exact", 1)
    for _ in range(10):
        case.send()
    first = case.send(count=2, lose=(True, True))
    gap_end = case.seq
    for _ in range(1700):
        case.send(count=1, small=True, idle=(0, 0))
    case.server(0, "none", 0)
    case.request(first, 2)
    case.loss(first, gap_end - first)
    case.expect.update(retries=0, lost_msgs=2, guard=1)


def case_fh4_stall(case, rng):
    """A long reader stall with no gap: held words pass HIGH_WATER and nothing is lost."""
    settings(case, 200, 2000, 3, 64, high_water=200)
    case.knob("exact", 1)
    case.config(100, "take_ready", 0)
    for _ in range(150):
        case.send(count=rng.choice([4, 6, 8]))
    case.config(case.time[0] + 10, "take_ready", 100)
    case.expect.update(lost_msgs=0, retries=0, requests=0)


def case_fh5(case, rng):
    """A 1,000-message gap with REQ_MAX 256 and a server that answers at once."""
    settings(case, 300, 3000, 3, 256)
    case.knob("exact", 1)
    case.knob("replay_msgs", 16)
    for _ in range(10):
        case.send()
    first = case.seq
    while case.seq - first < 1000:
        case.send(count=min(8, 1000 - (case.seq - first)), lose=(True, True))
    for _ in range(20):
        case.send()
    for index, offset in enumerate(range(0, 1000, 256)):
        case.server(index, "full", 5)
        case.request(first + offset, min(256, 1000 - offset))
    case.expect.update(lost_msgs=0, retries=0, recovered=1)


def case_single_line(case, rng):
    """Packets lost on one line only, with skew well inside ARB_WAIT: no gap is confirmed."""
    settings(case, 2000, 5000, 2, 64)
    case.knob("exact", 1)
    for _ in range(300):
        lose = rng.choice([(False, False)] * 6 + [(True, False), (False, True)])
        case.send(lose=lose, skew=rng.choice([-40, 0, 30, 120]))
    case.expect.update(lost_msgs=0, requests=0)


def case_no_recover(case, rng):
    """CTRL.RECOVER clear: a gap on both lines is lost at its confirmation, one line at ARB_WAIT."""
    settings(case, 500, 3000, 2, 64, recover=0)
    case.knob("exact", 1)
    for _ in range(10):
        case.send()
    first = case.send(count=4, lose=(True, True))
    for _ in range(30):
        case.send()
    case.loss(first, 4)
    case.pause(200)
    for _ in range(3):
        case.send()
    first = case.send(count=5, lose=(True, False), skew=1500)
    for _ in range(3):
        case.send(skew=1500)
    case.loss(first, 5)
    case.pause(2000)
    for _ in range(5):
        case.send()
    case.expect.update(requests=0)


def case_retries_out(case, rng):
    """A silent server: every retry is used and the gap is lost at the last timeout."""
    settings(case, 200, 600, 2, 64)
    case.knob("exact", 1)
    for _ in range(10):
        case.send()
    first = case.send(count=6, lose=(True, True))
    for _ in range(20):
        case.send()
    for index in range(3):
        case.server(index, "none", 0)
        case.request(first, 6)
    case.loss(first, 6)
    case.expect.update(retries=2, lost_msgs=6)


def case_partial(case, rng):
    """A server that answers part of each request: progress restarts the timer and the budget."""
    settings(case, 200, 800, 1, 40)
    case.knob("exact", 1)
    case.knob("replay_msgs", 4)
    for _ in range(10):
        case.send()
    first = case.seq
    while case.seq - first < 60:
        case.send(count=6, lose=(True, True))
    for _ in range(20):
        case.send()
    case.server(0, "part", 10, 12)
    case.server(1, "part", 10, 12)
    case.server(2, "full", 10)
    case.server(3, "full", 10)
    case.request(first, 40)
    case.request(first + 12, 40)
    case.request(first + 24, 36)
    case.expect.update(lost_msgs=0, retries=2, recovered=1)


def case_straddle(case, rng):
    """A retry answered with the original packets, the first of which straddles N."""
    settings(case, 200, 900, 2, 64)
    case.knob("exact", 1)
    case.knob("replay_msgs", 4)
    for _ in range(10):
        case.send()
    first = case.seq
    for _ in range(3):
        case.send(count=6, lose=(True, True))
    for _ in range(20):
        case.send()
    case.server(0, "part", 10, 9)
    case.server(1, "orig", 10)
    case.request(first, 18)
    case.request(first + 9, 9)
    case.expect.update(lost_msgs=0, retries=1, recovered=1)


def case_late_race(case, rng):
    """RECOVER clear and B's copy arriving around ARB_WAIT: the loss and the late take race."""
    arb_wait = 400
    settings(case, arb_wait, 3000, 2, 64, recover=0)
    case.knob("exact", 0)
    for _ in range(5):
        case.send()
    for _ in range(40):
        skew = arb_wait + rng.randint(0, 30)
        case.send(count=rng.randint(1, 6), lose=(True, False), skew=skew)
        for _ in range(3):
            case.send(skew=skew)
        case.pause(2 * arb_wait)
        case.time = [max(case.time)] * 2
        for _ in range(2):
            case.send()


def case_queue_full(case, rng):
    """A head that can be taken waits on a full reader queue while A holds a head ahead."""
    settings(case, 300, 3000, 2, 64)
    case.knob("exact", 1)
    for _ in range(10):
        case.send()
    case.send(count=4, lose=(True, False), skew=60)
    stall = case.time[0] + 20
    case.config(stall, "take_ready", 0)
    case.config(stall + 1500, "take_ready", 100)
    for _ in range(10):
        case.send(skew=60)
    case.expect.update(lost_msgs=0, requests=0)


def case_skips_stalled(case, rng):
    """The reader queue stalls while 20 resyncs with a baseline and 20 losses queue their skips."""
    settings(case, 300, 3000, 2, 64, recover=0)
    case.knob("exact", 1)
    for _ in range(10):
        case.send()
    stall = max(case.time) + 20
    case.config(stall, "take_ready", 0)
    case.time = [stall + 20, stall + 20]
    for _ in range(20):
        flush_at = max(case.time) + 60
        case.flush(flush_at)
        case.time = [flush_at + 40, flush_at + 40]
        case.send(count=0)
    for _ in range(20):
        case.loss(case.seq, 1)
        case.seq += 1
        case.send(count=0)
        case.pause(60)
    case.config(max(case.time) + 200, "take_ready", 100)
    case.pause(400)
    for _ in range(10):
        case.send()
    case.expect.update(lost_msgs=20, requests=0)


def case_gap_end(case, rng):
    """G is taken afresh: a lower head ahead arrives on B after the gap opened on A."""
    settings(case, 600, 3000, 2, 64)
    case.knob("exact", 1)
    for _ in range(10):
        case.send()
    first = case.send(count=3, lose=(True, True), skew=80)
    case.send(count=3, lose=(True, True), skew=80)
    case.send(count=3, lose=(True, False), skew=80)
    for _ in range(10):
        case.send(skew=80)
    case.request(first, 6)
    case.expect.update(lost_msgs=0, retries=0, recovered=1)


def case_chunks(case, rng):
    """REQ_MAX 1: a 5-message gap is fetched one message a request."""
    settings(case, 300, 3000, 2, 1)
    case.knob("exact", 1)
    for _ in range(10):
        case.send()
    first = case.send(count=5, lose=(True, True))
    for _ in range(10):
        case.send()
    for index in range(5):
        case.server(index, "full", 5)
        case.request(first + index, 1)
    case.expect.update(lost_msgs=0, retries=0, recovered=1)


def case_fh4_line_b(case, rng):
    """Hold guard on line B alone: A falls silent after the gap and B fills."""
    settings(case, 300, 200000, 3, 64, high_water=300)
    case.knob("exact", 1)
    for _ in range(10):
        case.send()
    first = case.send(count=3, lose=(True, True))
    gap_end = case.seq
    for _ in range(80):
        case.send(count=rng.choice([4, 6, 8]), lose=(True, False))
    case.pause(400)
    for _ in range(10):
        case.send()
    case.server(0, "none", 0)
    case.request(first, 3)
    case.loss(first, gap_end - first)
    case.expect.update(retries=0, lost_msgs=3, guard=1)


def case_wait_restart(case, rng):
    """N moves during an unconfirmed one-line gap, so ARB_WAIT starts again."""
    settings(case, 300, 3000, 2, 64, recover=0)
    case.knob("exact", 1)
    for _ in range(10):
        case.send()
    case.send(count=3, lose=(True, False), skew=100)
    second = case.send(count=4, lose=(True, True), skew=100)
    for _ in range(20):
        case.send(lose=(False, True), skew=100)
    case.pause(1500)
    for _ in range(5):
        case.send()
    case.loss(second, 4)
    case.expect.update(requests=0, lost_msgs=4)


def case_no_retry(case, rng):
    """REQ_RETRIES 0 and a silent server: the first timeout declares the loss."""
    settings(case, 200, 700, 0, 64)
    case.knob("exact", 1)
    for _ in range(10):
        case.send()
    first = case.send(count=2, lose=(True, True))
    for _ in range(10):
        case.send()
    case.server(0, "none", 0)
    case.request(first, 2)
    case.loss(first, 2)
    case.expect.update(retries=0, lost_msgs=2)


# PROTOCOL MODEL FINDINGS
def case_m1_pending_loss(case, rng):
    """RECOVER clear: the loss at confirmation meets A's late copy of N and waits for it."""
    arb_wait = 200
    settings(case, arb_wait, 3000, 2, 64, recover=0)
    case.knob("exact", 0)
    for _ in range(10):
        case.send()
    # A's copy of N lands one cycle later each round, so some round puts its take
    # in the cycles where the loss is raised
    rounds = range(-4, 28)
    for offset in rounds:
        seq = case.seq
        start = max(case.time) + 50
        case.arrive(LINE_A, start, seq, 0, HDR_BYTES)
        case.arrive(LINE_B, start, seq + 2, 1, case.packet_length(1, True))
        case.arrive(LINE_A, start + arb_wait + offset, seq, 1, case.packet_length(1, True))
        case.seq = seq + 3
        case.time = [start + 3 * arb_wait] * 2
        for _ in range(2):
            case.send()
    case.expect.update(requests=0, gaps_lost=len(rounds), lose_takes_min=1)


def case_m2_resync_floor(case, rng):
    """After CTRL.RESYNC B's lagging copies are duplicates. After SESSION_HI the head sets the baseline."""
    settings(case, 2000, 6000, 2, 64)
    case.knob("exact", 1)
    for _ in range(10):
        case.send()

    # CTRL.RESYNC with B lagging by 400 cycles
    first = case.seq
    lagging = [case.send(count=count, lose=(False, True)) for count in (2, 1, 3)]
    flush_at = max(case.time) + 100
    case.flush(flush_at)
    start = flush_at + 100
    for seq, count in zip(lagging, (2, 1, 3)):
        if seq != first:
            start += 40
            case.arrive(LINE_B, start, seq, count, case.packet_length(count, True))
    case.time = [start + 300] * 2
    for _ in range(10):
        case.send()

    # SESSION_HI: a head below the old N starts the new sequence space
    flush_at = max(case.time) + 100
    case.flush(flush_at, session_write=True)
    case.seq -= 40
    case.time = [flush_at + 400, flush_at + 100]
    for _ in range(10):
        case.send(skew=-300)

    # CTRL.RESYNC then SESSION_HI before any head: the floor is gone
    flush_at = max(case.time) + 100
    case.flush(flush_at)
    case.flush(flush_at + 50, session_write=True)
    case.seq -= 20
    case.time = [flush_at + 200, flush_at + 200]
    for _ in range(10):
        case.send()
    case.expect.update(requests=0, lost_msgs=0, gaps_lost=0, resync_losses=0)


def case_m3_empty_loss(case, rng):
    """B's heartbeat at N + 1 opens a gap that A's late copy of N closes as the loss is raised."""
    arb_wait = 200
    settings(case, arb_wait, 3000, 2, 64, recover=0)
    case.knob("exact", 0)
    for _ in range(10):
        case.send()
    rounds = range(-4, 28)
    for offset in rounds:
        seq = case.seq
        start = max(case.time) + 50
        case.arrive(LINE_B, start, seq + 1, 0, HDR_BYTES)
        case.arrive(LINE_A, start + arb_wait + offset, seq, 1, case.packet_length(1, True))
        case.seq = seq + 1
        case.time = [start + 3 * arb_wait] * 2
        for _ in range(2):
            case.send()
    case.expect.update(requests=0, lose_takes_min=1)


# RANDOM CASES
def case_random(case, rng, exact):
    arb_wait = rng.choice([300, 600, 1000])
    timeout = rng.choice([2000, 4000])
    retries = rng.choice([1, 2, 3])
    settings(case, arb_wait, timeout, retries, rng.choice([8, 32, 256]))
    case.knob("exact", int(exact))
    case.knob("take_ready", rng.choice([40, 80, 100]))
    case.knob("drain", rng.choice([30, 60, 100]))
    case.knob("replay_msgs", rng.choice([4, 8]))
    if not exact:
        case.config(0, "req_ready", rng.choice([50, 100]))
    near = 0 if exact else 1
    lost_all = True
    for index in range(60):
        mode = rng.choice(["full"] * 6 + ["part", "twice", "none", "orig"])
        delay = rng.randint(5, timeout // 4)
        if near:
            delay = rng.choice([delay, timeout + rng.randint(-30, 30)])
        if mode != "full":
            lost_all = False
        case.server(index, mode, delay, rng.randint(1, 6))
    skew = rng.choice([0, 20, -20, 100]) if exact else rng.choice([arb_wait - 5, arb_wait + 5, 50])
    for block in range(rng.randint(3, 5)):
        for _ in range(rng.randint(30, 80)):
            roll = rng.random()
            lose = (False, False)
            if roll < 0.05:
                lose = (True, True)
            elif roll < 0.12:
                lose = (True, False)
            elif roll < 0.19:
                lose = (False, True)
            case.send(lose=lose, skew=skew)
        for _ in range(5):
            case.send(skew=skew)
        if rng.random() < 0.4:
            flush_at = max(case.time) + rng.randint(100, 400)
            case.flush(flush_at)
            case.time = [flush_at + 100, flush_at + 100]
            case.seq += rng.choice([0, 1, 40, 250])
        else:
            case.pause(rng.randint(0, 3 * timeout))
    for _ in range(10):
        case.send(skew=skew)
    if exact and lost_all:
        case.expect.update(lost_msgs=0)


CASES = {
    "fh1": case_fh1,
    "fh1_twice": case_fh1_twice,
    "fh2": case_fh2,
    "fh2_plain": case_fh2_plain,
    "fh4_words": case_fh4_words,
    "fh4_desc": case_fh4_desc,
    "fh4_stall": case_fh4_stall,
    "fh5": case_fh5,
    "straddle": case_straddle,
    "queue_full": case_queue_full,
    "skips_stalled": case_skips_stalled,
    "gap_end": case_gap_end,
    "chunks": case_chunks,
    "wait_restart": case_wait_restart,
    "no_retry": case_no_retry,
    "fh4_line_b": case_fh4_line_b,
    "late_race": case_late_race,
    "single_line": case_single_line,
    "no_recover": case_no_recover,
    "retries_out": case_retries_out,
    "partial": case_partial,
    "m1_pending_loss": case_m1_pending_loss,
    "m2_resync_floor": case_m2_resync_floor,
    "m3_empty_loss": case_m3_empty_loss,
    "random": lambda case, rng: case_random(case, rng, True),
    "random_loose": lambda case, rng: case_random(case, rng, False),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("seed", type=int)
    parser.add_argument("out")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    case = Case(args.out, rng)
    if args.case not in CASES:
        raise SystemExit(f"unknown case {args.case}")
    CASES[args.case](case, rng)
    margin = 40000 if args.case.startswith("random") else 3000
    with open(args.out, "w") as out:
        out.write(case.close(margin))


if __name__ == "__main__":
    main()
