#!/usr/bin/env python3
"""Apply each fault of mutants.tsv to a copy of the tree and run its test.

A mutant is killed when its test fails, including by the testbench's cycle
watchdog. A build failure or a wall-clock time-out is not a kill. Rows whose
status is "waived" are reported but not run. Exits non-zero when a mutant
survives that is not waived.
"""

import os
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
TIMEOUT = 900


def main():
    only = set(sys.argv[1:])
    with open(TABLE) as handle:
        lines = handle.readlines()[1:]
    survivors, killed, broken, waived = [], [], [], []
    for line in lines:
        ident, unit, path, number, old, new, test, status = line.rstrip("\n").split("\t")
        if only and ident not in only:
            continue
        if status.startswith("waived"):
            waived.append(ident)
            continue
        copy = os.path.join(WORK, ident)
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
        target = os.path.join(copy, path)
        with open(target) as handle:
            text = handle.readlines()
        index = int(number) - 1
        if old not in text[index]:
            print("%s: line %s of %s no longer holds the drawn text" % (ident, number, path))
            broken.append(ident)
            continue
        text[index] = text[index].replace(old, new, 1)
        with open(target, "w") as handle:
            handle.writelines(text)
        try:
            result = subprocess.run(["make", "-s", test], cwd=copy, capture_output=True,
                                    text=True, timeout=TIMEOUT)
            output = result.stdout + result.stderr
            if "(build)" in output and result.returncode != 0:
                verdict = "no build"
                broken.append(ident)
            elif result.returncode != 0:
                verdict = "killed"
                killed.append(ident)
            else:
                verdict = "SURVIVED"
                survivors.append(ident)
        except subprocess.TimeoutExpired:
            verdict = "time-out (not a kill)"
            survivors.append(ident)
        print("%s %-8s %-14s %s:%s  %s" % (ident, unit, test, path, number, verdict))
        shutil.rmtree(copy, ignore_errors=True)
    print("%d killed, %d survived, %d did not build, %d waived" %
          (len(killed), len(survivors), len(broken), len(waived)))
    return 1 if survivors else 0


if __name__ == "__main__":
    sys.exit(main())
