#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import pathlib
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "tb"))
import run_cases  # noqa: E402

KINDS = ("line", "branch")
REGION = "ifndef-SYNTHESIS"


def synthesis_off(path):
    # Line ranges of `ifndef SYNTHESIS blocks, nested conditionals counted.
    ranges, stack = [], []
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        word = text.strip().split(None, 1)
        word = word[0] if word else ""
        if word in ("`ifdef", "`ifndef"):
            stack.append(number if text.split()[1:2] == ["SYNTHESIS"] and word == "`ifndef"
                         else None)
        elif word == "`endif" and stack:
            start = stack.pop()
            if start:
                ranges.append((start, number))
    return ranges


def read_exclusions(path):
    if not path.exists():
        raise SystemExit(f"{path} not found, coverage FAILED")
    rules = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 3)
        if len(fields) < 4:
            raise SystemExit(f"{path}:{number}: expected 'file lines kind reason'")
        pattern, lines, kind, reason = fields
        if kind not in (*KINDS, "*"):
            raise SystemExit(f"{path}:{number}: kind must be line, branch or *")
        if lines == REGION:
            span = None
        else:
            first, _, last = lines.partition("-")
            span = (int(first), int(last or first))
        rules.append({"where": f"{path.name}:{number}", "pattern": pattern, "span": span,
                      "kind": kind, "reason": reason, "used": 0})
    return rules


def read_points(path):
    # Keys and values of a point are separated by \x01 and \x02.
    points = []
    for text in path.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        body, _, count = text[3:].rpartition("' ")
        keys = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        points.append((keys, int(count)))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def cell(hits, points):
    if not points:
        return "-"
    return f"{hits:>5}/{points:<5} {percent(hits, points):5.1f}%"


def inside(rule, line, regions):
    spans = [rule["span"]] if rule["span"] else regions
    return any(first <= line <= last for first, last in spans)


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL.")
    parser.add_argument("--binary", type=pathlib.Path, required=True)
    parser.add_argument("--cases", type=pathlib.Path, required=True)
    parser.add_argument("--known", type=pathlib.Path, required=True)
    parser.add_argument("--exclude", type=pathlib.Path, required=True)
    parser.add_argument("--rtl", type=pathlib.Path, required=True)
    parser.add_argument("--build", type=pathlib.Path, required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()

    rules = read_exclusions(args.exclude)
    rtl = args.rtl.resolve()
    root = rtl.parent
    data = args.build / "data"
    logs = args.build / "logs"
    for folder in (data, logs):
        folder.mkdir(parents=True, exist_ok=True)
        for old in folder.iterdir():
            old.unlink()

    # RUN CASES
    names = sorted(path.stem for path in args.cases.glob("*.stim"))
    if not names:
        print(f"no cases in {args.cases}, coverage FAILED")
        return 1
    known = run_cases.read_known(args.known)
    # Longest stimulus first, so that the long cases do not start last
    order = sorted(names, key=lambda name: -(args.cases / f"{name}.stim").stat().st_size)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = {name: pool.submit(run_cases.run_case, args.binary, args.cases.resolve(), logs,
                                  name, [*args.plusargs,
                                         f"+verilator+coverage+file+{data / name}.dat"],
                                  args.timeout)
                for name in order}
    merged_cases, failed = [], []
    for name in names:
        ok, first, log = runs[name].result()
        dat = data / f"{name}.dat"
        if ok and dat.exists():
            merged_cases.append(dat)
        elif name in known:
            print(f"known  {name}  not merged, {known[name]}  ({log}: {first})")
        else:
            failed.append(name)
            print(f"fail   {name}  {first or 'no coverage data written'}  ({log})")
    print(f"{len(merged_cases)} of {len(names)} cases passed and are merged")

    # MERGE
    merged = args.build / "merged.dat"
    command = ["verilator_coverage", "--write", str(merged), *map(str, merged_cases)]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode or not merged.exists():
        print(result.stdout + result.stderr)
        print("verilator_coverage could not merge the data, coverage FAILED")
        return 1
    annotated = args.build / "annotated"
    subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1",
                    str(merged)], capture_output=True, text=True)

    # COUNT RTL POINTS
    files = {}
    regions = {}
    excluded = 0
    missed = []
    for keys, count in read_points(merged):
        kind = keys.get("t")
        source = pathlib.Path(keys.get("f", "")).resolve()
        if kind not in KINDS or not source.is_relative_to(rtl):
            continue
        name = str(source.relative_to(root))
        line = int(keys.get("l", 0))
        if source not in regions:
            regions[source] = synthesis_off(source)
        rule = next((rule for rule in rules
                     if fnmatch.fnmatch(name, rule["pattern"]) and rule["kind"] in (kind, "*")
                     and inside(rule, line, regions[source])), None)
        if rule:
            rule["used"] += 1
            excluded += 1
            continue
        entry = files.setdefault(name, {k: [0, 0] for k in KINDS})
        entry[kind][0] += 1
        entry[kind][1] += count > 0
        if not count:
            missed.append((name, line, kind, keys.get("o", ""), keys.get("h", "")))

    # REPORT
    print()
    print(f"{'RTL file':36} {'lines':>19} {'branches':>19}")
    total = {k: [0, 0] for k in KINDS}
    for name in sorted(files):
        cells = []
        for kind in KINDS:
            points, hits = files[name][kind]
            total[kind][0] += points
            total[kind][1] += hits
            cells.append(cell(hits, points))
        print(f"{name:36} {cells[0]:>19} {cells[1]:>19}")
    cells = [cell(hits, points) for points, hits in (total[k] for k in KINDS)]
    print(f"{'total':36} {cells[0]:>19} {cells[1]:>19}")
    points = sum(total[k][0] for k in KINDS)
    hits = sum(total[k][1] for k in KINDS)
    print(f"{points} points, {hits} hit, {excluded} excluded by {args.exclude.name}")

    with (args.build / "uncovered.txt").open("w") as out:
        for name, line, kind, comment, scope in sorted(missed):
            out.write(f"{name}:{line} {kind} {comment} {scope}\n")
    print(f"uncovered points in {args.build / 'uncovered.txt'}, annotated sources in {annotated}")

    # VERDICT
    status = 0
    for rule in rules:
        if not rule["used"]:
            print(f"exclusion {rule['where']} matches no point, coverage FAILED")
            status = 1
    if failed:
        print(f"{len(failed)} failing cases are not merged, coverage FAILED")
        status = 1
    for kind in KINDS:
        figure = percent(total[kind][1], total[kind][0])
        if not total[kind][0]:
            print(f"no {kind} points found under {rtl}, coverage FAILED")
            status = 1
        elif figure < args.target:
            print(f"{kind} coverage {figure:.1f}% is below {args.target:g}%, coverage FAILED")
            status = 1
        else:
            print(f"{kind} coverage {figure:.1f}% meets {args.target:g}%")
    return status


if __name__ == "__main__":
    sys.exit(main())
