#!/usr/bin/env python3
import argparse
import concurrent.futures
import pathlib
import sys

# The known-issue list, the verdict of a log and the limits of a child are
# those of the block's own case runner
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "tb"))
import run_cases
from run_cases import WALL_FACTOR, read_known


# Figures where a lower value is the worse one
LOW_IS_WORSE = {"event_rate"}

# A case is held to its own processor time, which a loaded machine does not
# stretch. The wall-clock limit only catches a child that stops using the
# processor without exiting, so it is set far above the processor limit.
CPU_LIMIT = 600
CASE_SUFFIX = ".fh"
CASE_FILES = (".fh", ".exp")


# The exit code goes beside the log, as the block's runner keeps it, so that a
# coverage run can be judged again from its logs
def run_case(binary, cases, logs, name, plusargs, cpu_limit=CPU_LIMIT, wall_limit=None):
    log = logs / f"{name}.log"
    (logs / f"{name}.exit").unlink(missing_ok=True)
    if not (cases / f"{name}.exp").exists():
        log.write_text(f"FAIL no expected file {name}.exp\n")
        return False, f"FAIL no expected file {name}.exp", log
    return run_cases.run_case(binary, cases, logs, name, plusargs, cpu_limit, wall_limit)


def logged(binary, cases, logs, name):
    return run_cases.logged(binary, cases, logs, name, CASE_FILES)


def read_case(binary, cases, logs, name):
    return run_cases.read_case(binary, cases, logs, name, CASE_FILES)


def print_figures(names, logs):
    worst = {}
    for name in names:
        log = logs / f"{name}.log"
        if not log.exists():
            continue
        for line in log.read_text(errors="replace").splitlines():
            fields = line.split()
            if len(fields) != 3 or fields[0] != "measure":
                continue
            try:
                value = float(fields[2])
            except ValueError:
                continue
            kind = fields[1]
            lower = kind in LOW_IS_WORSE
            if kind not in worst or (value < worst[kind][0] if lower else value > worst[kind][0]):
                worst[kind] = (value, name)
    for kind, (value, name) in sorted(worst.items()):
        print(f"worst {kind} {value:g} ({name})")


def main():
    parser = argparse.ArgumentParser(description="Run every feed handler case.")
    parser.add_argument("--binary", type=pathlib.Path, required=True)
    parser.add_argument("--cases", type=pathlib.Path, required=True)
    parser.add_argument("--known", type=pathlib.Path, required=True)
    parser.add_argument("--logs", type=pathlib.Path, required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--cpu-limit", type=int, default=CPU_LIMIT,
                        help="processor seconds allowed to each case")
    parser.add_argument("--from-logs", action="store_true",
                        help="judge the runs already in --logs, made by --binary")
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()

    names = sorted(path.stem for path in args.cases.glob("*.fh"))
    known = read_known(args.known)
    args.logs.mkdir(parents=True, exist_ok=True)
    if not args.binary.exists():
        print(f"no testbench binary {args.binary}")
        print("0 passed, 1 failed")
        return 1
    if not names:
        print(f"no cases in {args.cases}")
        print("0 passed, 1 failed")
        return 1

    # Longest stimulus first, so that the long cases do not start last
    cases = args.cases.resolve()
    order = sorted(names, key=lambda name: -(cases / f"{name}.fh").stat().st_size)
    wall_limit = WALL_FACTOR * args.cpu_limit
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        if args.from_logs:
            started = {name: pool.submit(read_case, args.binary, cases, args.logs, name)
                       for name in order}
        else:
            started = {name: pool.submit(run_case, args.binary, cases, args.logs, name, args.plusargs,
                                         args.cpu_limit, wall_limit)
                       for name in order}
        for name in names:
            ok, first, log = started[name].result()
            if ok:
                passed += 1
                note = "  (listed as a known issue but passes)" if name in known else ""
                print(f"pass   {name}{note}")
            elif name in known:
                known_failed += 1
                print(f"known  {name}  {known[name]}  ({log}: {first})")
            else:
                failed += 1
                print(f"fail   {name}  {first}  ({log})")

    stale = sorted(set(known) - set(names))
    for name in stale:
        print(f"known issue {name} has no case in {args.cases}")
    if args.from_logs:
        names = [name for name in names if not logged(args.binary, cases, args.logs, name)]
    print_figures(names, args.logs)
    if known_failed:
        print(f"{known_failed} known issues failed as listed, not counted as failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
