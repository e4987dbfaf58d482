#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import queue
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

COLUMNS = ["id", "file", "line", "drawn", "logic", "test", "old", "new", "disposition", "note"]

# Unit folder, how to run one size, and the binaries a finished build leaves
SCRIPTS = {"ingress_cfg": ("ingress_cfg", "run.sh"), "order_table": ("order_table", "run.sh"),
           "sched": ("sched", "run.sh"), "sched_pick": ("sched", "run_pick.sh"), "delta": ("delta", "run.sh")}
MAKE_TARGETS = {"ladder": ("ladder", "run_{size}"), "ladder_slide": ("ladder", "run_slide_{size}"),
                "best": ("best", "run_best_{size}"),
                "mid_log": ("best", "run_mid_{size}")}
BINARIES = {"ingress_cfg": ["tb_{size}/tb"], "order_table": ["tb_{size}/tb"], "sched": ["tb_{size}/tb"],
            "sched_pick": ["tb_{size}/tb"],
            "delta": ["obj_mult/tb_mult_bw", "obj_{size}/tb_delta"], "ladder": ["{size}/tb", "{size}/tb_slide"],
            "ladder_slide": ["{size}/tb_slide"],
            "best": ["best_{size}/tb"], "mid_log": ["mid_{size}/tb"]}

# FEED HANDLER TESTS
# Its unit testbenches by folder under dv/fh/unit, and the top-level testbench
# on a list of cases, written as fh_top/name+name
FH_SCRIPTS = {"fh_arb": "arb", "fh_decode": "decode", "fh_cfg": "cfg"}
FH_TOP = "fh_top"
FH_RUN_ARGS = ["+verilator+rand+reset+2", "+verilator+seed+1"]

# Longer tests start first
WEIGHTS = {"ladder_slide": 6, "best": 5, "ladder": 5, "order_table": 4, "sched": 4, "fh_top": 4, "delta": 3,
           "fh_arb": 3, "ingress_cfg": 2, "fh_cfg": 2, "fh_decode": 1}


def kind(test):
    return test.split("/")[0]


def rtl_folder(test):
    return "rtl/fh" if kind(test) in FH_SCRIPTS or kind(test) == FH_TOP else "rtl/units"


def known_test(test):
    if kind(test) == FH_TOP:
        return len(test.split("/")) == 2 and all(test.split("/")[1].split("+"))
    if kind(test) in FH_SCRIPTS:
        return test == kind(test)
    return kind(test) in BINARIES and len(test.split("/")) == 2


# All top-level mutants share one baseline, which runs every case they name
def baseline_key(test, tests):
    if kind(test) != FH_TOP:
        return test
    cases = sorted({case for other in tests if kind(other) == FH_TOP for case in other.split("/")[1].split("+")})
    return FH_TOP + "/" + "+".join(cases)


def read_table(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        row = dict(zip(COLUMNS, line.split("\t")))
        if len(line.split("\t")) != len(COLUMNS):
            sys.exit(f"{path}:{number}: expected {len(COLUMNS)} fields")
        for key in ("old", "new"):
            row[key] = row[key].replace("\\n", "\n").replace("\\t", "\t")
        if row["disposition"] not in ("kill", "waived"):
            sys.exit(f"{path}:{number}: unknown disposition {row['disposition']}")
        if row["disposition"] == "waived" and row["note"] in ("", "-"):
            sys.exit(f"{path}:{number}: a waived mutant needs its reason")
        if not known_test(row["test"]):
            sys.exit(f"{path}:{number}: unknown test {row['test']}")
        rows.append(row)
    if len({row["id"] for row in rows}) != len(rows):
        sys.exit(f"{path}: duplicate mutant id")
    if sum(row["disposition"] == "waived" for row in rows) > 2:
        sys.exit(f"{path}: more than two mutants waived")
    return rows


def make_tree(root, tree, row):
    unit = kind(row["test"])
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(root / "rtl", tree / "rtl")
    if unit == FH_TOP:
        # The testbench binds the formal checkers, which it finds in formal/
        shutil.copytree(root / "dv/fh/tb", tree / "dv/fh/tb")
        shutil.copy(root / "dv/fh/fh.mk", tree / "dv/fh/fh.mk")
        shutil.copytree(root / "formal", tree / "formal", ignore=shutil.ignore_patterns("murphi"))
    elif unit in FH_SCRIPTS:
        folder = FH_SCRIPTS[unit]
        shutil.copytree(root / "dv/fh/unit" / folder, tree / "dv/fh/unit" / folder)
    else:
        folder = MAKE_TARGETS[unit][0] if unit in MAKE_TARGETS else SCRIPTS[unit][0]
        shutil.copytree(root / "dv/unit" / folder, tree / "dv/unit" / folder)
    if row.get("old") is not None:
        target = tree / rtl_folder(row["test"]) / row["file"]
        text = target.read_text()
        target.write_text(text.replace(row["old"], row["new"], 1))


# The cases of the top-level testbench come from the model, once for the whole run
def write_fh_cases(root, build):
    folder = build / "fh_model"
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(root / "dv/fh/model", folder / "dv/fh/model")
    with open(build / "fh_cases.log", "w") as log:
        code = subprocess.call([sys.executable, str(folder / "dv/fh/model/gen_fh_cases.py")], stdout=log,
                               stderr=subprocess.STDOUT)
    return folder / "dv/tests/cases/fh" if code == 0 else None


# A unit run script prints one line a case, and FAIL only for a case that the
# testbench itself failed. A case with no verdict, such as a time-out, prints ERROR.
def judge_fh_unit(log_text, code):
    lines = log_text.splitlines()
    if code == 0:
        return "survived", ""
    if any(len(line.split()) > 1 and line.split()[1] == "FAIL" for line in lines):
        return "killed", ""
    errors = [line for line in lines if len(line.split()) > 1 and line.split()[1] == "ERROR"]
    return "error", errors[0] if errors else f"exit code {code}, no case failed"


# A top-level case is killed by its own FAIL verdict, which the cycle watchdog
# also gives, or by an RTL assertion, which stops the run with no verdict.
def judge_fh_case(name, log_text, code):
    if code == 0 and f"RESULT PASS {name}" in log_text.splitlines():
        return "survived", ""
    if f"RESULT FAIL {name}" in log_text or "Assertion failed" in log_text:
        return "killed", ""
    return "error", f"{name}: exit code {code}, no verdict"


# A test is held to the processor time of its commands, children included,
# which a loaded machine does not stretch. The wall-clock limit only catches a
# command that stops using the processor without exiting, so it is set far above.
WALL_FACTOR = 4
POLL = 1.0

# Every build of a test compiles as one job, which also keeps Verilator's
# output in one group of files. More groups cost more processor time, and
# the compiler cache reuses none of them, because a change moves the rest.
ONE_JOB = dict(os.environ, BUILD_JOBS="1")


# Every live process of a session, each with its own time and that of the
# children it has reaped, so every process of the tree is counted once
def session_seconds(session):
    ticks = 0
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as stat:
                fields = stat.read().rpartition(")")[2].split()
        except OSError:
            continue
        if int(fields[3]) == session:
            ticks += sum(int(field) for field in fields[11:15])
    return ticks / os.sysconf("SC_CLK_TCK")


class Clock:
    def __init__(self, cpu, limit):
        self.cpu = cpu
        self.limit = limit
        self.used = 0.0
        self.deadline = time.time() + WALL_FACTOR * limit

    # The exit code of one command on the test's CPU, or None at a limit
    def run(self, command, log, **options):
        proc = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
                                preexec_fn=lambda: os.sched_setaffinity(0, {self.cpu}), **options)
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                self.used += usage.ru_utime + usage.ru_stime
                proc.returncode = os.waitstatus_to_exitcode(status)
                return proc.returncode
            if self.used + session_seconds(proc.pid) > self.limit or time.time() > self.deadline:
                os.killpg(proc.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(proc.pid, 0)
                self.used += usage.ru_utime + usage.ru_stime
                proc.returncode = os.waitstatus_to_exitcode(status)
                return None
            time.sleep(POLL)


def run_fh_top(tree, test, cases, clock):
    out = tree / "out"
    binary = out / "fh_tb/obj/Vqlb_fh_tb"
    names = test.split("/")[1].split("+")
    if cases is None:
        return "error", "the case generator failed"
    missing = [name for name in names if not (cases / f"{name}.fh").exists() or not (cases / f"{name}.exp").exists()]
    if missing:
        return "error", f"no case {missing[0]}"
    make = ["make", "--no-print-directory", "-f", str(tree / "dv/fh/fh.mk"), "BUILD=out", "FH_BUILD_JOBS=1",
            "fh-tb-build"]
    with open(tree / "test.log", "w") as log:
        code = clock.run(make, log, cwd=tree, env=ONE_JOB)
    if code is None:
        return "error", "time-out"
    if code != 0 or not binary.exists():
        return "error", "build failed"

    # The named cases in turn, up to the first that does not pass
    for name in names:
        case_log = out / f"{name}.log"
        with open(case_log, "w") as log:
            code = clock.run([str(binary), f"+case={name}", f"+cases={cases}", *FH_RUN_ARGS], log)
        if code is None:
            return "error", f"{name}: time-out"
        text = case_log.read_text(errors="replace")
        with open(tree / "test.log", "a") as log:
            log.write(f"== {name}\n{text}")
        result, why = judge_fh_case(name, text, code)
        if result != "survived":
            return result, why
    return "survived", ""


def run_fh_unit(tree, unit, clock):
    out = tree / "out"
    script = tree / "dv/fh/unit" / FH_SCRIPTS[unit] / "run.sh"
    with open(tree / "test.log", "w") as log:
        code = clock.run([str(script), str(out)], log, env=ONE_JOB)
    if code is None:
        return "error", "time-out"
    if not (out / "obj/tb").exists():
        return "error", "build failed"
    return judge_fh_unit((tree / "test.log").read_text(errors="replace"), code)


def run_unit(tree, test, clock):
    unit, size = test.split("/")
    out = tree / "out"
    binaries = [out / name.format(size=size) for name in BINARIES[unit]]
    if unit in SCRIPTS:
        folder, script = SCRIPTS[unit]
        commands = [[str(tree / "dv/unit" / folder / script), str(out)]]
    else:
        # Binaries named as goals, so make keeps them and a build error shows apart from a failing run
        folder, target = MAKE_TARGETS[unit]
        make = ["make", "-C", str(tree / "dv/unit" / folder), f"BUILD={out}"]
        commands = [make + [str(path) for path in binaries], make + [target.format(size=size)]]
    env = dict(ONE_JOB, UNIT_SIZES=size)
    with open(tree / "test.log", "w") as log:
        for command in commands:
            code = clock.run(command, log, env=env)
            if code != 0:
                break
    if code is None:
        return "error", "time-out"
    if not all(path.exists() for path in binaries):
        return "error", "build failed"
    return ("survived" if code == 0 else "killed"), ""


# One CPU per test, shared by the jobs its commands start. The result, the
# processor and wall-clock seconds taken, and the reason of an error.
def run_test(tree, test, cpus, limit, cases=None):
    cpu = cpus.get()
    start = time.time()
    clock = Clock(cpu, limit)
    try:
        if kind(test) == FH_TOP:
            result, why = run_fh_top(tree, test, cases, clock)
        elif kind(test) in FH_SCRIPTS:
            result, why = run_fh_unit(tree, kind(test), clock)
        else:
            result, why = run_unit(tree, test, clock)
    finally:
        cpus.put(cpu)
    return result, clock.used, time.time() - start, why


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, action="append", required=True)
    parser.add_argument("--root", type=Path, required=True)
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", default="")
    args = parser.parse_args()
    root = args.root.resolve()
    build = args.build.resolve()
    started = time.time()

    rows = [row for table in args.table for row in read_table(table)]
    if len({row["id"] for row in rows}) != len(rows):
        sys.exit("mutants: a mutant id is used in two tables")
    if args.only:
        unknown = set(args.only.split(",")) - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"mutants: no mutant {', '.join(sorted(unknown))} in the tables")
        rows = [row for row in rows if row["id"] in args.only.split(",")]

    # Every fault must hit exactly one place in the product RTL
    for row in rows:
        count = (root / rtl_folder(row["test"]) / row["file"]).read_text().count(row["old"])
        if count != 1 or row["old"] == row["new"]:
            sys.exit(f"mutants: {row['id']}: old text found {count} times in {row['file']}")

    cpus = queue.Queue()
    for cpu in sorted(os.sched_getaffinity(0))[-args.jobs:]:
        cpus.put(cpu)
    pool = concurrent.futures.ThreadPoolExecutor(len(rows) + 16)

    build.mkdir(parents=True, exist_ok=True)
    cases = write_fh_cases(root, build) if any(kind(row["test"]) == FH_TOP for row in rows) else None

    # BASELINE
    # A baseline gets an hour of processor time, far above the longest one
    # (the ladder's slide test at full size), so that a loaded machine cannot
    # make it time out.
    def clean(test):
        tree = build / "baseline" / (FH_TOP if kind(test) == FH_TOP else test.replace("/", "_"))
        make_tree(root, tree, {"test": test})
        return run_test(tree, test, cpus, 3600, cases)

    named = {row["test"] for row in rows}
    tests = sorted({baseline_key(test, named) for test in named}, key=lambda test: -WEIGHTS.get(kind(test), 1))
    baseline = {test: pool.submit(clean, test) for test in tests}

    # MUTANTS
    # A mutant starts once its test has passed on the unchanged RTL and gets
    # four times that run's processor time and 300 s more before it counts as a
    # time-out. The margin is wide because a baseline whose objects came from
    # the compiler cache takes far less than a mutant's own build.
    def one(row):
        result, seconds, _, _ = baseline[baseline_key(row["test"], named)].result()
        if result != "survived":
            return "error", 0.0, 0.0, "baseline failed"
        tree = build / row["id"]
        make_tree(root, tree, row)
        return run_test(tree, row["test"], cpus, 4 * seconds + 300, cases)

    order = sorted(rows, key=lambda row: -WEIGHTS.get(row["test"].split("/")[0], 1))
    futures = {row["id"]: pool.submit(one, row) for row in order}

    failed = []
    width = max([15] + [len(test) for test in named])
    for test in tests:
        result, seconds, wall, why = baseline[test].result()
        print(f"baseline {test:<15} {'pass' if result == 'survived' else 'FAIL'} {wall:5.0f} s {seconds:5.0f} s cpu "
              f"{why}", flush=True)
        if result != "survived":
            failed.append(test)

    bad = 0
    counts = {}
    with open(build / "results.tsv", "w") as results:
        for row in rows:
            result, seconds, wall, why = futures[row["id"]].result()
            counts[result] = counts.get(result, 0) + 1
            accepted = result != "error" and (result == "killed") == (row["disposition"] == "kill")
            bad += not accepted
            mark = "" if row["disposition"] == "kill" else f"({row['disposition']}) "
            print(f"{row['id']:<20} {result:<8} {row['test']:<{width}} {wall:5.0f} s {seconds:5.0f} s cpu {mark}{why}",
                  flush=True)
            results.write(f"{row['id']}\t{result}\t{row['test']}\t{wall:.0f}\t{seconds:.0f}\t{why}\n")

    summary = ", ".join(f"{counts.get(key, 0)} {key}" for key in ("killed", "survived", "error"))
    print(f"mutants: {len(rows)} run, {summary}, {bad} not accepted, "
          f"{len(failed)} baselines failed, {time.time() - started:.0f} s wall", flush=True)
    sys.exit(1 if bad or failed else 0)


if __name__ == "__main__":
    main()
