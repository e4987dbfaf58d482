import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, '..', 'model'))

# The model is written at full size and sizes its buffers from these two names when
# a FeedHandler is made, so they are set to the reduced build first.
import fh_model  # noqa: E402

fh_model.LINE_WORDS = 512
fh_model.REPLAY_WORDS = 512

import collections  # noqa: E402

import fh_wire as w  # noqa: E402
import gen_fh_cases as fh_cases  # noqa: E402

HIGH_WATER = 0x180  # reduced reset value
SEED = 171
DROP_REASONS = (fh_model.FRAME, fh_model.RUNT, fh_model.OVERSIZE, fh_model.SESSION, fh_model.MALFORMED,
                fh_model.OVERFLOW)


# MODEL TALLIES
# The log says what each case makes happen in the reduced model, so a case list
# can be judged by what it runs. The model's own counters clear at a reset, so
# these are kept beside them and cleared per case.
TALLY = collections.Counter()


def tallied(method, count):
    def wrapper(self, *args, **kwargs):
        count(self, *args, **kwargs)
        return method(self, *args, **kwargs)
    return wrapper


def count_line(self, line, name):
    if name in DROP_REASONS or (name == 'DUP' and line.name == 'R'):
        TALLY['%s %s' % (line.name, name)] += 1


def count_block(self, name, amount=1):
    if name in ('RETRIES', 'GAPS_LOST'):
        TALLY[name] += 1


def count_resync(self, new_session):
    # The set-up's own ENABLE write is not a resync under traffic
    if self.enable:
        TALLY['RESYNCS'] += 1


def count_hold(self):
    if self.gap_open:
        for name in ('A', 'B'):
            line = self.lines[name]
            line.settle(self.now)
            if line.held(self.now) > self.high_water:
                TALLY['hold on words'] += 1
                return
            if len(line.descs) > line.cap_desc * 3 // 4:
                TALLY['hold on descriptors'] += 1
                return


def count_reset(self, length):
    TALLY['resets'] += 1


Model = fh_model.FeedHandler
Model.bump_line = tallied(Model.bump_line, count_line)
Model.bump = tallied(Model.bump, count_block)
Model.resync = tallied(Model.resync, count_resync)
Model.hold_guard = tallied(Model.hold_guard, count_hold)
Model.do_reset = tallied(Model.do_reset, count_reset)


def tallies():
    names = ['%s %s' % (line, reason) for line in 'ABR' for reason in DROP_REASONS + ('DUP',)]
    names += ['RESYNCS', 'resets', 'RETRIES', 'GAPS_LOST', 'hold on words', 'hold on descriptors']
    return ', '.join('%s %d' % (name, TALLY[name]) for name in names if TALLY[name]) or 'none'


# FOUR-STATE CASE
# Short enough for the netlist in Icarus: A and B at skew 0 with losses on one
# line at a time, a frame flag, skipped and unknown types and a consumer that
# backpressures. Two packets lost on both lines are fetched from the server.
def xcheck_basic():
    c = fh_cases.Case('xcheck_basic', SEED, ev_ready=80)
    cycle = c.setup(high_water=HIGH_WATER, arb_wait=600)
    packets = [c.feed.packet(c.rng.randrange(1, 8), odd=0.2) for _ in range(36)]
    swap_b = {20: (packets[20], 1)}
    c.dual(packets, cycle, spacing=60, lose_a={5, 6, 16, 17, 27}, lose_b={12, 16, 17, 30}, swap_b=swap_b)
    return c


# A second short case for the drops and a resync: RUNT, OVERSIZE, SESSION and
# MALFORMED (count, length, walk and TKEEP) on A and B with the other line
# covering each, faulty unasked packets on R, then a CTRL.RESYNC that loses the
# range up to the new baseline.
def xcheck_drops():
    c = fh_cases.Case('xcheck_drops', SEED + 1)
    cycle = c.setup(high_water=HIGH_WATER, arb_wait=600)
    packets = [c.feed.packet(c.rng.randrange(1, 6)) for _ in range(24)]
    swap_a = {3: (fh_cases.runt(packets[3], 17), 0), 7: (fh_cases.bad_session(packets[7]), 0),
              11: (fh_cases.bad_count(packets[11]), 0), 15: (fh_cases.underrun(packets[15]), 0)}
    # The oversize copy holds B for 185 beats, and a line of lower priority may lag
    swap_b = {5: (fh_cases.bad_length(packets[5], 2), 0), 9: (fh_cases.overrun(packets[9]), 0),
              13: (fh_cases.runt(packets[13], 8), 0), 17: (packets[17], 1),
              19: (fh_cases.oversize(fh_cases.SID, w.header(packets[19])[1], 185), 0)}
    cycle = c.dual(packets, cycle, spacing=60, swap_a=swap_a, swap_b=swap_b)

    # TKEEP faults at TLAST on A, with B's copy good
    for keep in (0x00, 0x05):
        payload = c.feed.packet(c.rng.randrange(1, 4))
        while len(payload) % 8 in (0, 1):
            payload = c.feed.packet(c.rng.randrange(1, 4))
        c.send('A', cycle, payload, 0, keep)
        c.send('B', cycle, payload)
        cycle += 60
    for index, (fault, user) in enumerate(((fh_cases.runt(packets[0], 12), 0), (fh_cases.bad_session(packets[1]), 0),
                                          (fh_cases.bad_count(packets[2], -1), 0), (packets[4], 1))):
        c.replay(cycle + 40 * index, fault, user)

    c.write(cycle + 300, fh_model.CTRL, fh_model.CTRL_ENABLE | fh_model.CTRL_RECOVER | fh_model.CTRL_RESYNC)
    cycle = c.throwaway(cycle + 500)
    c.feed.seq += 40
    c.dual([c.feed.packet(c.rng.randrange(1, 6)) for _ in range(12)], cycle, spacing=60)
    return c


# Each request is answered from the server's copies as the model answers it:
# the packets of the answer, delay cycles after the request beat moved.
def answers(c):
    server = fh_model.ReplayServer(session=c.server.session, replay_msgs=c.server.replay_msgs)
    server.copies = c.feed.copies
    records = []
    for index, (_, seq, count, _) in enumerate(c.model.requests):
        mode, delay, part = c.server.answers.get(index, ('full', 40, 0))
        payloads = [] if mode == 'none' else server.answer_packets(seq, min(count, part) if mode == 'part' else count)
        if mode == 'twice':
            payloads = payloads + payloads
        records.append((delay, payloads))
    return records


# ICARUS STIMULUS
# Icarus does not read the case files, so the case is also written as plain files
# that $fscanf takes a field at a time: the beats of A and B at their cycles, the
# unasked beats of R, the answer to each request, the host lines and the knobs.
def beats(payload, user, keep, rng):
    words = w.words(len(payload))
    padded = payload + bytes(rng.randrange(256) for _ in range(8 * words - len(payload)))
    rest = len(payload) - 8 * (words - 1)
    last_keep = keep if keep is not None else (1 << rest) - 1
    for index in range(words):
        data = int.from_bytes(padded[8 * index:8 * index + 8], 'little')
        last = index == words - 1
        yield (data, last_keep if last else rng.randrange(256), int(last), user if last else rng.randrange(2))


# Knobs of the block testbench that the four-state one has no model for
UNRUN_KNOBS = {'ev_stall': '0', 'ev_every': '0', 'req_ready': '100', 'r_valid': '100'}


def convert(out, name, replies):
    rng = random.Random(SEED)
    lines, replay, host, reads, knobs = [], [], [], [], {}
    end = None
    with open(os.path.join(out, name + '.fh')) as stim:
        for text in stim:
            fields = text.split()
            if not fields or fields[0].startswith('#'):
                continue
            kind = fields[0]
            if kind == 'K':
                if fields[1] in UNRUN_KNOBS and fields[2] != UNRUN_KNOBS[fields[1]]:
                    raise SystemExit('%s.fh: knob %s is not run by the four-state testbench' % (name, fields[1]))
                knobs[fields[1]] = fields[2]
            elif kind in 'AB':
                keep = int(fields[4], 16) if len(fields) > 4 else None
                first = int(fields[1])
                payload = bytes.fromhex(fields[3])
                for index, beat in enumerate(beats(payload, int(fields[2]), keep, rng)):
                    lines.append((first + index, kind, beat))
            elif kind == 'P':
                for index, beat in enumerate(beats(bytes.fromhex(fields[3]), int(fields[2]), None, rng)):
                    replay.append((int(fields[1]) if index == 0 else 0, beat))
            elif kind == 'W':
                host.append('W %s %s %s' % (fields[1], fields[2], fields[3]))
            elif kind == 'E':
                end = int(fields[1])
            elif kind in 'SM':
                continue
            else:
                raise SystemExit('%s.fh: record %s is not run by the four-state testbench' % (name, kind))
    with open(os.path.join(out, name + '.exp')) as exp:
        for text in exp:
            fields = text.split()
            if fields and fields[0] == 'R':
                reads.append('R %s' % fields[1])
            elif fields and fields[0] in ('L', 'G'):
                raise SystemExit('%s.exp: record %s is not judged by the four-state check' % (name, fields[0]))
    lines.sort(key=lambda item: (item[0], item[1]))
    with open(os.path.join(out, name + '.lines'), 'w') as handle:
        for cycle, line, (data, keep, last, user) in lines:
            handle.write('%d %d %016x %02x %d %d\n' % (cycle, 'AB'.index(line), data, keep, last, user))
    with open(os.path.join(out, name + '.replay'), 'w') as handle:
        for cycle, (data, keep, last, user) in replay:
            handle.write('%d %016x %02x %d %d\n' % (cycle, data, keep, last, user))
    with open(os.path.join(out, name + '.answers'), 'w') as handle:
        for delay, payloads in replies:
            answer = [beat for payload in payloads for beat in beats(payload, 0, None, rng)]
            handle.write('%d %d\n' % (delay, len(answer)))
            for data, keep, last, user in answer:
                handle.write('%016x %02x %d %d\n' % (data, keep, last, user))
    with open(os.path.join(out, name + '.host'), 'w') as handle:
        handle.write('\n'.join(host + ['E %d' % end] + reads) + '\n')
    with open(os.path.join(out, name + '.knobs'), 'w') as handle:
        handle.write('%s %s %d\n' % (knobs.get('ev_ready', '100'), knobs.get('seed', '1'), end))
    return len(lines), len(replay), len(host) + len(reads)


def main():
    parser = argparse.ArgumentParser(description='feed handler cases at the reduced size')
    parser.add_argument('--out', required=True)
    parser.add_argument('--case', action='append', default=[],
                        help='a case of the block generator, written at the reduced size')
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    fh_cases.CASE_DIR = args.out
    builders = {build.__name__: build for build in fh_cases.CASES}
    for name in args.case:
        if name not in builders:
            raise SystemExit('no case %s in the block generator' % name)
        TALLY.clear()
        c = builders[name]()
        end = c.finish()
        print('%-24s %7d cycles %6d events %3d requests' % (name, end, len(c.model.events), len(c.model.requests)))
        print('%-24s %s' % ('', tallies()))

    for build in (xcheck_basic, xcheck_drops):
        TALLY.clear()
        c = build()
        end = c.finish()
        counts = convert(args.out, c.name, answers(c))
        print('%-24s %7d cycles %6d events %3d requests, %d line beats, %d unasked R beats, %d host lines'
              % (c.name, end, len(c.model.events), len(c.model.requests), *counts))
        print('%-24s %s' % ('', tallies()))


if __name__ == '__main__':
    main()
