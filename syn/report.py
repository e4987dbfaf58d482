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
    for marker in ("== SUMMARY", "== GROUPS", "== PATHS", "== PORTS", "== END"):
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

    section = text.split("== PATHS", 1)[1].split("== PORTS", 1)[0]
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

    section = text.split("== PORTS", 1)[1].split("== END", 1)[0]
    ports = []
    for line in section.splitlines()[2:]:
        fields = line.split()
        if len(fields) != 6:
            raise ReportError(f"sta report: bad port line '{line}'")
        slack = float("inf") if fields[1] == "inf" else float(fields[1])
        ports.append((fields[0], slack, *[int(field) for field in fields[2:]]))
    return totals, groups, paths, ports


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stat", required=True, help="synth_stat.txt of the flow")
    parser.add_argument("--sta", required=True, help="report written by sta.tcl")
    parser.add_argument("--top", default="qlb_top")
    parser.add_argument("--paths", type=int, default=20, help="worst paths to list")
    args = parser.parse_args()

    try:
        total, types = parse_stat(read(args.stat), args.top)
        totals, groups, paths, ports = parse_sta(read(args.sta))
    except (ReportError, ValueError) as err:
        print(f"report: {err}", file=sys.stderr)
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
    print(f"fanout nets    {totals['fanout_nets']} timed as buffered (over 32 loads), "
          f"{totals['fanout_missed']} not found")

    print()
    print(f"{'group':<14} {'worst':>9} {'tns':>12} {'failing':>8}")
    for group, slack, group_tns, failing in groups:
        print(f"{group:<14} {slack:>9.1f} {group_tns:>12.1f} {failing:>8}")

    print()
    print(f"{'slack':>9} {'cells':>5} {'fanout':>6}  startpoint -> endpoint")
    for group, slack, cells, fanout, start, end in sorted(paths, key=lambda p: p[1])[: args.paths]:
        print(f"{slack:>9.1f} {cells:>5} {fanout:>6}  {start} -> {end}")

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
