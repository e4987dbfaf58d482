#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import resource
import signal
import subprocess
import sys
import time


# Figures printed as the worst over all cases, by the field that holds them
KEYS = {"first_delta": "cycles", "chain": "cycles", "max_delta_error": "error", "slide": "cycles",
        "guard_slots": "value"}
UNITS = {"first_delta": "cycles", "slide": "cycles", "guard_slots": "slots left empty"}

# A case is held to its own processor time, which a loaded machine does not
# stretch. The wall-clock limit only catches a child that stops using the
# processor without exiting, so it is set far above the processor limit.
CPU_LIMIT = 900
WALL_FACTOR = 4
CPU_GRACE = 10  # SIGXCPU first, SIGKILL this much later
CLOCKS = {"cpu": "processor-time", "wall": "wall-clock"}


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
        if code < 0:
            first = f"stopped by {signal.Signals(-code).name}, no result line"
        else:
            first = f"exit code {code}, no result line"
    return passed, first, log


def limit_line(kind, seconds):
    return f"FAIL {CLOCKS[kind]} limit of {seconds} s reached, case stopped"


# Reap the child with wait4 to get its own processor time. It is polled rather
# than waited on, so that the wall-clock kill can only reach a child that has
# not been reaped yet and whose process id is therefore still its own.
def watch(child, cpu_limit, wall_limit):
    try:
        resource.prlimit(child.pid, resource.RLIMIT_CPU, (cpu_limit, cpu_limit + CPU_GRACE))
    except ProcessLookupError:
        pass
    deadline = time.monotonic() + wall_limit
    pause = 0.01
    late = False
    while True:
        pid, state, usage = os.wait4(child.pid, os.WNOHANG)
        if pid:
            break
        if time.monotonic() > deadline:
            late = True
            os.kill(child.pid, signal.SIGKILL)
            pid, state, usage = os.wait4(child.pid, 0)
            break
        time.sleep(pause)
        pause = min(2 * pause, 0.5)
    child.returncode = os.waitstatus_to_exitcode(state)
    cpu = usage.ru_utime + usage.ru_stime
    if late:
        limit = "wall"
    elif child.returncode == -signal.SIGXCPU or cpu >= cpu_limit:
        limit = "cpu"
    else:
        limit = None
    return child.returncode, limit, cpu


def read_status(status):
    try:
        return dict(field.split("=", 1) for field in status.read_text().split())
    except ValueError:
        return {}


def verdict(name, log, status):
    fields = read_status(status)
    if "limit" in fields:
        return False, limit_line(fields["limit"], fields.get("seconds", "?")), log
    try:
        code = int(fields["code"])
    except (KeyError, ValueError):
        return False, f"unreadable exit code in {status}", log
    return judge(name, log, code)


# Plusargs of one case, such as the strike that the bound checker follows
def case_plusargs(cases, name):
    path = cases / f"{name}.args"
    if not path.exists():
        return []
    return [word for line in path.read_text().splitlines() if not line.startswith("#") for word in line.split()]


# The exit code is kept beside the log, so that a run made for coverage can be
# judged again later exactly as it was judged then.
def run_case(binary, cases, logs, name, plusargs, cpu_limit=CPU_LIMIT, wall_limit=None):
    wall_limit = wall_limit or WALL_FACTOR * cpu_limit
    log = logs / f"{name}.log"
    status = logs / f"{name}.exit"
    status.unlink(missing_ok=True)
    command = [str(binary), f"+case={name}", f"+cases={cases}", *plusargs, *case_plusargs(cases, name)]
    start = time.monotonic()
    with log.open("w") as out:
        child = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT)
        code, limit, cpu = watch(child, cpu_limit, wall_limit)
    wall = time.monotonic() - start

    times = f"cpu={cpu:.1f} wall={wall:.1f}"
    if limit:
        seconds = cpu_limit if limit == "cpu" else wall_limit
        with log.open("a") as out:
            out.write(f"{limit_line(limit, seconds)} ({cpu:.1f} s processor, {wall:.1f} s wall)\n")
        status.write_text(f"limit={limit} seconds={seconds} {times}\n")
    else:
        status.write_text(f"code={code} {times}\n")
    return verdict(name, log, status)


# Cases listed in long_cases.txt start first, in its order, because their
# stimulus is short for their run time. The rest follow, longest stimulus first.
LONG_CASES = pathlib.Path(__file__).resolve().parents[1] / "tests" / "long_cases.txt"


def run_order(names, cases, suffix=".stim", listed=LONG_CASES):
    first = []
    if listed.exists():
        first = [line.split()[0] for line in listed.read_text().splitlines()
                 if line.strip() and not line.startswith("#")]
    first = [name for name in first if name in names]
    rest = sorted(set(names) - set(first), key=lambda name: -(cases / f"{name}{suffix}").stat().st_size)
    return first + rest


# The files of a case that a logged run must be newer than
CASE_FILES = (".stim", ".args")


def logged(binary, cases, logs, name, case_files=CASE_FILES):
    log = logs / f"{name}.log"
    status = logs / f"{name}.exit"
    if not status.exists() or not log.exists():
        return "no run of this case in the logs"
    inputs = [binary, *(cases / f"{name}{suffix}" for suffix in case_files)]
    newest = max(path.stat().st_mtime for path in inputs if path.exists())
    if status.stat().st_mtime < newest:
        return "the logged run is older than the binary or the case"
    return None


def read_case(binary, cases, logs, name, case_files=CASE_FILES):
    log = logs / f"{name}.log"
    problem = logged(binary, cases, logs, name, case_files)
    if problem:
        return False, problem, log
    return verdict(name, log, logs / f"{name}.exit")


def print_times(names, logs):
    times = {}
    for name in names:
        fields = read_status(logs / f"{name}.exit")
        try:
            times[name] = (float(fields["cpu"]), float(fields["wall"]))
        except (KeyError, ValueError):
            continue
    if times:
        name = max(times, key=lambda name: times[name][0])
        cpu, wall = times[name]
        print(f"longest case {name}, {cpu:.0f} s of processor time and {wall:.0f} s of wall time")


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
    parser.add_argument("--cpu-limit", type=int, default=CPU_LIMIT,
                        help="processor seconds allowed to each case")
    parser.add_argument("--wall-limit", type=int,
                        help=f"wall-clock seconds allowed to each case, {WALL_FACTOR} times "
                             "the processor limit unless given")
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

    passed = failed = known_failed = 0
    cases = args.cases.resolve()
    order = run_order(names, cases)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        if args.from_logs:
            started = {name: pool.submit(read_case, args.binary, cases, args.logs, name)
                       for name in order}
        else:
            started = {name: pool.submit(run_case, args.binary, cases, args.logs, name,
                                         args.plusargs, args.cpu_limit, args.wall_limit)
                       for name in order}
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
    print_times(names, args.logs)
    if known_failed:
        print(f"{known_failed} known issues failed as listed, not counted as failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
