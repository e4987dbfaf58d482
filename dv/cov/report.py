#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import importlib.util
import pathlib
import re
import subprocess
import sys

RUNNER = pathlib.Path(__file__).resolve().parents[1] / "tb" / "run_cases.py"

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
    # Keys and values of a point are separated by \x01 and \x02. Only the
    # header comment and point lines are expected.
    points = []
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        body, _, count = text[3:].rpartition("' ")
        if not text.startswith("C '") or not count.isdigit():
            raise SystemExit(f"{path}:{number}: unparsed line, coverage FAILED")
        keys = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        points.append((keys, int(count)))
    return points


def read_cover_known(path):
    if not path.exists():
        raise SystemExit(f"{path} not found, coverage FAILED")
    known = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        name, _, reason = text.partition(" ")
        if not reason.strip():
            raise SystemExit(f"{path}:{number}: expected 'cover point reason'")
        known[name] = {"where": f"{path.name}:{number}", "reason": reason.strip()}
    return known


# Labels of the checker source, so that a cover point the build lost is missed
def cover_names(path):
    names, continued, label = [], False, ""
    for text in path.read_text().splitlines():
        inside, continued = continued or text.lstrip().startswith("`define"), text.endswith("\\")
        if inside:
            continue
        match = (re.match(r"\s*`QLB_COVER\((\w+),", text)
                 or re.match(r"\s*(\w+)\s*:\s*cover property", text))
        if match:
            names.append(match.group(1))
        elif label and re.match(r"\s*cover property", text):
            names.append(label)
        label = (re.fullmatch(r"\s*(\w+)\s*:\s*", text) or [None, ""])[1]
    return names


def user_points(path, source):
    counts = {}
    for keys, count in read_points(path):
        if keys.get("t") != "user" or pathlib.Path(keys.get("f", "")).resolve() != source:
            continue
        name = keys.get("o", "")
        counts[name] = counts.get(name, 0) + count
    return counts


# A case runner gives read_known and run_case, and CASE_SUFFIX when its
# stimulus files are not .stim
def load_runner(path):
    path = path.resolve()
    if not path.exists():
        raise SystemExit(f"{path} not found, coverage FAILED")
    sys.path.insert(0, str(path.parent))
    spec = importlib.util.spec_from_file_location(path.stem, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def listed_files(path):
    if not path.exists():
        raise SystemExit(f"{path} not found, coverage FAILED")
    files = set()
    for text in path.read_text().splitlines():
        text = text.split("//")[0].strip()
        if text and not text.startswith(("+", "-")):
            files.add((path.parent / text).resolve())
    if not files:
        raise SystemExit(f"{path} lists no file, coverage FAILED")
    return files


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
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL and the cover points.")
    parser.add_argument("--binary", type=pathlib.Path, required=True)
    parser.add_argument("--cases", type=pathlib.Path, required=True)
    parser.add_argument("--known", type=pathlib.Path, required=True)
    parser.add_argument("--exclude", type=pathlib.Path, required=True)
    parser.add_argument("--rtl", type=pathlib.Path, required=True,
                        help="folder whose sources are counted")
    parser.add_argument("--root", type=pathlib.Path,
                        help="folder that file names and exclusion patterns are relative to, "
                             "the parent of --rtl unless given")
    parser.add_argument("--files", type=pathlib.Path,
                        help="file list (.f) that limits the sources counted under --rtl")
    parser.add_argument("--runner", type=pathlib.Path, default=RUNNER,
                        help="case runner module, the top-level testbench's unless given")
    parser.add_argument("--build", type=pathlib.Path, required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--cover", type=pathlib.Path, required=True)
    parser.add_argument("--cover-known", type=pathlib.Path, required=True)
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()

    rules = read_exclusions(args.exclude)
    cover_known = read_cover_known(args.cover_known)
    cover_source = args.cover.resolve()
    planned = cover_names(cover_source)
    if not planned:
        print(f"no cover points in {args.cover}, coverage FAILED")
        return 1
    runner = load_runner(args.runner)
    suffix = getattr(runner, "CASE_SUFFIX", ".stim")
    rtl = args.rtl.resolve()
    root = args.root.resolve() if args.root else rtl.parent
    counted = listed_files(args.files) if args.files else None
    data = args.build / "data"
    logs = args.build / "logs"
    for folder in (data, logs):
        folder.mkdir(parents=True, exist_ok=True)
        for old in folder.iterdir():
            old.unlink()

    # RUN CASES
    names = sorted(path.stem for path in args.cases.glob(f"*{suffix}"))
    if not names:
        print(f"no cases in {args.cases}, coverage FAILED")
        return 1
    known = runner.read_known(args.known)
    # The longest cases start first, by the runner's own order when it has one
    if hasattr(runner, "run_order"):
        order = runner.run_order(names, args.cases, suffix)
    else:
        order = sorted(names, key=lambda name: -(args.cases / f"{name}{suffix}").stat().st_size)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = {name: pool.submit(runner.run_case, args.binary, args.cases.resolve(), logs,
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
        if counted is not None and source not in counted:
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

    # COVER POINTS
    totals = user_points(merged, cover_source)
    reached = {name: 0 for name in totals}
    hitters = {name: [] for name in totals}
    for dat in merged_cases:
        for name, count in user_points(dat, cover_source).items():
            reached[name] = reached.get(name, 0) + (count > 0)
            if count:
                hitters.setdefault(name, []).append(dat.stem)
    with (args.build / "cover_cases.txt").open("w") as out:
        for name in planned:
            out.write(f"{name} {' '.join(sorted(hitters.get(name, []))) or '-'}\n")
    print()
    print(f"{'cover point':34} {'hits':>10} {'cases':>6}  status")
    cover_failed = []
    for name in planned:
        if name not in totals:
            print(f"{name:34} {'-':>10} {'-':>6}  not in the coverage data")
            cover_failed.append(name)
        elif totals[name]:
            note = "  (hit, its cover_known entry can go)" if name in cover_known else ""
            print(f"{name:34} {totals[name]:>10} {reached[name]:>6}  hit{note}")
        elif name in cover_known:
            print(f"{name:34} {0:>10} {0:>6}  known: {cover_known[name]['reason']}")
        else:
            print(f"{name:34} {0:>10} {0:>6}  MISSED")
            cover_failed.append(name)
    hit = sum(1 for name in planned if totals.get(name))
    print(f"{len(planned)} cover points, {hit} hit, "
          f"{sum(1 for name in planned if name in cover_known and not totals.get(name))} known misses")
    print(f"cases that reach each cover point in {args.build / 'cover_cases.txt'}")

    # VERDICT
    status = 0
    for name, entry in cover_known.items():
        if name not in planned:
            print(f"{entry['where']} names no cover point, coverage FAILED")
            status = 1
    for name in sorted(set(totals) - set(planned)):
        print(f"cover point {name} is in the data but not in {args.cover.name}, coverage FAILED")
        status = 1
    if cover_failed:
        print(f"{len(cover_failed)} cover points not hit or not in the data, coverage FAILED")
        status = 1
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
