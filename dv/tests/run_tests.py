#!/usr/bin/env python3
"""Runs the unit and top-level test targets and prints one line per test."""

import argparse
import heapq
import math
import os
import shlex
import subprocess
import sys
import threading
import time

TEST_TIMEOUT = 3600
TAIL_LINES = 8


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            name, _, reason = text.partition(" ")
            if not reason.strip():
                sys.exit(f"{path}:{number}: known failure {name} has no reason")
            known[name] = reason.strip()
    return known


def run_target(make, target, logs, extra=(), run=None):
    log_path = os.path.join(logs, target + ".log")
    start = time.time()
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(
                shlex.split(make) + list(extra) + [run or target],
                stdout=log,
                stderr=subprocess.STDOUT,
                timeout=TEST_TIMEOUT,
            )
            status = "ok" if result.returncode == 0 else f"exit {result.returncode}"
        except subprocess.TimeoutExpired:
            status = f"time-out after {TEST_TIMEOUT} s"
    return target, status, time.time() - start, log_path


def tail(path, count):
    try:
        with open(path, errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError:
        return []
    return lines[-count:]


# Seconds of each test's last passing run, so that the longest start first.
# A test without a time counts as the longest.
def read_times(path):
    times = {}
    if not os.path.exists(path):
        return times
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2 and not fields[0].startswith("#"):
                try:
                    times[fields[0]] = float(fields[1])
                except ValueError:
                    pass
    return times


def write_times(path, times):
    with open(path + ".part", "w") as handle:
        handle.write("# written by dv/tests/run_tests.py: test, seconds of its last passing run\n")
        for name in sorted(times):
            handle.write(f"{name} {times[name]:.1f}\n")
    os.replace(path + ".part", path)


class Scheduler:
    """Runs queued jobs on a fixed number of workers, the costliest ready job first."""

    def __init__(self, workers):
        self.workers = workers
        self.ready = []
        self.pending = 0
        self.order = 0
        self.lock = threading.Condition()

    def expect(self, count):
        with self.lock:
            self.pending += count

    def put(self, cost, job):
        with self.lock:
            heapq.heappush(self.ready, (-cost, self.order, job))
            self.order += 1
            self.lock.notify()

    def cancel(self, count):
        with self.lock:
            self.pending -= count
            self.lock.notify_all()

    def take(self):
        with self.lock:
            while not self.ready and self.pending > 0:
                self.lock.wait()
            if not self.ready:
                return None
            self.pending -= 1
            return heapq.heappop(self.ready)[2]

    def run(self):
        threads = [threading.Thread(target=self.work) for _ in range(self.workers)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()

    def work(self):
        while True:
            job = self.take()
            if job is None:
                return
            job()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--make", required=True)
    parser.add_argument("--unit", default="")
    parser.add_argument("--top", default="")
    parser.add_argument(
        "--tb-target",
        action="append",
        help="harness build target, or TARGET:TESTS for the harness that the listed "
        "top tests use; the first plain TARGET serves every other top test (default tb)",
    )
    parser.add_argument(
        "--run-prefix",
        default="",
        help="make target of top test top-NAME is PREFIX + top-NAME; results keep the test's name",
    )
    parser.add_argument("--known", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()

    os.makedirs(args.logs, exist_ok=True)
    known = read_known(args.known)
    unit_tests = args.unit.split()
    top_tests = args.top.split()
    jobs = max(1, args.jobs)
    times_path = os.path.join(args.logs, "times.tsv")
    times = read_times(times_path)
    results = []
    lock = threading.Lock()

    def cost(name):
        return times.get(name, math.inf)

    def finish(result):
        with lock:
            results.append(result)
            report(result, known)
            if result[1] == "ok":
                times[result[0]] = round(result[2], 1)

    # Harness of each top-level test
    harness = {}
    default = None
    for spec in args.tb_target or ["tb"]:
        target, _, names = spec.partition(":")
        for name in names.split():
            harness.setdefault(name, target)
        if not names.strip() and default is None:
            default = target
    needed = []
    for test in top_tests:
        target = harness.get(test, default or "tb")
        harness[test] = target
        if target not in needed:
            needed.append(target)

    # Every job shares one set of workers. The unit tests, each in its own
    # build folder, start at once beside the harness builds, and the top-level
    # tests of a harness join the queue when it has built. The harness builds
    # share the compile jobs between them.
    scheduler = Scheduler(jobs)
    scheduler.expect(len(unit_tests) + len(top_tests))
    build_jobs = [f"JOBS={max(1, jobs // len(needed))}"] if needed else []
    unit_jobs = ["JOBS=2"] if jobs > 2 else []

    def unit_job(target):
        return lambda: finish(run_target(args.make, target, args.logs, unit_jobs))

    def top_job(test):
        return lambda: finish(
            run_target(args.make, test, args.logs, ["TB_PREREQ="], args.run_prefix + test)
        )

    def build(target):
        tests = [t for t in top_tests if harness[t] == target]
        try:
            name, status, seconds, log_path = run_target(args.make, target, args.logs, build_jobs)
        except Exception as error:
            status, log_path = f"error {error}", os.path.join(args.logs, target + ".log")
        if status == "ok":
            for test in tests:
                scheduler.put(cost(test), top_job(test))
            return
        with lock:
            print(f"harness build failed ({status}), see {log_path}")
            for line in tail(log_path, TAIL_LINES):
                print("    " + line)
        for test in tests:
            finish((test, "harness did not build", 0.0, log_path))
        scheduler.cancel(len(tests))

    for target in unit_tests:
        scheduler.put(cost(target), unit_job(target))
    builders = [threading.Thread(target=build, args=(target,)) for target in needed]
    for builder in builders:
        builder.start()
    scheduler.run()
    for builder in builders:
        builder.join()
    write_times(times_path, times)

    passed = sum(1 for r in results if r[1] == "ok")
    failed = len(results) - passed
    unexpected = [r[0] for r in results if r[1] != "ok" and r[0] not in known]
    fixed = [r[0] for r in results if r[1] == "ok" and r[0] in known]
    for name in fixed:
        print(f"note: {name} passes but is listed in {args.known}")
    for name in known:
        if name.startswith(("coverage-", "cov_")):
            continue
        if name not in [r[0] for r in results]:
            print(f"note: {name} is listed in {args.known} but was not run")
    print(f"{passed} passed, {failed} failed")
    if unexpected:
        print("unexpected failures: " + " ".join(unexpected))
        return 1
    return 0


def report(result, known):
    target, status, seconds, log_path = result
    if status == "ok":
        print(f"PASS {target} ({seconds:.1f} s)", flush=True)
        return
    note = f"known failure: {known[target]}" if target in known else status
    print(f"FAIL {target} ({note}, log {log_path})", flush=True)
    if status == "harness did not build":
        return
    for line in tail(log_path, TAIL_LINES):
        print("    " + line, flush=True)


if __name__ == "__main__":
    sys.exit(main())
