#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import json
import os
import pathlib
import shlex
import shutil
import subprocess
import sys
import threading
import time


COLUMNS = ["id", "unit", "file", "cases", "reason", "original", "replacement", "description"]
OUTCOMES = ["killed", "survived", "invalid"]


def unescape(text):
    out = []
    chars = iter(text)
    for char in chars:
        if char != "\\":
            out.append(char)
            continue
        code = next(chars, "")
        out.append({"n": "\n", "t": "\t", "\\": "\\"}.get(code, "\\" + code))
    return "".join(out)


def read_table(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            raise ValueError(f"{path}:{number}: {len(fields)} fields, expected {len(COLUMNS)}")
        row = dict(zip(COLUMNS, fields))
        row["original"] = unescape(row["original"])
        row["replacement"] = unescape(row["replacement"])
        if any(r["id"] == row["id"] for r in rows):
            raise ValueError(f"{path}:{number}: duplicate id {row['id']}")
        if row["cases"] != "all" and row["reason"] in ("", "-"):
            raise ValueError(f"{path}:{number}: a case subset needs a reason")
        rows.append(row)
    return rows


def tree_digest(paths):
    digest = hashlib.sha256()
    for path in paths:
        files = sorted(p for p in path.rglob("*") if p.is_file()) if path.is_dir() else [path]
        for file in files:
            digest.update(str(file.relative_to(path.parent)).encode())
            digest.update(file.read_bytes())
    return digest.hexdigest()


def cases_digest(cases):
    digest = hashlib.sha256()
    for file in sorted(cases.iterdir()):
        stat = file.stat()
        digest.update(f"{file.name} {stat.st_size} {stat.st_mtime_ns}".encode())
    return digest.hexdigest()


def mem_available_gb():
    for line in pathlib.Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / (1024 * 1024)
    raise RuntimeError("no MemAvailable in /proc/meminfo")


class Gate:
    """At most a fixed number of builds, each started only with enough free memory."""

    def __init__(self, builds, mem_gb):
        self.slots = threading.Semaphore(builds)
        self.lock = threading.Lock()
        self.mem_gb = mem_gb

    def __enter__(self):
        self.slots.acquire()
        while True:
            with self.lock:
                if mem_available_gb() >= self.mem_gb:
                    return self
            time.sleep(20)

    def __exit__(self, *exc):
        self.slots.release()


def run_logged(command, log, cwd=None, timeout=None):
    with log.open("w") as out:
        out.write(" ".join(shlex.quote(str(c)) for c in command) + "\n")
        out.flush()
        return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, cwd=cwd,
                              timeout=timeout).returncode


def tail(log, lines=5):
    text = log.read_text(errors="replace").splitlines() if log.exists() else []
    errors = [line for line in text if line.startswith(("%Error", "%Warning")) or "error:" in line]
    return (errors or text[-lines:] or ["no output"])[0].strip()


def known_issues(path):
    known = set()
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                known.add(line.split()[0])
    return known


class Runner:
    def __init__(self, args):
        self.args = args
        self.root = args.root.resolve()
        self.build = args.build.resolve()
        self.cases = args.cases.resolve()
        self.vlt_flags = shlex.split(args.verilator_flags)
        self.run_args = shlex.split(args.run_args)
        self.gate = Gate(args.builds, args.mem_gb)
        self.known = known_issues(args.known)
        self.names = sorted(p.stem for p in self.cases.glob("*.stim"))
        self.stamp = hashlib.sha256(
            (tree_digest([self.root / "dv/tb", self.root / "rtl/lint"]) + cases_digest(self.cases)
             + args.verilator_flags + args.run_args).encode()).hexdigest()

    # COPY AND BUILD
    def prepare(self, name, row):
        work = self.build / name
        if work.exists():
            shutil.rmtree(work)
        work.mkdir(parents=True)
        shutil.copytree(self.root / "rtl", work / "rtl")
        if row is None:
            return work, None
        target = work / "rtl" / row["file"]
        if not target.is_file():
            return work, f"no file rtl/{row['file']}"
        text = target.read_text()
        hits = text.count(row["original"])
        if hits != 1:
            return work, f"original text found {hits} times in rtl/{row['file']}"
        target.write_text(text.replace(row["original"], row["replacement"]))
        return work, None

    def lint(self, work):
        command = [self.args.verilator, "--lint-only", "--quiet", "-Wall",
                   str(work / "rtl/lint/verilator.vlt"), "-F", str(work / "rtl/qlb.f"),
                   "--top-module", "qlb_top"]
        return run_logged(command, work / "lint.log") == 0

    def compile(self, work):
        command = [self.args.verilator, *self.vlt_flags, "-Mdir", str(work / "obj"),
                   str(self.root / "dv/tb/qlb_tb.vlt"), "-F", str(work / "rtl/qlb.f"),
                   "-F", str(self.root / "dv/tb/qlb_tb.f")]
        code = run_logged(command, work / "build.log")
        return code == 0 and (work / "obj/Vqlb_tb").is_file()

    # CASES
    def run_case(self, work, name, timeout, running, cancelled):
        logs = work / "logs"
        logs.mkdir(exist_ok=True)
        log = logs / f"{name}.log"
        command = [str(work / "obj/Vqlb_tb"), f"+case={name}", f"+cases={self.cases}",
                   *self.run_args]
        start = time.monotonic()
        with log.open("w") as out:
            process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT)
            running[name] = process
            try:
                code = process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                process.kill()
                process.wait()
                return "timeout", f"no result within {timeout:.0f} s of wall clock", timeout
            finally:
                running.pop(name, None)
        seconds = time.monotonic() - start
        if name in cancelled:
            return "stopped", "", seconds
        text = log.read_text(errors="replace").splitlines()
        if code == 0 and f"RESULT PASS {name}" in text:
            return "pass", "", seconds
        first = next((line.strip() for line in text
                      if line.startswith("FAIL") or "%Error" in line or "%Fatal" in line),
                     f"exit code {code}, no result line")
        return "fail", first, seconds

    def run_cases(self, work, names, timeouts, stop_on_fail):
        outcome = {}
        running = {}
        cancelled = set()
        queue = list(names)
        stopped = False
        with concurrent.futures.ThreadPoolExecutor(max_workers=self.args.jobs) as pool:
            pending = {}
            while queue or pending:
                while queue and len(pending) < self.args.jobs and not stopped:
                    name = queue.pop(0)
                    pending[pool.submit(self.run_case, work, name, timeouts[name], running,
                                              cancelled)] = name
                if not pending:
                    break
                done, _ = concurrent.futures.wait(pending, return_when="FIRST_COMPLETED")
                for future in done:
                    name = pending.pop(future)
                    outcome[name] = future.result()
                    if stop_on_fail and outcome[name][0] == "fail" and name not in self.known:
                        stopped = True
                if stopped:
                    queue = []
                    for name, process in list(running.items()):
                        cancelled.add(name)
                        process.kill()
        return outcome

    # BASELINE
    # The unchanged RTL runs on the testbench binary of tb-build, which has the
    # same flags. Its case times set the order and time-outs of the mutant runs.
    def baseline(self):
        binary = self.args.baseline.resolve()
        if not binary.is_file():
            raise RuntimeError(f"no testbench binary {binary}")
        work = self.build / "baseline"
        if work.exists():
            shutil.rmtree(work)
        (work / "obj").mkdir(parents=True)
        (work / "obj/Vqlb_tb").symlink_to(binary)
        timeouts = {name: self.args.case_timeout for name in self.names}
        outcome = self.run_cases(work, self.names, timeouts, stop_on_fail=False)
        bad = [name for name, (state, _, _) in outcome.items()
               if state != "pass" and name not in self.known]
        if bad:
            raise RuntimeError("cases fail on the unchanged RTL: " + ", ".join(sorted(bad)))
        seconds = {name: outcome[name][2] for name in self.names}
        (self.build / "baseline.json").write_text(json.dumps(
            {"stamp": self.rtl_stamp(), "seconds": seconds}, indent=1))
        return seconds

    def rtl_stamp(self):
        return hashlib.sha256((self.stamp + tree_digest([self.root / "rtl"])).encode()).hexdigest()

    def baseline_seconds(self):
        path = self.build / "baseline.json"
        if path.exists():
            data = json.loads(path.read_text())
            if data.get("stamp") == self.rtl_stamp() and set(data["seconds"]) == set(self.names):
                return data["seconds"]
        return self.baseline()

    # ONE MUTANT
    # Lint runs one mutant at a time ahead of the builds, and a mutant that
    # fails it is never built. Cases run while later mutants build.
    def key(self, row):
        return hashlib.sha256((self.rtl_stamp() + json.dumps(row, sort_keys=True)).encode()).hexdigest()

    def check(self, row):
        key = self.key(row)
        cached = self.build / row["id"] / "result.json"
        if cached.exists():
            result = json.loads(cached.read_text())
            if result.get("key") == key:
                return result, True
        result = {"key": key, "id": row["id"], "outcome": "invalid", "case": "", "detail": ""}
        work, problem = self.prepare(row["id"], row)
        if problem:
            result["detail"] = problem
        elif not self.lint(work):
            result["detail"] = "lint: " + tail(work / "lint.log")
        return result, result["detail"] == ""

    def build_one(self, row, checked):
        result, go = checked.result()
        if not go or result["outcome"] != "invalid" or result["detail"]:
            return result, False
        with self.gate:
            built = self.compile(self.build / row["id"])
        if not built:
            result["detail"] = "build: " + tail(self.build / row["id"] / "build.log")
        return result, built

    def run_one(self, row, built, baseline):
        result, go = built.result()
        work = self.build / row["id"]
        if go:
            seconds = baseline.result()
            names = self.names if row["cases"] == "all" else row["cases"].split(",")
            missing = [name for name in names if name not in seconds]
            if missing:
                result["detail"] = "no such case: " + ", ".join(missing)
            else:
                names = sorted(names, key=lambda name: seconds[name])
                timeouts = {name: max(self.args.case_timeout_min, self.args.case_timeout_factor
                                      * seconds[name]) for name in names}
                outcome = self.run_cases(work, names, timeouts, stop_on_fail=True)
                failed = [name for name in names if name in outcome and outcome[name][0] == "fail"
                          and name not in self.known]
                late = [name for name in names if name in outcome and outcome[name][0] == "timeout"]
                if failed:
                    result.update(outcome="killed", case=failed[0], detail=outcome[failed[0]][1])
                elif late:
                    result.update(detail=f"wall-clock time-out in {', '.join(late)}")
                else:
                    result.update(outcome="survived", detail=f"{len(names)} cases passed")
            shutil.rmtree(work / "obj", ignore_errors=True)
        (work / "result.json").write_text(json.dumps(result, indent=1))
        return result


def write_results(path, rows, results):
    lines = ["# Mutant results", "",
             "| Mutant | Unit | Bug | Result | Killing case | Detail |",
             "| --- | --- | --- | --- | --- | --- |"]
    for row in rows:
        result = results.get(row["id"], {"outcome": "not run", "case": "", "detail": ""})
        detail = result["detail"].replace("|", "\\|")
        lines.append(f"| {row['id']} | {row['unit']} | {row['description']} | {result['outcome']} | "
                     f"{result['case'] or '-'} | {detail} |")
    counts = {name: sum(results.get(r["id"], {}).get("outcome") == name for r in rows)
              for name in OUTCOMES}
    summary = (f"mutants: {counts['killed']} killed, {counts['survived']} survived, "
               f"{counts['invalid']} invalid of {len(rows)}")
    if len(results) < len(rows):
        summary += f", {len(rows) - len(results)} not run"
    lines += ["", summary, ""]
    path.write_text("\n".join(lines))
    return summary


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy of the RTL and run the top-level cases.")
    parser.add_argument("--table", type=pathlib.Path, required=True)
    parser.add_argument("--root", type=pathlib.Path, required=True)
    parser.add_argument("--build", type=pathlib.Path, required=True)
    parser.add_argument("--cases", type=pathlib.Path, required=True)
    parser.add_argument("--known", type=pathlib.Path, required=True)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--verilator-flags", required=True)
    parser.add_argument("--run-args", default="")
    parser.add_argument("--baseline", type=pathlib.Path, required=True,
                        help="testbench binary built from the unchanged RTL")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--builds", type=int, default=2)
    parser.add_argument("--mem-gb", type=float, default=8.0)
    parser.add_argument("--case-timeout", type=float, default=1800)
    parser.add_argument("--case-timeout-min", type=float, default=300)
    parser.add_argument("--case-timeout-factor", type=float, default=5)
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    parser.add_argument("--report", action="store_true",
                        help="write results.md from the kept results and run nothing")
    args = parser.parse_args()

    try:
        rows = read_table(args.table)
        if shutil.which(args.verilator) is None:
            raise RuntimeError(f"{args.verilator} not found")
        runner = Runner(args)
        if not runner.names:
            raise RuntimeError(f"no cases in {args.cases}")
        args.build.mkdir(parents=True, exist_ok=True)
    except (OSError, ValueError, RuntimeError) as error:
        print(f"mutants: cannot run: {error}")
        return 1

    chosen = [row for row in rows if not args.only or row["id"] in args.only.split(",")]
    results = {}
    if args.report:
        for row in chosen:
            path = args.build / row["id"] / "result.json"
            if path.exists():
                result = json.loads(path.read_text())
                if result.get("key") == runner.key(row):
                    results[row["id"]] = result
        print(write_results(args.build / "results.md", chosen, results))
        return 0

    pools = [concurrent.futures.ThreadPoolExecutor(max_workers=n) for n in (1, 1, args.builds, 2)]
    single, linting, building, running = pools
    baseline = single.submit(runner.baseline_seconds)
    futures = {}
    for row in chosen:
        checked = linting.submit(runner.check, row)
        built = building.submit(runner.build_one, row, checked)
        futures[running.submit(runner.run_one, row, built, baseline)] = row
    try:
        baseline.result()
    except (OSError, RuntimeError) as error:
        print(f"mutants: cannot run: {error}", flush=True)
        for future in futures:
            future.cancel()
        for pool in pools:
            pool.shutdown(cancel_futures=True)
        return 1
    for future in concurrent.futures.as_completed(futures):
        row = futures[future]
        result = future.result()
        results[row["id"]] = result
        print(f"{result['outcome']:9s}{row['id']}  {result['case'] or result['detail']}", flush=True)
    for pool in pools:
        pool.shutdown()

    summary = write_results(args.build / "results.md", chosen, results)
    print(summary)
    return 0


if __name__ == "__main__":
    sys.exit(main())
