#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

STAGE_LOGS = [
    ("synth", "1_"),
    ("floorplan", "2_"),
    ("place", "3_"),
    ("cts", "4_"),
    ("global route", "5_1_"),
    ("detail route", "5_2_"),
    ("finish", ("5_3_", "6_")),
]
TIME_LINE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                       r"Peak memory: (\d+)KB")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def signoff(path, required):
    text = read(path)
    figures = {}
    timing = {}
    ports = {}
    unrouted = []
    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "timing" and len(words) == 7:
            corner, check = words[1], words[2]
            timing[(corner, check)] = (float(words[4]), float(words[6]))
        elif words[0] == "ports" and len(words) == 7 and words[3] == "inputs" and words[5] == "outputs":
            corner, check = words[1], words[2]
            if "none" in (words[4], words[6]):
                raise ReportError(f"{path} has no timed {check} path at the ports at {corner}: {line}")
            ports[(corner, check)] = (float(words[4]), float(words[6]))
        elif words[0] == "unrouted" and len(words) == 2:
            unrouted.append(words[1])
        elif len(words) == 2:
            figures[words[0]] = float(words[1])
        else:
            raise ReportError(f"cannot read line of {path}: {line}")
    for key in ("cells", "macros", "cell_area", "macro_area", "core_area", "die_area",
                "utilization", "nets", "routed_nets"):
        if key not in figures:
            raise ReportError(f"{path} has no {key}")
    corners = sorted({corner for corner, _ in timing})
    for corner in required:
        if corner not in corners:
            raise ReportError(f"{path} has no timing at {corner}")
    for corner in corners:
        for check in ("setup", "hold"):
            if (corner, check) not in timing:
                raise ReportError(f"{path} has no {check} timing at {corner}")
            if (corner, check) not in ports:
                raise ReportError(f"{path} has no {check} timing at the ports at {corner}")
    return figures, timing, ports, corners, unrouted


def drc_count(reports, logs):
    # The router's own count must agree with its violation report
    text = read(logs / "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)", text)
    if not counts:
        raise ReportError("no violation count in 5_2_route.log")
    logged = int(counts[-1])
    listed = len(re.findall(r"^\s*violation type:", read(reports / "5_route_drc.rpt"), re.M))
    if listed != logged:
        raise ReportError(f"router logged {logged} violations and 5_route_drc.rpt lists {listed}")
    return logged


def clock_text(seconds):
    minutes, rest = divmod(int(round(seconds)), 60)
    hours, minutes = divmod(minutes, 60)
    return f"{hours}:{minutes:02d}:{rest:02d}"


def stage_times(logs):
    steps = sorted(path for path in logs.glob("[0-9]_*.log") if not path.name.endswith(".tmp.log"))
    rows = []
    for stage, prefixes in STAGE_LOGS:
        paths = [path for path in steps if path.name.startswith(prefixes)]
        if not paths:
            raise ReportError(f"no {stage} log in {logs}")
        seconds = 0.0
        peak = 0
        for path in paths:
            found = TIME_LINE.findall(path.read_text(errors="replace"))
            if not found:
                raise ReportError(f"no run time in {path}")
            for hours, minutes, secs, kbytes in found:
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak = max(peak, int(kbytes))
        rows.append((stage, seconds, peak / 1024 / 1024))
    return rows


def ram_table(reports, after):
    rams = {}
    for stage in ("synth", after):
        lines = read(reports / f"ram_paths_{stage}.rpt").splitlines()
        if len(lines) < 2:
            raise ReportError(f"ram_paths_{stage}.rpt lists no RAM")
        for line in lines[1:]:
            words = line.split()
            if len(words) != 9 or words[0] != stage:
                raise ReportError(f"cannot read line of ram_paths_{stage}.rpt: {line}")
            rams.setdefault(words[1], {})[stage] = words[2:]
    return rams


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--time", type=Path, help="/usr/bin/time -v record of the flow run")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"],
                        help="corners that the signoff report must time")
    parser.add_argument("--ram", action="store_true",
                        help="also print the RAM slacks before placement and after routing")
    parser.add_argument("--ram-after", choices=("grt", "final"), default="final",
                        help="stage compared with the one before placement")
    args = parser.parse_args()

    try:
        figures, timing, ports, corners, unrouted = signoff(args.reports / "6_signoff.rpt", args.corners)
        drc = drc_count(args.reports, args.logs)
        stages = stage_times(args.logs)
        rams = ram_table(args.reports, args.ram_after) if args.ram else {}
        wall = None
        if args.time:
            match = re.search(r"Elapsed \(wall clock\) time.*: (?:(\d+):)?(\d+):([\d.]+)",
                              read(args.time))
            if not match:
                raise ReportError(f"no wall time in {args.time}")
            wall = int(match[1] or 0) * 3600 + int(match[2]) * 60 + float(match[3])
    except (ReportError, ValueError) as error:
        print(f"pnr_report: {error}")
        return 2

    # DESIGN
    print("== LAYOUT")
    print(f"{'cells':<24}{int(figures['cells']):>12,}")
    print(f"{'macros':<24}{int(figures['macros']):>12,}")
    print(f"{'cell area (um2)':<24}{figures['cell_area']:>12,.1f}")
    print(f"{'macro area (um2)':<24}{figures['macro_area']:>12,.1f}")
    print(f"{'core area (um2)':<24}{figures['core_area']:>12,.1f}")
    print(f"{'die area (um2)':<24}{figures['die_area']:>12,.1f}")
    print(f"{'utilization (%)':<24}{figures['utilization']:>12.1f}")
    print(f"{'routed nets':<24}{int(figures['routed_nets']):>12,} of {int(figures['nets']):,}")
    print(f"{'router DRC violations':<24}{drc:>12,}")
    for name in unrouted:
        print(f"unrouted {name}")

    # TIMING
    print("== TIMING (ps)")
    print(f"{'corner':<8}{'setup WNS':>12}{'setup TNS':>12}{'hold WNS':>12}{'hold TNS':>12}")
    for corner in corners:
        setup, hold = timing[(corner, "setup")], timing[(corner, "hold")]
        print(f"{corner:<8}{min(setup[0], 0.0):>12.1f}{setup[1]:>12.1f}"
              f"{min(hold[0], 0.0):>12.1f}{hold[1]:>12.1f}")
    print(f"{'corner':<8}{'setup worst':>12}{'hold worst':>12}")
    for corner in corners:
        print(f"{corner:<8}{timing[(corner, 'setup')][0]:>12.1f}{timing[(corner, 'hold')][0]:>12.1f}")

    print(f"{'corner':<8}{'check':<8}{'from inputs':>12}{'to outputs':>12}")
    for corner in corners:
        for check in ("setup", "hold"):
            inputs, outputs = ports[(corner, check)]
            print(f"{corner:<8}{check:<8}{inputs:>12.1f}{outputs:>12.1f}")

    # RUN TIME
    print("== STAGES")
    for stage, seconds, peak in stages:
        print(f"{stage:<16}{clock_text(seconds):>10}{peak:>8.2f} GB")
    if wall is not None:
        print(f"{'flow wall time':<16}{clock_text(wall):>10}")

    # After the clock tree an arrival also holds the clock insertion delay, so
    # the two stages are compared by slack.
    if rams:
        print(f"== RAM SLACKS AT WC (ps, synth / {args.ram_after})")
        print(f"{'RAM':<56}{'tiles':>6}{'read data':>20}{'address':>20}{'write data':>20}")
        for ram in sorted(rams):
            stages_seen = rams[ram]
            if set(stages_seen) != {"synth", args.ram_after}:
                print(f"pnr_report: {ram} is not in both RAM reports")
                return 2
            synth, final = stages_seen["synth"], stages_seen[args.ram_after]
            if "-" in synth or "-" in final:
                print(f"pnr_report: {ram} has a RAM path without timing")
                return 2
            cells = [f"{synth[index]} / {final[index]}" for index in (2, 4, 6)]
            print(f"{ram:<56}{final[0]:>6}{cells[0]:>20}{cells[1]:>20}{cells[2]:>20}")

    # CLOSURE
    failures = []
    if figures["routed_nets"] != figures["nets"] or unrouted:
        failures.append(f"{int(figures['nets'] - figures['routed_nets'])} nets not routed")
    if drc:
        failures.append(f"{drc} router DRC violations")
    for corner in corners:
        for check in ("setup", "hold"):
            worst, tns = timing[(corner, check)]
            if worst < 0 or tns < 0:
                failures.append(f"{check} slack {worst:.1f} ps at {corner}")
            if min(ports[(corner, check)]) < 0:
                failures.append(f"{check} slack {min(ports[(corner, check)]):.1f} ps at the ports at {corner}")
    if failures:
        print("pnr: FAILED, " + ", ".join(failures))
        return 1
    print("pnr: passed, every net routed, no DRC violation, no negative slack at "
          + " or ".join(corners))
    return 0


if __name__ == "__main__":
    sys.exit(main())
