import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'xcheck'))

from check_beats import Failures, compare_runs, expected_lines, read_beats  # noqa: E402

# Fields are fixed-width hex or decimal, so an unknown bit (x or z) does not parse.
LAYOUT = {'ev': 'dhhhb', 'req': 'dhb', 'rb': 'db', 'rd': 'dhhhb', 'wr': 'dhhb', 'irq': 'db', 'rst': 'db',
          'end': 'd'}
# Kinds counted when two runs are compared
KINDS = ('ev', 'req', 'rb', 'rd', 'wr', 'irq', 'rst')

IRQ_STATUS = 0x060
IRQ_ENABLE = 0x064
IRQ_BITS = 0x7


def parse(line, path, number, failures):
    fields = line.split()
    if not fields or fields[0] not in LAYOUT or len(fields) != len(LAYOUT[fields[0]]) + 1:
        failures.fail(f'{path} line {number}: cannot read "{line}"')
        return None
    values = []
    for text, base in zip(fields[1:], LAYOUT[fields[0]]):
        try:
            values.append(int(text, {'d': 10, 'h': 16, 'b': 2}[base]))
        except ValueError:
            failures.fail(f'{path} line {number}: unknown or unreadable field "{text}" in "{line}"')
            return None
    return fields[0], values


def load_expected(path, failures):
    lines = expected_lines(path, failures)
    if lines is None:
        return None
    expected = {'V': [], 'Q': [], 'R': []}
    for number, text in lines:
        fields = text.split()
        try:
            if fields[0] == 'V':
                expected['V'].append((int(fields[1], 16), int(fields[2], 16), int(fields[3], 16), number))
            elif fields[0] == 'Q':
                expected['Q'].append((int(fields[1]), int(fields[2]), number))
            elif fields[0] == 'R':
                expected['R'].append((int(fields[1], 16), int(fields[2], 16), number))
            else:
                failures.fail(f'{path} line {number}: this record is not judged here: "{text}"', True)
        except (IndexError, ValueError):
            failures.fail(f'{path} line {number}: cannot read "{text}"')
    return expected


def writes_in(path, failures):
    lines = expected_lines(path, failures)
    return None if lines is None else sum(1 for _, text in lines if text.startswith('W '))


def in_order(kind, seen, expected, describe, failures):
    for index, (item, want) in enumerate(zip(seen, expected)):
        if item[1:] != want[:-1]:
            failures.fail(f'edge {item[0]}: {kind} {index + 1}, expected line {want[-1]}\n'
                          f'  expected {describe(want[:-1])}\n  seen     {describe(item[1:])}')
    if len(seen) != len(expected):
        failures.fail(f'{len(expected)} {kind} beats expected, {len(seen)} seen', True)


def check_model(beats_path, case):
    failures = Failures()
    lines = read_beats(beats_path, failures)
    expected = load_expected(case + '.exp', failures)
    writes = writes_in(case + '.host', failures)
    if lines is None or expected is None or writes is None:
        print(f'RESULT FAIL {beats_path} not checked, errors={failures.count}')
        return 1

    seen = {'ev': [], 'req': [], 'rd': [], 'wr': []}
    irq = None
    for number, line in enumerate(lines, 1):
        parsed = parse(line, beats_path, number, failures)
        if parsed is None:
            continue
        kind, values = parsed
        if kind == 'ev':
            seen['ev'].append((values[0], values[1], values[2], values[3]))
        elif kind == 'req':
            seen['req'].append((values[0], values[1] & (1 << 64) - 1, values[1] >> 64))
        elif kind == 'rd':
            if values[3] != 0:
                failures.fail(f'edge {values[0]}: read of {values[1]:03x} answered {values[3]}, not OKAY')
            seen['rd'].append((values[0], values[1], values[2]))
        elif kind == 'wr':
            if values[2] != 0:
                failures.fail(f'edge {values[0]}: write of {values[1]:03x} answered {values[2]}, not OKAY')
            seen['wr'].append(values[0])
        elif kind == 'irq':
            irq = values[1]

    in_order('event', seen['ev'], expected['V'], lambda v: 'V %032x %025x %x' % v, failures)
    in_order('request', seen['req'], expected['Q'], lambda v: 'Q %d %d' % v, failures)
    in_order('read', seen['rd'], expected['R'], lambda v: 'R %03x %08x' % v, failures)
    if len(seen['wr']) != writes:
        failures.fail(f'{writes} writes in {case}.host, {len(seen["wr"])} responses recorded', True)

    # o_irq after the reads follows the IRQ_STATUS and IRQ_ENABLE that they returned
    values = {addr: value for _, addr, value in seen['rd']}
    if IRQ_STATUS in values and IRQ_ENABLE in values:
        want = int(values[IRQ_STATUS] & values[IRQ_ENABLE] & IRQ_BITS != 0)
        if (irq or 0) != want:
            failures.fail(f'o_irq {irq or 0} at the end, IRQ_STATUS {values[IRQ_STATUS]:08x} and IRQ_ENABLE '
                          f'{values[IRQ_ENABLE]:08x}', True)
    else:
        failures.fail('IRQ_STATUS and IRQ_ENABLE were not read, so o_irq is not judged', True)

    print(f'figure checked events={len(seen["ev"])} requests={len(seen["req"])} reads={len(seen["rd"])} '
          f'writes={len(seen["wr"])}')
    if failures.count:
        print(f'RESULT FAIL {beats_path} against {case}, errors={failures.count}')
        return 1
    print(f'RESULT PASS {beats_path} against {case}')
    return 0


def main():
    parser = argparse.ArgumentParser(description='beat files of the feed handler netlist and four-state runs')
    commands = parser.add_subparsers(dest='command', required=True)
    same = commands.add_parser('same', help='two runs must give the same beats, cycle included')
    same.add_argument('reference')
    same.add_argument('run')
    model = commands.add_parser('model', help='a four-state run against the expected file of its case')
    model.add_argument('beats')
    model.add_argument('case', help='case files without their extension')
    args = parser.parse_args()
    if args.command == 'same':
        return compare_runs(args.reference, args.run, KINDS)
    return check_model(args.beats, args.case)


if __name__ == '__main__':
    sys.exit(main())
