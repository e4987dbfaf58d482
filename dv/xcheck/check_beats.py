import argparse
import sys

MAX_PRINTED = 20
KINDS = ('ev', 'lvl', 'dlt', 'rd', 'wr', 'reset')
REC_SNAPSHOT = 4
REC_SLIDE = 5


class Failures:
    def __init__(self):
        self.count = 0

    def fail(self, message, always=False):
        self.count += 1
        if always or self.count <= MAX_PRINTED:
            print(f'FAIL {message}')
        elif self.count == MAX_PRINTED + 1:
            print('FAIL further failures are counted but not printed')


# BEAT FILE

def read_beats(path, failures):
    try:
        with open(path) as handle:
            lines = [line.rstrip('\n') for line in handle]
    except OSError as error:
        failures.fail(f'cannot read {path}: {error.strerror}', True)
        return None
    if not lines:
        failures.fail(f'{path} is empty', True)
        return None
    if not lines[-1].startswith('end '):
        failures.fail(f'{path} has no end line, so its run did not finish', True)
    return lines


def tally(lines, kinds):
    counts = dict.fromkeys(kinds, 0)
    for line in lines:
        kind = line.split(' ', 1)[0]
        if kind in counts:
            counts[kind] += 1
    return counts


def format_counts(counts):
    return ' '.join(f'{kind}={count}' for kind, count in counts.items())


def parse(line, path, number, failures):
    # Fields are decimal or fixed-width hex, so an unknown bit (x or z) does not parse.
    fields = line.split()
    layout = {'ev': 'ddd', 'lvl': 'dhhb', 'dlt': 'dhhb', 'rd': 'dhhhb', 'wr': 'dhhb',
              'reset': 'd', 'end': 'd'}
    if not fields or fields[0] not in layout or len(fields) != len(layout[fields[0]]) + 1:
        failures.fail(f'{path} line {number}: cannot read "{line}"')
        return None
    values = []
    for text, base in zip(fields[1:], layout[fields[0]]):
        try:
            values.append(int(text, {'d': 10, 'h': 16, 'b': 2}[base]))
        except ValueError:
            failures.fail(f'{path} line {number}: unknown or unreadable field "{text}" in "{line}"')
            return None
    return fields[0], values


# RTL AGAINST NETLIST

def compare_runs(reference_path, run_path, kinds):
    failures = Failures()
    reference = read_beats(reference_path, failures)
    run = read_beats(run_path, failures)
    if reference is None or run is None:
        return 1
    for number, (expected, seen) in enumerate(zip(reference, run), 1):
        if expected != seen:
            failures.fail(f'first differing beat at line {number}', True)
            print(f'  {reference_path}: {expected}')
            print(f'  {run_path}: {seen}')
            break
    else:
        if len(reference) != len(run):
            shorter, longer = (reference, run) if len(reference) < len(run) else (run, reference)
            failures.fail(f'{len(reference)} beat lines in {reference_path}, {len(run)} in {run_path}, '
                          f'first extra line {len(shorter) + 1}: {longer[len(shorter)]}', True)
    print(f'figure beats compared {format_counts(tally(reference, kinds))}')
    print(f'figure beats run {format_counts(tally(run, kinds))}')
    if failures.count:
        print(f'RESULT FAIL beats differ, errors={failures.count}')
        return 1
    print(f'RESULT PASS {len(run)} beat lines the same, cycle included')
    return 0


# EXPECTED FILES

def expected_lines(path, failures):
    try:
        with open(path) as handle:
            lines = []
            for number, line in enumerate(handle, 1):
                line = line.rstrip('\n\r ')
                if line and not line.startswith('#'):
                    lines.append((number, line))
            return lines
    except OSError as error:
        failures.fail(f'cannot read {path}: {error.strerror}', True)
        return None


def pack_record(kind, side, price, qty, count, tag, status):
    return (price | qty << 32 | count << 81 | side << 98 | kind << 100 | tag << 104
            | status << 112)


FIELD_WIDTHS = (64, 4, 2, 8, 32, 32) + (4, 1, 32, 49, 17, 8, 4) * 2


def load_levels(path, failures):
    lines = expected_lines(path, failures)
    if lines is None:
        return None
    segments = [[]]
    for number, text in lines:
        if text == 'RESET':
            segments.append([])
            continue
        if text.split()[0] in ('SLIDE', 'END', 'H', 'WAIT'):
            failures.fail(f'{path} line {number}: slide lines are not applied here: "{text}"', True)
            continue
        try:
            fields = [int(field) for field in text.split()]
        except ValueError:
            fields = []
        if len(fields) != 20 or any(not 0 <= value < 1 << width
                                    for value, width in zip(fields, FIELD_WIDTHS)):
            failures.fail(f'{path} line {number}: cannot read "{text}"')
            continue
        seq, book, feed, flags, bid, ask = fields[:6]
        user = seq | bid << 64 | ask << 96 | book << 128 | feed << 132 | flags << 134
        data = pack_record(*fields[6:13]) | pack_record(*fields[13:20]) << 128
        segments[-1].append((user, data, number, text))
    return segments


def format_level(user, data):
    def record(bits):
        return (f'{bits >> 100 & 0xF} {bits >> 98 & 1} {bits & 0xFFFFFFFF} {bits >> 32 & (1 << 49) - 1} '
                f'{bits >> 81 & 0x1FFFF} {bits >> 104 & 0xFF} {bits >> 112 & 0xF}')
    text = (f'{user & (1 << 64) - 1} {user >> 128 & 0xF} {user >> 132 & 3} {user >> 134 & 0xFF} '
            f'{user >> 64 & 0xFFFFFFFF} {user >> 96 & 0xFFFFFFFF} '
            f'{record(data & (1 << 128) - 1)} {record(data >> 128)}')
    record_mask = pack_record(0xF, 1, 0xFFFFFFFF, (1 << 49) - 1, 0x1FFFF, 0xFF, 0xF)
    reserved = (user & ~((1 << 142) - 1)) << 256 | data & ~(record_mask | record_mask << 128)
    if reserved:
        text += f' reserved bits {reserved:x}'
    return text


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def load_deltas(path, failures):
    lines = expected_lines(path, failures)
    if lines is None:
        return None
    deltas = {'V': {}, 'M': {}, 'exact': set(), 'F': [], 'N': {}, 'C': {}, 'markers': 0, 'allowed': 0}
    segment = 0
    for number, text in lines:
        fields = text.split()
        try:
            values = [int(field) for field in fields[1:]]
        except ValueError:
            values = None
        kind = fields[0]
        shape = {'V': 7, 'M': 2, 'F': 2, 'N': 1, 'C': 2}
        if text == 'RESET':
            segment += 1
            continue
        if kind not in shape or values is None or len(values) != shape[kind]:
            failures.fail(f'{path} line {number}: cannot read "{text}"')
            continue
        if kind == 'V':
            stamp, book, gen, bank, strike, call, put = values
            key = (segment, stamp, strike)
            value = (book, gen, bank, call & 0xFFFF, put & 0xFFFF)
            if key in deltas['V'] and deltas['V'][key][0] != value:
                failures.fail(f'{path} line {number}: V line conflicts with line {deltas["V"][key][1]}')
            deltas['V'][key] = (value, number)
            deltas['allowed'] += 1
        elif kind == 'M':
            deltas['M'][(segment, values[0], values[1])] = number
            deltas['exact'].add((segment, values[0]))
        elif kind == 'F':
            deltas['F'].append((segment, values[0], values[1], number))
        elif kind == 'N':
            deltas['N'][(segment, values[0])] = number
        elif values[1] >= 0:
            deltas['C'][(segment, values[0])] = (values[1], number)
        else:
            failures.fail(f'{path} line {number}: cannot read "{text}"')
    deltas['markers'] = segment
    return deltas


def load_errors(path, needed, failures):
    errors = {}
    try:
        handle = open(path)
    except OSError:
        if needed:
            failures.fail(f'cannot read {path}', True)
        return errors
    with handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields or fields[0].startswith('#'):
                continue
            try:
                assert fields[0] == 'D' and len(fields) == 4
                key = (int(fields[1]), int(fields[2]))
                errors[key] = max(errors.get(key, 0.0), float(fields[3]))
            except (AssertionError, ValueError):
                failures.fail(f'{path} line {number}: cannot read "{line.strip()}"')
    return errors


def load_stimulus(path, failures):
    lines = expected_lines(path, failures)
    if lines is None:
        return None
    host = []
    events = []
    bounds = []
    resets = 0
    for number, text in lines:
        fields = text.split()
        try:
            if fields[0] == 'E':
                events.append((resets, int(fields[2]), int(fields[6]), number))
            elif fields[0] == 'W':
                host.append(('wr', int(fields[1], 16), int(fields[3]), None, number, text))
            elif fields[0] == 'R':
                host.append(('rd', int(fields[1], 16), int(fields[2], 16), int(fields[3], 16), number, text))
            elif fields[0] == 'G':
                host.append(('rd', int(fields[1], 16), None, int(fields[2]), number, text))
            elif fields[0] == 'Z':
                resets += 1
            elif fields[0] == 'L':
                bounds.append((resets, int(fields[1]), int(fields[2]), int(fields[3]), number))
            elif fields[0] in ('T', 'U') or (fields[0] == 'S' and int(fields[1]) != 0):
                failures.fail(f'{path} line {number}: this line is not applied here: "{text}"', True)
        except (IndexError, ValueError):
            failures.fail(f'{path} line {number}: cannot read "{text}"')
    return {'host': host, 'events': events, 'bounds': bounds, 'resets': resets}


# RUN AGAINST THE MODEL

class LevelCheck:
    def __init__(self, segments, path, failures):
        self.segments = segments
        self.path = path
        self.failures = failures
        self.segment = 0
        self.next = 0
        self.received = 0

    def new_segment(self):
        self.segment += 1
        self.next = 0

    def beat(self, edge, user, data):
        self.received += 1
        seen = format_level(user, data)
        kind = data >> 100 & 0xF
        if kind in (REC_SNAPSHOT, REC_SLIDE):
            record = 'snapshot' if kind == REC_SNAPSHOT else 'completion'
            self.failures.fail(f'edge {edge}: {record} record with no slide in progress\n  seen     {seen}')
            return
        expected = self.segments[self.segment] if self.segment < len(self.segments) else []
        if self.next >= len(expected):
            self.failures.fail(f'edge {edge}: level beat beyond the expected ones\n'
                               f'  expected nothing\n  seen     {seen}')
            return
        want_user, want_data, number, _ = expected[self.next]
        if (want_user, want_data) != (user, data):
            self.failures.fail(f'edge {edge}: level beat, {self.path} line {number}\n'
                               f'  expected {format_level(want_user, want_data)}\n  seen     {seen}')
        self.next += 1

    def finish(self):
        expected = self.segments[self.segment] if self.segment < len(self.segments) else []
        if self.next < len(expected):
            number = expected[self.next][2]
            self.failures.fail(f'{len(expected) - self.next} of {len(expected)} level beats missing, '
                               f'first at {self.path} line {number}\n  expected {expected[self.next][3]}\n'
                               f'  seen     nothing', True)


class DeltaCheck:
    def __init__(self, deltas, errors, bounds, path, failures):
        self.deltas = deltas
        self.errors = errors
        self.bounds = bounds
        self.path = path
        self.failures = failures
        self.segment = 0
        self.received = 0
        self.with_error = 0
        self.max_error = 0.0
        self.m_seen = set()
        self.c_count = {}
        self.clear()

    def clear(self):
        self.last = {}
        self.accepted = {}
        self.first = {}
        self.final = {}

    def new_segment(self):
        self.check_bounds()
        self.clear()
        self.segment += 1

    def event(self, edge, seq):
        self.accepted.setdefault(seq, edge)

    def beat(self, edge, user, data):
        stamp = user & (1 << 64) - 1
        if not data >> 44 & 1 and not data >> 108 & 1:
            self.failures.fail(f'edge {edge}: delta beat with stamp {stamp} and no valid lane')
        self.first.setdefault(stamp, edge)
        self.final[stamp] = edge
        for lane in (0, 1):
            if data >> (44 + 64 * lane) & 1:
                self.lane(edge, lane, data >> 64 * lane & (1 << 44) - 1, user)

    def lane(self, edge, lane, bits, user):
        fail = self.failures.fail
        segment = self.segment
        stamp = user & (1 << 64) - 1
        strike = bits >> 32 & 0xFFF
        call = bits & 0xFFFF
        value = (user >> 64 & 0xF, user >> 68 & 0xFF, user >> 76 & 1, call, bits >> 16 & 0xFFFF)
        seen = f'V {stamp} {value[0]} {value[1]} {value[2]} {strike} {signed16(call)} {signed16(value[4])}'
        key = (segment, stamp, strike)
        is_m = key in self.deltas['M']
        self.received += 1
        if strike % 2 != lane:
            fail(f'edge {edge}: delta in lane {lane}\n  expected a strike of parity {lane}\n  seen     {seen}')
        if (segment, strike) in self.deltas['N']:
            fail(f'edge {edge}: delta of a silent strike, {self.path} line {self.deltas["N"][(segment, strike)]}'
                 f'\n  expected N {strike}\n  seen     {seen}')
        if key not in self.deltas['V']:
            fail(f'edge {edge}: delta not allowed\n  expected no V line for this stamp and strike\n'
                 f'  seen     {seen}')
        elif self.deltas['V'][key][0] != value:
            want, number = self.deltas['V'][key]
            fail(f'edge {edge}: delta value, {self.path} line {number}\n'
                 f'  expected V {stamp} {want[0]} {want[1]} {want[2]} {strike} {signed16(want[3])} '
                 f'{signed16(want[4])}\n  seen     {seen}')
        if (segment, stamp) in self.deltas['exact'] and not is_m:
            fail(f'edge {edge}: delta of an exact stamp without an M line\n'
                 f'  expected only the M lines of this stamp\n  seen     {seen}')
        if (segment, stamp) in self.deltas['C']:
            self.c_count[(segment, stamp)] = self.c_count.get((segment, stamp), 0) + 1
        if is_m:
            if key in self.m_seen:
                fail(f'edge {edge}: delta repeated\n  expected M {stamp} {strike} once\n  seen     {seen}')
            self.m_seen.add(key)
        if strike in self.last:
            last_stamp, last_call = self.last[strike]
            if stamp <= last_stamp:
                fail(f'edge {edge}: stamp of the strike not increasing\n  expected stamp above {last_stamp}\n'
                     f'  seen     {seen}')
            if call == last_call and not is_m:
                fail(f'edge {edge}: delta emitted without a change\n'
                     f'  expected call other than {signed16(last_call)}\n  seen     {seen}')
        self.last[strike] = (stamp, call)
        if (strike, stamp) in self.errors:
            self.with_error += 1
            self.max_error = max(self.max_error, self.errors[(strike, stamp)])

    def check_bounds(self):
        for segment, seq, first, last, number in self.bounds:
            if segment != self.segment:
                continue
            if seq not in self.accepted:
                self.failures.fail(f'latency, stim line {number}: event beat with sequence {seq} not accepted', True)
            elif seq not in self.first:
                self.failures.fail(f'latency, stim line {number}: no deltas with stamp {seq}', True)
            else:
                first_cycles = self.first[seq] - self.accepted[seq]
                last_cycles = self.final[seq] - self.accepted[seq]
                print(f'figure first_delta seq={seq} cycles={first_cycles}')
                print(f'figure chain seq={seq} cycles={last_cycles}')
                if first_cycles > first:
                    self.failures.fail(f'first delta late, stim line {number}: {first_cycles} cycles, '
                                       f'at most {first}', True)
                if last_cycles > last:
                    self.failures.fail(f'last delta late, stim line {number}: {last_cycles} cycles, '
                                       f'at most {last}', True)

    def finish(self):
        self.check_bounds()
        missing = [(number, key) for key, number in self.deltas['M'].items()
                   if key[0] == self.segment and key not in self.m_seen]
        if missing:
            number, key = min(missing)
            self.failures.fail(f'{len(missing)} deltas of exact stamps missing, first at {self.path} line '
                               f'{number}\n  expected M {key[1]} {key[2]}\n  seen     nothing', True)
        wrong = []
        for segment, strike, call, number in self.deltas['F']:
            if segment != self.segment:
                continue
            if strike not in self.last:
                wrong.append((number, strike, call, 'nothing'))
            elif signed16(self.last[strike][1]) != call:
                wrong.append((number, strike, call, f'F {strike} {signed16(self.last[strike][1])}'))
        if wrong:
            number, strike, call, seen = wrong[0]
            self.failures.fail(f'{len(wrong)} final deltas wrong, first at {self.path} line {number}\n'
                               f'  expected F {strike} {call}\n  seen     {seen}', True)
        for key, (limit, number) in self.deltas['C'].items():
            if self.c_count.get(key, 0) > limit:
                self.failures.fail(f'deltas of one stamp, {self.path} line {number}: '
                                   f'{self.c_count[key]}, at most {limit}', True)


def check_host(host, records, stim_path, failures):
    # Host transactions run one at a time, so the n-th record answers the n-th host line.
    if len(records) != len(host):
        failures.fail(f'{len(host)} host lines in {stim_path}, {len(records)} responses recorded', True)
    for (kind, addr, data, mask, number, text), (seen_kind, values) in zip(host, records):
        if seen_kind != kind or values[1] != addr:
            failures.fail(f'stim line {number}: {text}\n  seen     {seen_kind} {values}', True)
            return
        if kind == 'wr':
            if values[2] != data:
                failures.fail(f'edge {values[0]}: write response, stim line {number}: {text}\n'
                              f'  expected bresp {data}\n  seen     bresp {values[2]}')
        elif data is None:
            print(f'figure {text.split()[3]} value={values[2]}')
            if values[2] > mask or values[3] != 0:
                failures.fail(f'edge {values[0]}: stim line {number}: {text}\n'
                              f'  expected at most {mask}, rresp 0\n  seen     {values[2]}, rresp {values[3]}', True)
        elif values[2] & mask != data or values[3] != 0:
            failures.fail(f'edge {values[0]}: read, stim line {number}: {text}\n'
                          f'  expected rdata & {mask:x} = {data:x}, rresp 0\n'
                          f'  seen     rdata {values[2]:x} (& mask {values[2] & mask:x}), rresp {values[3]}')


def check_model(beats_path, case):
    failures = Failures()
    lines = read_beats(beats_path, failures)
    stimulus = load_stimulus(case + '.stim', failures)
    levels = load_levels(case + '.lvl', failures)
    deltas = load_deltas(case + '.dlt', failures)
    if lines is None or stimulus is None or levels is None or deltas is None:
        print(f'RESULT FAIL {beats_path} not checked, errors={failures.count}')
        return 1
    errors = load_errors(case + '.err', deltas['allowed'] > 0, failures)
    resets = stimulus['resets']
    if len(levels) != resets + 1:
        failures.fail(f'{case}.lvl has {len(levels) - 1} RESET markers, the stimulus {resets} Z lines', True)
    if deltas['markers'] != resets:
        failures.fail(f'{case}.dlt has {deltas["markers"]} RESET markers, the stimulus {resets} Z lines', True)

    level_check = LevelCheck(levels, case + '.lvl', failures)
    delta_check = DeltaCheck(deltas, errors, stimulus['bounds'], case + '.dlt', failures)
    host = []
    events = []
    segment = 0
    for number, line in enumerate(lines, 1):
        parsed = parse(line, beats_path, number, failures)
        if parsed is None:
            continue
        kind, values = parsed
        if kind == 'ev':
            events.append((segment, values[1], values[2]))
            delta_check.event(values[0], values[2])
        elif kind == 'lvl':
            level_check.beat(values[0], values[1], values[2])
        elif kind == 'dlt':
            delta_check.beat(values[0], values[1], values[2])
        elif kind in ('rd', 'wr'):
            host.append((kind, values))
        elif kind == 'reset':
            segment += 1
            level_check.new_segment()
            delta_check.new_segment()
    if segment != resets:
        failures.fail(f'{segment} resets recorded, the stimulus has {resets} Z lines', True)
    level_check.finish()
    delta_check.finish()
    check_host(stimulus['host'], host, case + '.stim', failures)

    # Every E line is sent once and held until accepted.
    sent = [event[:3] for event in stimulus['events']]
    if events != sent:
        first = next((i for i, pair in enumerate(zip(sent, events)) if pair[0] != pair[1]),
                     min(len(sent), len(events)))
        failures.fail(f'{len(sent)} events in the stimulus, {len(events)} accepted, first difference at '
                      f'event {first + 1}', True)

    counts = tally(lines, KINDS)
    print(f'figure checked level_beats={level_check.received} deltas={delta_check.received} '
          f'delta_beats={counts["dlt"]} reads={counts["rd"]} writes={counts["wr"]} events={counts["ev"]}')
    if delta_check.received:
        print(f'figure max_delta_error error={delta_check.max_error:.3e} deltas={delta_check.received} '
              f'without_d_line={delta_check.received - delta_check.with_error}')
    if failures.count:
        print(f'RESULT FAIL {beats_path} against {case}, errors={failures.count}')
        return 1
    print(f'RESULT PASS {beats_path} against {case}')
    return 0


def main():
    parser = argparse.ArgumentParser(description='beat files of the four-state runs')
    commands = parser.add_subparsers(dest='command', required=True)
    same = commands.add_parser('same', help='two runs must give the same beats, cycle included')
    same.add_argument('reference')
    same.add_argument('run')
    model = commands.add_parser('model', help='a run against the expected files of its case')
    model.add_argument('beats')
    model.add_argument('case', help='case files without their extension')
    args = parser.parse_args()
    if args.command == 'same':
        return compare_runs(args.reference, args.run, KINDS)
    return check_model(args.beats, args.case)


if __name__ == '__main__':
    sys.exit(main())
