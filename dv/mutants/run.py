#!/usr/bin/env python3
"""Applies each mutant of table.tsv to a copy of the tree and runs its test there.

These are deliberate test bugs: every row is a one-line fault planted in a copy, never in the
product. A mutant is killed when its test fails, including by the testbench's cycle watchdog.
A build error or a wall-clock time-out is not a kill.
"""
import argparse
import concurrent.futures as cf
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "mutants"))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from units import CI_UNITS, unit_of  # noqa: E402
import tests as test_list  # noqa: E402

TIMEOUTS = {t.name: t.timeout for t in test_list.TESTS}


# Text that only a running simulation prints
RUN_MARKS = ("TEST FAILED", "ERROR", "Assertion", "watchdog", "TEST PASSED", "MEASURED", "%Error",
             "$fatal")


def load():
    with open(os.path.join(ROOT, "dv", "mutants", "table.tsv")) as f:
        return list(csv.DictReader((line for line in f if not line.startswith("#")),
                                   delimiter="\t"))


def run_one(row, build, sim):
    if row["test"].startswith("waived:"):
        return row, row["test"]
    work = os.path.join(os.path.abspath(build), row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ("rtl", "dv", "tools", "Makefile"):
        src = os.path.join(ROOT, item)
        dst = os.path.join(work, item)
        if os.path.isdir(src):
            shutil.copytree(src, dst, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(src, dst)

    path = os.path.join(work, row["file"])
    with open(path) as f:
        lines = f.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        # The line may have moved since the draw; take the nearest line with the same text
        hits = [i for i, text in enumerate(lines) if row["old"] in text]
        if not hits:
            return row, "line gone"
        index = min(hits, key=lambda i: abs(i - index))
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(path, "w") as f:
        f.writelines(lines)

    tests = row["test"].split()
    # No wall-clock limit for the row: each of its tests has its own time-out, which starts
    # only once the test holds a core slot, and a row may wait long for one beside the CI
    # steps that share the slots
    res = subprocess.run([sys.executable, "dv/run_tests.py", "--sim", sim, "-j", "2",
                          "--build", os.path.join(work, "build")] + tests,
                         cwd=work, capture_output=True, text=True)
    out = res.stdout + res.stderr
    with open(os.path.join(work, "result.log"), "w") as f:
        f.write(out)
    if "time-out" in out:
        return row, "wall-clock time-out (no kill)"
    if f"{len(tests)} passed, 0 failed" in out:
        return row, "SURVIVED"
    # A kill needs a test of the row whose own simulation ran and failed; a compile error
    # of one test and a pass of another is no kill
    ran_failed = built_failed = 0
    for test in tests:
        status = re.search(rf"^{re.escape(test)}\s+\S+s (PASS|FAIL.*)$", out, re.M)
        if not status or status.group(1) == "PASS":
            continue
        path = os.path.join(work, "build", "tests", test, "run.log")
        log = ""
        if os.path.exists(path):
            with open(path, errors="replace") as f:
                log = f.read()
        if "build failed" in status.group(1) or not any(word in log for word in RUN_MARKS):
            built_failed += 1
        else:
            ran_failed += 1
    if ran_failed:
        return row, "killed"
    if built_failed:
        return row, "does not build"
    return row, "no result"


def cost(row):
    """Rows with the longest tests, then the most tests, go first."""
    tests = row["test"].split() if not row["test"].startswith("waived:") else []
    return (-max((TIMEOUTS.get(test, 600) for test in tests), default=0), -len(tests))


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("ids", nargs="*")
    ap.add_argument("-j", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    ap.add_argument("--sim", default="onestep")
    ap.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    args = ap.parse_args()

    rows = load()
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids]
    else:
        # Only units whose own tests pass take part
        rows = [r for r in rows if unit_of(os.path.basename(r["file"])) in CI_UNITS]
    if not rows:
        print("no mutant selected")
        print("0 passed, 1 failed")
        return 1
    killed = survived = other = waived = 0
    with cf.ThreadPoolExecutor(max_workers=args.j) as pool:
        futs = [pool.submit(run_one, row, args.build, args.sim) for row in sorted(rows, key=cost)]
        for fut in cf.as_completed(futs):
            row, verdict = fut.result()
            print(f"{row['id']} {row['file']}:{row['line']} {row['operator']:9s} "
                  f"{row['test']:28s} {verdict}", flush=True)
            if verdict == "killed":
                killed += 1
            elif verdict.startswith("waived:"):
                waived += 1
            elif verdict == "SURVIVED":
                survived += 1
            else:
                other += 1
    print(f"mutants: {killed} killed, {survived} survived, {waived} waived, "
          f"{other} without a verdict")
    if waived > 2:
        print("more than two mutants are waived")
        return 1
    return 0 if survived == 0 and other == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
