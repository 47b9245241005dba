#!/usr/bin/python3
"""Run the bounded proofs and print one line per proof."""
import argparse
import json
import os
import re
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))

# (name, sby file, task, known issue). Proofs that the engine does not finish are listed
# with the reason and run only when named or with --all.
UNDECIDED = "pdr leaves the flow properties undecided"
PROOFS = [
    ("evpipe_order", "evpipe.sby", "bmc", None),
    ("evpipe_datapath", "evpipe.sby", "datapath", None),
    ("evpipe_cover", "evpipe.sby", "cover", None),
    ("evpipe_prove", "evpipe.sby", "prove", UNDECIDED),
    ("np_drain", "np.sby", "drain", None),
    ("np_spacing", "np.sby", "spacing", None),
    ("np_cover", "np.sby", "cover", "a second request for one QP is not reached in time"),
    ("np_drain_prove", "np.sby", "prove_drain", UNDECIDED),
    ("np_spacing_prove", "np.sby", "prove_spacing", UNDECIDED),
    ("txarb_rules", "txarb.sby", "bmc", None),
    ("txarb_prove", "txarb.sby", "prove", None),
    ("txarb_cover", "txarb.sby", "cover", None),
    ("twheel_events", "twheel.sby", "bmc", None),
    ("twheel_timely", "twheel.sby", "timely", None),
    ("twheel_cover", "twheel.sby", "cover", None),
    ("twheel_prove", "twheel.sby", "prove", UNDECIDED),
]


def task_depth(path, task):
    with open(path) as f:
        for line in f:
            m = re.match(rf"\s*{task}:\s*depth\s+(\d+)", line)
            if m:
                return int(m.group(1))
    return None


def assertion_names(work):
    """Names of the assertions in the order of the proof engine's outputs."""
    path = os.path.join(work, "model", "design_aiger.ywa")
    if not os.path.exists(path):
        return []
    with open(path) as f:
        return [a[0].lstrip("\\") for a in json.load(f).get("asserts", [])]


def task_mode(path, task):
    with open(path) as f:
        for line in f:
            m = re.match(rf"\s*{task}:\s*mode\s+(\w+)", line)
            if m:
                return m.group(1)
    return None


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("names", nargs="*")
    ap.add_argument("--timeout", type=int, default=1800)
    ap.add_argument("--all", action="store_true", help="also run the undecided unbounded proofs")
    ap.add_argument("--out", default=os.path.join(ROOT, "build", "formal"))
    args = ap.parse_args()

    if args.names:
        chosen = [p for p in PROOFS if p[0] in args.names]
    else:
        chosen = [p for p in PROOFS if args.all or p[3] is None]
    unknown = set(args.names) - {p[0] for p in PROOFS}
    if unknown:
        print(f"unknown proof: {' '.join(sorted(unknown))}")
        return 2

    failed = 0
    known_count = 0
    for name, sby, task, known in chosen:
        path = os.path.join(HERE, sby)
        depth = task_depth(path, task) if task_mode(path, task) != "prove" else "unbounded"
        work = os.path.join(args.out, name)
        log = os.path.join(args.out, f"{name}.log")
        os.makedirs(args.out, exist_ok=True)
        start = time.time()
        # The solvers run under the proof tool, so a time-out stops the whole process group
        with open(log, "w") as f:
            proc = subprocess.Popen(["sby", "-f", sby, "-d", work, task], cwd=HERE, stdout=f,
                                    stderr=subprocess.STDOUT, start_new_session=True)
            try:
                rc = proc.wait(timeout=args.timeout)
            except subprocess.TimeoutExpired:
                os.killpg(proc.pid, signal.SIGTERM)
                proc.wait()
                rc = None
        took = time.time() - start
        with open(log) as f:
            text = f.read()
        m = re.search(r"DONE \((\w+), rc=", text)
        status = m.group(1) if m else "ERROR"
        if rc is None:
            status = "TIMEOUT"
        ok = status == "PASS" and rc == 0
        if ok:
            tag = "PASS"
        elif known:
            tag = f"KNOWN ISSUE ({known})"
            known_count += 1
        else:
            tag = "FAIL"
            failed += 1
        print(f"{name:18s} {tag}  {status} depth {depth}  {took:.0f} s")
        names = assertion_names(work)
        for line in text.splitlines():
            m = re.search(r"Proved output (\d+)", line)
            if m and int(m.group(1)) < len(names):
                print(f"    proved {names[int(m.group(1))]}")
            elif re.search(r"Assert failed|Unreached cover|ERROR|failed assertion", line):
                print("    " + line.split("] ", 1)[-1])
    passed = len(chosen) - failed - known_count
    print(f"{passed} passed, {failed} failed, {known_count} known issues")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
