#!/usr/bin/env python3
"""Summarize the synthesis statistics and the pre-placement timing report."""

import argparse
import re
import sys


class ReportError(Exception):
    pass


def read(path):
    try:
        with open(path, encoding="utf-8") as handle:
            return handle.read()
    except OSError as err:
        raise ReportError(f"{path}: {err.strerror}") from err


def parse_stat(text, top):
    """Return (total cells, {cell type: count}) for the whole design."""
    if "=== design hierarchy ===" in text:
        block = text.split("=== design hierarchy ===", 1)[1]
        # The second table of the hierarchy section holds the totals
        parts = block.split("Count including submodules.")
        if len(parts) < 3:
            raise ReportError("synth_stat: no totals in the design hierarchy section")
        block = parts[2]
    else:
        match = re.search(rf"=== {re.escape(top)} ===(.*?)(?:\n=== |\Z)", text, re.S)
        if not match:
            raise ReportError(f"synth_stat: no section for {top}")
        block = match.group(1)

    total = None
    types = {}
    in_cells = False
    for line in block.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == "cells" and fields[0].isdigit():
            total = int(fields[0])
            in_cells = True
            continue
        if in_cells:
            if len(fields) == 3 and fields[0].isdigit():
                if fields[2] == "submodules":
                    break
                types[fields[2]] = int(fields[0])
            else:
                break
    if total is None:
        raise ReportError("synth_stat: no cell count")
    if not types:
        raise ReportError("synth_stat: no cell types")
    return total, types


def parse_sta(text):
    """Return (totals, groups, paths) from the report that sta.tcl writes."""
    for marker in ("== SUMMARY", "== GROUPS", "== PATHS", "== CROSSING", "== PORTS", "== END"):
        if marker not in text:
            raise ReportError(f"sta report: section {marker} missing")

    totals = {}
    for key in ("worst", "wns", "tns"):
        match = re.search(rf"^{key} (-?[0-9.]+)$", text, re.M)
        if not match:
            raise ReportError(f"sta report: {key} missing")
        totals[key] = float(match.group(1))

    match = re.search(r"^fanout_nets (\d+)$", text, re.M)
    if not match:
        raise ReportError("sta report: fanout_nets missing")
    totals["fanout_nets"] = int(match.group(1))
    match = re.search(r"^fanout_missed (\d+)$", text, re.M)
    if not match:
        raise ReportError("sta report: fanout_missed missing")
    totals["fanout_missed"] = int(match.group(1))

    section = text.split("== GROUPS", 1)[1].split("== PATHS", 1)[0]
    groups = []
    for line in section.splitlines()[2:]:
        fields = line.split()
        if len(fields) != 4:
            raise ReportError(f"sta report: bad group line '{line}'")
        groups.append((fields[0], float(fields[1]), float(fields[2]), int(fields[3])))

    section = text.split("== PATHS", 1)[1].split("== CROSSING", 1)[0]
    paths = []
    pattern = re.compile(r"^(\S+)\s+(-?[0-9.]+)\s+(\d+)\s+(\d+)\s+(\S+) -> (\S+)$")
    for line in section.splitlines()[2:]:
        match = pattern.match(line)
        if not match:
            raise ReportError(f"sta report: bad path line '{line}'")
        group, slack, cells, fanout, start, end = match.groups()
        paths.append((group, float(slack), int(cells), int(fanout), start, end))
    if not groups or not paths:
        raise ReportError("sta report: no path groups or no paths")

    section = text.split("== CROSSING", 1)[1].split("== PORTS", 1)[0]
    crossing = []
    pattern = re.compile(r"^(\S+)\s+(\S+)\s+(-?[0-9.]+)\s+(\d+)\s+(\d+)\s+(\S+) -> (\S+)$")
    for line in section.splitlines()[2:]:
        match = pattern.match(line)
        if not match:
            raise ReportError(f"sta report: bad crossing line '{line}'")
        source, target, slack, cells, fanout, start, end = match.groups()
        crossing.append((source, target, float(slack), int(cells), int(fanout), start, end))

    section = text.split("== PORTS", 1)[1].split("== END", 1)[0]
    ports = []
    for line in section.splitlines()[2:]:
        fields = line.split()
        if len(fields) != 6:
            raise ReportError(f"sta report: bad port line '{line}'")
        slack = float("inf") if fields[1] == "inf" else float(fields[1])
        ports.append((fields[0], slack, *[int(field) for field in fields[2:]]))
    return totals, groups, paths, crossing, ports


def parse_time(folder, logs):
    """Return (wall time, peak memory in GB, source) of a unit's synthesis run.

    The make rule records the run with /usr/bin/time -v. A run made before
    that falls back to the flow's own step logs.
    """
    try:
        text = read(f"{folder}/synth_time.txt")
        wall = re.search(r"Elapsed \(wall clock\) time .*: (\S+)", text)
        peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
        if not wall or not peak:
            raise ReportError(f"{folder}/synth_time.txt: no wall time or peak memory")
        return wall.group(1), int(peak.group(1)) / 1024 / 1024, "time -v"
    except ReportError as err:
        if "no wall time" in str(err):
            raise
    seconds = 0.0
    peak = 0
    for step in ("1_1_yosys_canonicalize", "1_2_yosys", "1_synth"):
        text = read(f"{logs}/{step}.log")
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\S* .*Peak memory: (\d+)KB", text)
        if not match:
            raise ReportError(f"{logs}/{step}.log: no elapsed time or peak memory")
        hours, minutes, secs, kbytes = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak = max(peak, int(kbytes))
    wall = f"{int(seconds // 3600)}:{int(seconds % 3600 // 60):02d}:{int(seconds % 60):02d}"
    return wall, peak / 1024 / 1024, "flow logs"


def read_units(items, top_types):
    """Return [(unit, cells, macros, time)] for the units of a bottom-up run."""
    units = []
    for item in items:
        unit, _, folder = item.partition("=")
        if not unit or not folder:
            raise ReportError(f"bad --unit '{item}'")
        if top_types.get(unit) != 1:
            raise ReportError(f"top netlist holds {top_types.get(unit, 0)} instances of {unit}, not one")
        total, types = parse_stat(read(f"{folder}/synth_stat.txt"), unit)
        macros = sum(count for name, count in types.items() if name.startswith("fake"))
        logs = folder.replace("/reports/", "/logs/")
        units.append((unit, total, macros, types, parse_time(folder, logs)))
    return units


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stat", required=True, help="synth_stat.txt of the flow")
    parser.add_argument("--sta", required=True, help="report written by sta.tcl")
    parser.add_argument("--top", default="qlb_top")
    parser.add_argument("--paths", type=int, default=20, help="worst paths to list")
    parser.add_argument("--unit", action="append", default=[], metavar="MODULE=REPORTS",
                        help="report folder of a unit that the top holds as a black box")
    parser.add_argument("--modules", help="module names shared by unit netlists")
    args = parser.parse_args()

    try:
        total, types = parse_stat(read(args.stat), args.top)
        units = read_units(args.unit, types)
        totals, groups, paths, crossing, ports = parse_sta(read(args.sta))
        shared = read(args.modules).splitlines()[1:] if args.modules else []
    except (ReportError, ValueError) as err:
        print(f"report: {err}", file=sys.stderr)
        return 1

    # Black-box instances of the units are replaced by the units' own cells
    glue = total - len(units)
    for unit, unit_total, _, unit_types, _ in units:
        total += unit_total - 1
        types.pop(unit)
        for name, count in unit_types.items():
            types[name] = types.get(name, 0) + count
    if units and not crossing:
        print("report: sta report: no paths between units", file=sys.stderr)
        return 1

    macros = {name: count for name, count in types.items() if name.startswith("fake")}
    print(f"cells          {total}")
    for name in sorted(macros):
        print(f"macro          {name} {macros[name]}")
    if not macros:
        print("macro          none")
    print(f"worst slack    {totals['worst']:.1f} ps")
    print(f"wns            {totals['wns']:.1f} ps")
    print(f"tns            {totals['tns']:.1f} ps")
    print(f"fanout nets    {totals['fanout_nets']} timed at 32 of their loads, "
          f"{totals['fanout_missed']} not found")

    if units:
        print()
        print(f"{'unit':<16} {'cells':>9} {'macros':>7} {'synth time':>11} {'peak memory':>12}  measured by")
        for unit, unit_total, unit_macros, _, (wall, peak, source) in units:
            print(f"{unit:<16} {unit_total:>9} {unit_macros:>7} {wall:>11} {peak:>9.2f} GB  {source}")
        print(f"{args.top + ' glue':<16} {glue:>9} {0:>7}")
        print(f"module names in more than one unit netlist: {len(shared)}, renamed per unit")
        for line in shared:
            print(f"               {line}")

    print()
    print(f"{'group':<16} {'worst':>9} {'tns':>12} {'failing':>8}")
    for group, slack, group_tns, failing in groups:
        print(f"{group:<16} {slack:>9.1f} {group_tns:>12.1f} {failing:>8}")

    print()
    print(f"{'slack':>9} {'cells':>5} {'fanout':>6}  startpoint -> endpoint")
    for group, slack, cells, fanout, start, end in sorted(paths, key=lambda p: p[1])[: args.paths]:
        print(f"{slack:>9.1f} {cells:>5} {fanout:>6}  {start} -> {end}")

    if units:
        print()
        print("worst path of each group")
        print(f"{'group':<16} {'slack':>9} {'cells':>5} {'fanout':>6}  startpoint -> endpoint")
        seen = set()
        for group, slack, cells, fanout, start, end in paths:
            if group not in seen:
                seen.add(group)
                print(f"{group:<16} {slack:>9.1f} {cells:>5} {fanout:>6}  {start} -> {end}")

        print()
        print("paths between units, worst of each unit and then the worst overall")
        print(f"{'from':<16} {'to':<16} {'slack':>9} {'cells':>5} {'fanout':>6}  startpoint -> endpoint")
        listed = []
        for source in sorted({path[0] for path in crossing}):
            listed.append(min((path for path in crossing if path[0] == source), key=lambda p: p[2]))
        for path in sorted(crossing, key=lambda p: p[2]):
            if len(listed) >= len({p[0] for p in crossing}) + args.paths:
                break
            if path not in listed:
                listed.append(path)
        for source, target, slack, cells, fanout, start, end in listed:
            print(f"{source:<16} {target:<16} {slack:>9.1f} {cells:>5} {fanout:>6}  {start} -> {end}")

    print()
    if not ports:
        print("event inputs   none in this design")
        return 0
    open_bits = [port for port in ports if port[4] or port[5]]
    deepest = sorted(ports, key=lambda p: (-p[2], p[1]))[:5]
    print(f"event inputs   {len(ports)} bits, {sum(port[3] for port in ports)} endpoints, "
          f"deepest {deepest[0][2]} cells")
    print(f"               {len(open_bits)} bits reach an output or another unit before a flop")
    for port, slack, cells, count, outputs, outside in open_bits[:10]:
        print(f"{slack:>9.1f} {cells:>5} {count:>6}  {port} "
              f"({outputs} to outputs, {outside} outside the unit)")
    print("deepest        slack cells endpoints")
    for port, slack, cells, count, _, _ in deepest:
        print(f"{slack:>9.1f} {cells:>5} {count:>6}  {port}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
