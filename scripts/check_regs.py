#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

ACCESS = {'RO', 'WO', 'RW', 'RW1C'}
NOTE_COLUMNS = ['Offset', 'Name', 'Access', 'Reset', 'Fields']
SCALAR_OFFSET = re.compile(r'0x([0-9A-F]{3})$')
ARRAY_OFFSET = re.compile(r'0x([0-9A-F]{3})\+(\d+)([a-z])$')
NAME = re.compile(r'[A-Z][A-Z0-9_]*$')
RESET = re.compile(r'0x([0-9A-F]{8})$')
MEMBER = re.compile(r'\+(\d+) ([A-Z][A-Z0-9_]*)')

# Array decodes of qlb_cfg and the signal that each one drives
RTL_ARRAYS = {'book_state': 'BOOK_STATE', 'is_feed_count': 'FEED_CNT', 'is_book_count': 'BOOK_CNT'}
DEFAULT_NOTE = 'doc/interface.rst'
DEFAULT_HEADER = 'sw/include/qlb_regs.h'
DEFAULT_RTL = 'rtl/units/qlb_cfg.sv'
DEFAULT_PREFIX = 'QLB_'


class ParseError(Exception):
    pass


def number(text):
    return int(text.rstrip('uU'), 0)


# INTERFACE NOTE

def note_table(lines):
    for index in range(len(lines) - 1):
        if lines[index] == 'Registers' and re.fullmatch(r'-+', lines[index + 1]):
            break
    else:
        raise ParseError('no Registers section')
    for start in range(index + 2, len(lines)):
        if lines[start].startswith('='):
            break
    else:
        raise ParseError('no table in the Registers section')
    border = lines[start]
    if not re.fullmatch(r'=+( +=+)*', border):
        raise ParseError(f'line {start + 1}: not a table border')
    spans = [m.span() for m in re.finditer(r'=+', border)]
    header = [lines[start + 1][a:b].strip() for a, b in spans]
    if header != NOTE_COLUMNS or lines[start + 2] != border:
        raise ParseError(f'line {start + 2}: register table header is not {" ".join(NOTE_COLUMNS)}')
    for end in range(start + 3, len(lines)):
        if lines[end] == border:
            return start + 3, end, spans
    raise ParseError('register table has no closing border')


def split_row(line, spans, where):
    for (_, gap_start), (gap_end, _) in zip(spans, spans[1:]):
        if line[gap_start:gap_end].strip():
            raise ParseError(f'{where}: text between columns: {line!r}')
    cells = [line[a:b].strip() for a, b in spans[:-1]]
    cells.append(line[spans[-1][0]:].strip())
    return cells


def parse_note(path):
    lines = path.read_text().splitlines()
    first, end, spans = note_table(lines)
    rows = []
    for index in range(first, end):
        lineno = index + 1
        line = lines[index]
        if not line.strip():
            raise ParseError(f'{path}:{lineno}: blank line inside the register table')
        offset, name, access, reset, fields = split_row(line, spans, f'{path}:{lineno}')
        if not offset:
            if name or access or reset or not fields or not rows:
                raise ParseError(f'{path}:{lineno}: cannot parse continuation line: {line!r}')
            rows[-1]['fields'] += ' ' + fields
            continue
        row = {'name': name, 'line': lineno, 'fields': fields}
        scalar = SCALAR_OFFSET.match(offset)
        array = ARRAY_OFFSET.match(offset)
        if scalar:
            row['offset'], row['stride'] = int(scalar.group(1), 16), None
        elif array:
            row['offset'], row['stride'] = int(array.group(1), 16), int(array.group(2))
        else:
            raise ParseError(f'{path}:{lineno}: cannot parse offset {offset!r}')
        if not NAME.match(name):
            raise ParseError(f'{path}:{lineno}: cannot parse name {name!r}')
        if access not in ACCESS:
            raise ParseError(f'{path}:{lineno}: cannot parse access {access!r}')
        if reset == 'none':
            row['reset'] = None
        elif RESET.match(reset):
            row['reset'] = int(reset, 16)
        else:
            raise ParseError(f'{path}:{lineno}: cannot parse reset value {reset!r}')
        if (row['reset'] is None) != (access == 'WO'):
            raise ParseError(f'{path}:{lineno}: a reset value is given exactly when a register is not WO')
        if not fields:
            raise ParseError(f'{path}:{lineno}: no fields')
        rows.append(row)
    if not rows:
        raise ParseError(f'{path}: register table is empty')
    return rows


# C HEADER

def macro_value(body, params, values, where):
    expr = re.sub(r'\(unsigned\)', '', body)
    for param, value in zip(params, values):
        expr = re.sub(rf'\b{param}\b', str(value), expr)
    expr = re.sub(r'\b(0x[0-9A-Fa-f]+|\d+)[uU]\b', r'\1', expr)
    if not re.fullmatch(r'[0-9A-Fa-fx+* ()]+', expr):
        raise ParseError(f'{where}: cannot evaluate {body!r}')
    return eval(expr, {'__builtins__': {}})


def parse_header(path, prefix):
    registers, values = {}, {}
    for lineno, line in enumerate(path.read_text().splitlines(), 1):
        where = f'{path}:{lineno}'
        code = re.sub(r'/\*.*?\*/', '', line).strip()
        if not code.startswith(f'#define {prefix}'):
            continue
        if code.startswith(f'#define {prefix}REG_'):
            scalar = re.fullmatch(rf'#define {prefix}REG_([A-Z0-9_]+)\s+(0x[0-9A-Fa-f]+)u', code)
            array = re.fullmatch(rf'#define {prefix}REG_([A-Z0-9_]+)\(([a-z, ]+)\)\s+(.+)', code)
            if not (scalar or array):
                raise ParseError(f'{where}: cannot parse register offset: {line!r}')
            name = (scalar or array).group(1)
            if name in registers:
                raise ParseError(f'{where}: {prefix}REG_{name} is defined twice')
            if scalar:
                registers[name] = (int(scalar.group(2), 16), None, lineno)
            else:
                params = [p.strip() for p in array.group(2).split(',')]
                zeros = [0] * len(params)
                base = macro_value(array.group(3), params, zeros, where)
                stride = macro_value(array.group(3), params, [1] + zeros[1:], where) - base
                registers[name] = (base, stride, lineno)
            continue
        value = re.fullmatch(rf'#define ({prefix}[A-Z0-9_]+)\s+(0x[0-9A-Fa-f]+u?|\d+u?)', code)
        if value:
            values[value.group(1)] = number(value.group(2))
        elif re.match(rf'#define {prefix}[A-Z0-9_]+_(RESET|VALUE)\b', code):
            raise ParseError(f'{where}: cannot parse value: {line!r}')
    if not registers:
        raise ParseError(f'{path}: no {prefix}REG_ offsets')
    return registers, values


# RTL REGISTER FILE

def parse_rtl(path, arrays):
    registers = {}
    lines = path.read_text().splitlines()
    for index, line in enumerate(lines):
        lineno = index + 1
        where = f'{path}:{lineno}'
        if re.search(r'\blocalparam\b.*\bADDR_', line):
            match = re.fullmatch(
                r"\s*localparam word_addr_t ADDR_([A-Z0-9_]+) = word_addr_t'\('h([0-9A-Fa-f]+) >> 2\);\s*",
                line)
            if not match:
                raise ParseError(f'{where}: cannot parse address localparam: {line.strip()!r}')
            offset = int(match.group(2), 16)
            if match.group(1) in registers:
                raise ParseError(f'{where}: ADDR_{match.group(1)} is declared twice')
            if offset % 4:
                raise ParseError(f'{where}: ADDR_{match.group(1)} is not word aligned')
            registers[match.group(1)] = (offset, lineno)
        decode = re.search(r"read_addr_r\[WORD_ADDR_W-1:(\d+)\]\s*==\s*\d+'h([0-9A-Fa-f]+)", line)
        if decode:
            signal = re.match(r'\s*assign (\w+)\s*=', line)
            if not signal and index + 1 < len(lines):
                signal = re.match(r'\s*misc_word\s*=\s*(\w+);', lines[index + 1])
            if not signal or signal.group(1) not in arrays:
                raise ParseError(f'{where}: cannot tell which array this decode selects: {line.strip()!r}')
            offset = int(decode.group(2), 16) << (int(decode.group(1)) + 2)
            if arrays[signal.group(1)] in registers:
                raise ParseError(f'{where}: a second decode for {arrays[signal.group(1)]}')
            registers[arrays[signal.group(1)]] = (offset, lineno)
    if not registers:
        raise ParseError(f'{path}: no ADDR_ localparams')
    missing = set(arrays.values()) - set(registers)
    if missing:
        raise ParseError(f'{path}: no decode found for {", ".join(sorted(missing))}')
    return registers


# COMPARISON

def compare(rows, header, values, rtl, prefix, unit):
    errors = []
    note = {}
    for row in rows:
        if row['name'] in note:
            errors.append(f"note line {row['line']}: {row['name']} is listed twice")
        note[row['name']] = row
    offsets = {}
    for row in rows:
        if row['offset'] in offsets:
            errors.append(f"note line {row['line']}: offset 0x{row['offset']:03X} of {row['name']} "
                          f"is also that of {offsets[row['offset']]}")
        offsets[row['offset']] = row['name']

    for name in sorted(set(note) | set(header) | set(rtl)):
        places = [where for where, table in (('note', note), ('header', header), ('RTL', rtl))
                  if name not in table]
        if places:
            errors.append(f"{name} is missing from the {' and the '.join(places)}")
            continue
        row = note[name]
        header_offset, header_stride, header_line = header[name]
        rtl_offset, rtl_line = rtl[name]
        if header_offset != row['offset']:
            errors.append(f"{name}: note gives 0x{row['offset']:03X}, header line {header_line} "
                          f"gives 0x{header_offset:03X}")
        if rtl_offset != row['offset']:
            errors.append(f"{name}: note gives 0x{row['offset']:03X}, {unit} line {rtl_line} "
                          f"gives 0x{rtl_offset:03X}")
        if header_stride != row['stride']:
            errors.append(f"{name}: note gives stride {row['stride']}, header gives {header_stride}")

    for row in rows:
        name = row['name']
        if row['reset'] is not None:
            macro = next((m for m in (f'{prefix}{name}_RESET', f'{prefix}{name}_VALUE') if m in values),
                         None)
            if macro is None:
                errors.append(f'{name}: header has no {prefix}{name}_RESET or {prefix}{name}_VALUE')
            elif values[macro] != row['reset']:
                errors.append(f"{name}: note gives reset 0x{row['reset']:08X}, {macro} is "
                              f"0x{values[macro]:08X}")
        if row['stride'] is not None:
            for member_offset, member in MEMBER.findall(row['fields']):
                macro = f'{prefix}{name}_{member}'
                if macro not in values:
                    errors.append(f'{name}: header has no {macro}')
                elif values[macro] * 4 != int(member_offset):
                    errors.append(f'{name}: note gives +{member_offset} for {member}, '
                                  f'{macro} is word {values[macro]}')
    return errors


def array_decode(text):
    match = re.fullmatch(r'([a-z_][a-z0-9_]*)=([A-Z][A-Z0-9_]*)', text)
    if not match:
        raise argparse.ArgumentTypeError(f'expected SIGNAL=ARRAY, got {text!r}')
    return match.group(1), match.group(2)


def main():
    parser = argparse.ArgumentParser(description='Compare the register map of an interface note, '
                                     'its C header and its register unit. The defaults are those '
                                     'of qlb_top.')
    parser.add_argument('--root', type=Path, default=Path(__file__).resolve().parent.parent)
    parser.add_argument('--note', type=Path, default=Path(DEFAULT_NOTE),
                        help='interface note, relative to the root')
    parser.add_argument('--header', type=Path, default=Path(DEFAULT_HEADER),
                        help='C header, relative to the root')
    parser.add_argument('--rtl', type=Path, default=Path(DEFAULT_RTL),
                        help='register unit, relative to the root')
    parser.add_argument('--prefix', default=DEFAULT_PREFIX,
                        help='macro prefix of the header, offsets being PREFIX + REG_ + name')
    parser.add_argument('--array', type=array_decode, action='append', metavar='SIGNAL=ARRAY',
                        help='an array decode of the register unit and the array it selects, '
                        'given once for each array (default: those of qlb_cfg)')
    args = parser.parse_args()
    if not re.fullmatch(r'[A-Z][A-Z0-9]*_(?:[A-Z0-9]+_)*', args.prefix):
        parser.error(f'prefix {args.prefix!r} must be upper case and end in _')
    arrays = RTL_ARRAYS if args.array is None else dict(args.array)
    if args.array is not None and len(arrays) != len(args.array):
        parser.error('an array decode signal is given twice')
    note_path = args.root / args.note
    header_path = args.root / args.header
    rtl_path = args.root / args.rtl
    unit = rtl_path.stem

    try:
        rows = parse_note(note_path)
        header, values = parse_header(header_path, args.prefix)
        rtl = parse_rtl(rtl_path, arrays)
    except (OSError, ParseError) as error:
        print(f'check_regs: {error}', file=sys.stderr)
        return 2

    errors = compare(rows, header, values, rtl, args.prefix, unit)
    for error in errors:
        print(f'check_regs: {error}', file=sys.stderr)
    if errors:
        print(f'check_regs: {len(errors)} mismatches', file=sys.stderr)
        return 1
    print(f'check_regs: {len(rows)} registers agree in the note, the header and {unit}')
    return 0


if __name__ == '__main__':
    sys.exit(main())
