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

# Longer tests start first
WEIGHTS = {"ladder_slide": 6, "best": 5, "ladder": 5, "order_table": 4, "delta": 3, "sched": 3, "ingress_cfg": 2}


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
        if row["test"].split("/")[0] not in BINARIES:
            sys.exit(f"{path}:{number}: unknown test {row['test']}")
        rows.append(row)
    if len({row["id"] for row in rows}) != len(rows):
        sys.exit(f"{path}: duplicate mutant id")
    if sum(row["disposition"] == "waived" for row in rows) > 2:
        sys.exit(f"{path}: more than two mutants waived")
    return rows


def make_tree(root, tree, row):
    unit = row["test"].split("/")[0]
    folder = MAKE_TARGETS[unit][0] if unit in MAKE_TARGETS else SCRIPTS[unit][0]
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(root / "rtl", tree / "rtl")
    shutil.copytree(root / "dv/unit" / folder, tree / "dv/unit" / folder)
    if row.get("old") is not None:
        target = tree / "rtl/units" / row["file"]
        text = target.read_text()
        target.write_text(text.replace(row["old"], row["new"], 1))


def run_test(tree, test, cpus, limit):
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
    env = dict(os.environ, UNIT_SIZES=size)

    # One CPU per test, shared by the jobs its script starts
    cpu = cpus.get()
    start = time.time()
    try:
        with open(tree / "test.log", "w") as log:
            for command in commands:
                proc = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, env=env,
                                        start_new_session=True,
                                        preexec_fn=lambda: os.sched_setaffinity(0, {cpu}))
                try:
                    code = proc.wait(timeout=max(1.0, limit - (time.time() - start)))
                except subprocess.TimeoutExpired:
                    os.killpg(proc.pid, signal.SIGKILL)
                    proc.wait()
                    code = None
                if code != 0:
                    break
    finally:
        cpus.put(cpu)
    seconds = time.time() - start

    built = all(path.exists() for path in binaries)
    if code is None:
        return "error", seconds, "time-out"
    if not built:
        return "error", seconds, "build failed"
    return ("survived" if code == 0 else "killed"), seconds, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, required=True)
    parser.add_argument("--root", type=Path, required=True)
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", default="")
    args = parser.parse_args()
    root = args.root.resolve()
    build = args.build.resolve()
    started = time.time()

    rows = read_table(args.table)
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]

    # Every fault must hit exactly one place in the product RTL
    for row in rows:
        count = (root / "rtl/units" / row["file"]).read_text().count(row["old"])
        if count != 1 or row["old"] == row["new"]:
            sys.exit(f"mutants: {row['id']}: old text found {count} times in {row['file']}")

    cpus = queue.Queue()
    for cpu in sorted(os.sched_getaffinity(0))[-args.jobs:]:
        cpus.put(cpu)
    pool = concurrent.futures.ThreadPoolExecutor(len(rows) + 16)

    # BASELINE
    def clean(test):
        tree = build / "baseline" / test.replace("/", "_")
        make_tree(root, tree, {"test": test})
        return run_test(tree, test, cpus, 1800)

    tests = sorted({row["test"] for row in rows}, key=lambda test: -WEIGHTS.get(test.split("/")[0], 1))
    baseline = {test: pool.submit(clean, test) for test in tests}

    # MUTANTS
    # A mutant starts once its test has passed on the unchanged RTL and gets
    # four times that run's time before it counts as a time-out.
    def one(row):
        result, seconds, _ = baseline[row["test"]].result()
        if result != "survived":
            return "error", 0.0, "baseline failed"
        tree = build / row["id"]
        make_tree(root, tree, row)
        return run_test(tree, row["test"], cpus, 4 * seconds + 120)

    order = sorted(rows, key=lambda row: -WEIGHTS.get(row["test"].split("/")[0], 1))
    futures = {row["id"]: pool.submit(one, row) for row in order}

    failed = []
    for test in tests:
        result, seconds, why = baseline[test].result()
        print(f"baseline {test:<15} {'pass' if result == 'survived' else 'FAIL'} {seconds:5.0f} s {why}",
              flush=True)
        if result != "survived":
            failed.append(test)

    bad = 0
    counts = {}
    with open(build / "results.tsv", "w") as results:
        for row in rows:
            result, seconds, why = futures[row["id"]].result()
            counts[result] = counts.get(result, 0) + 1
            accepted = result != "error" and (result == "killed") == (row["disposition"] == "kill")
            bad += not accepted
            mark = "" if row["disposition"] == "kill" else f"({row['disposition']}) "
            print(f"{row['id']:<20} {result:<8} {row['test']:<15} {seconds:5.0f} s {mark}{why}", flush=True)
            results.write(f"{row['id']}\t{result}\t{row['test']}\t{seconds:.0f}\t{why}\n")

    summary = ", ".join(f"{counts.get(key, 0)} {key}" for key in ("killed", "survived", "error"))
    print(f"mutants: {len(rows)} run, {summary}, {bad} not accepted, "
          f"{len(failed)} baselines failed, {time.time() - started:.0f} s wall", flush=True)
    sys.exit(1 if bad or failed else 0)


if __name__ == "__main__":
    main()
