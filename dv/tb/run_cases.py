#!/usr/bin/env python3
import argparse
import concurrent.futures
import pathlib
import subprocess
import sys


# Figures printed as the worst over all cases, by the field that holds them
KEYS = {"first_delta": "cycles", "chain": "cycles", "max_delta_error": "error", "slide": "cycles",
        "guard_slots": "value"}
UNITS = {"first_delta": "cycles", "slide": "cycles", "guard_slots": "slots left empty"}


def read_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip() or "no reason given"
    return known


def judge(name, log, code):
    text = log.read_text(errors="replace").splitlines() if log.exists() else []
    passed = code == 0 and f"RESULT PASS {name}" in text
    first = next((line for line in text
                  if line.startswith("FAIL") or "%Error" in line or "%Fatal" in line), None)
    if not passed and first is None:
        first = f"exit code {code}, no result line"
    return passed, first, log


# The exit code is kept beside the log, so that a run made for coverage can be
# judged again later exactly as it was judged then.
def run_case(binary, cases, logs, name, plusargs, timeout):
    log = logs / f"{name}.log"
    status = logs / f"{name}.exit"
    status.unlink(missing_ok=True)
    command = [str(binary), f"+case={name}", f"+cases={cases}", *plusargs]
    try:
        with log.open("w") as out:
            code = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        status.write_text(f"timeout {timeout}\n")
        return False, f"no result within {timeout} s of wall clock", log
    status.write_text(f"{code}\n")
    return judge(name, log, code)


def logged(binary, cases, logs, name):
    log = logs / f"{name}.log"
    status = logs / f"{name}.exit"
    if not status.exists() or not log.exists():
        return "no run of this case in the logs"
    newest = max(path.stat().st_mtime for path in (binary, cases / f"{name}.stim"))
    if status.stat().st_mtime < newest:
        return "the logged run is older than the binary or the case"
    return None


def read_case(binary, cases, logs, name):
    log = logs / f"{name}.log"
    status = logs / f"{name}.exit"
    problem = logged(binary, cases, logs, name)
    if problem:
        return False, problem, log
    words = status.read_text().split()
    if words[:1] == ["timeout"]:
        return False, f"no result within {words[1]} s of wall clock", log
    try:
        code = int(words[0])
    except (IndexError, ValueError):
        return False, f"unreadable exit code in {status}", log
    return judge(name, log, code)


def print_figures(names, logs):
    worst = {}
    chains = {}
    for name in names:
        log = logs / f"{name}.log"
        if not log.exists():
            continue
        for line in log.read_text(errors="replace").splitlines():
            fields = line.split()
            if len(fields) < 3 or fields[0] != "figure":
                continue
            kind = fields[1]
            values = dict(field.split("=", 1) for field in fields[2:] if "=" in field)
            key = KEYS.get(kind)
            if key is None or key not in values:
                continue
            try:
                value = float(values[key])
            except ValueError:
                continue
            if kind not in worst or value > worst[kind][0]:
                worst[kind] = (value, name)
            if kind == "chain":
                chains[name] = max(value, chains.get(name, 0.0))
    for kind, (value, name) in sorted(worst.items()):
        if kind != "chain":
            shown = f"{value:.3e}" if kind == "max_delta_error" else f"{value:.0f} {UNITS[kind]}"
            print(f"worst {kind} {shown} ({name})")
    for name in sorted(chains):
        print(f"worst chain {chains[name]:.0f} cycles ({name})")


def main():
    parser = argparse.ArgumentParser(description="Run every top-level case.")
    parser.add_argument("--binary", type=pathlib.Path, required=True)
    parser.add_argument("--cases", type=pathlib.Path, required=True)
    parser.add_argument("--known", type=pathlib.Path, required=True)
    parser.add_argument("--logs", type=pathlib.Path, required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--from-logs", action="store_true",
                        help="judge the runs already in --logs, made by --binary")
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()

    names = sorted(path.stem for path in args.cases.glob("*.stim"))
    known = read_known(args.known)
    args.logs.mkdir(parents=True, exist_ok=True)
    if not names:
        print(f"no cases in {args.cases}")
        print("0 passed, 1 failed")
        return 1

    # Longest stimulus first, so that the long cases do not start last
    passed = failed = known_failed = 0
    cases = args.cases.resolve()
    order = sorted(names, key=lambda name: -(cases / f"{name}.stim").stat().st_size)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        if args.from_logs:
            started = {name: pool.submit(read_case, args.binary, cases, args.logs, name)
                       for name in order}
        else:
            started = {name: pool.submit(run_case, args.binary, cases, args.logs, name,
                                         args.plusargs, args.timeout) for name in order}
        runs = [started[name] for name in names]
        for name, run in zip(names, runs):
            ok, first, log = run.result()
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

    if args.from_logs:
        names = [name for name in names if not logged(args.binary, cases, args.logs, name)]
    print_figures(names, args.logs)
    if known_failed:
        print(f"{known_failed} known issues failed as listed, not counted as failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
