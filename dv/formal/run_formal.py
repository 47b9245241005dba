#!/usr/bin/python3
"""Run the proofs at the proof size and print one line per proof."""
import argparse
import concurrent.futures as cf
import json
import os
import re
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import in_slot  # noqa: E402

PROOF_TOOL = os.environ.get("FORMAL", "sby")

# (name, sby file, task, kind, note). Kinds:
#   bounded    passes when no assertion fails up to the task's depth
#   cover      passes when every cover is reached within the task's depth
#   reach      one cover goal written as an assertion of its negation for the bounded
#              engines: passes when that assertion fails within the task's depth
#   unbounded  passes only on a proof for every depth
#   undecided  an unbounded proof that the engines leave open; not run unless named or with
#              --all, and never counted as a pass. Its bounded proof stands in the list.
#   known      fails for the reason given; run only when named or with --all
#   extra      passes as a cover does, run only when named or with --all
PROOFS = [
    ("evpipe_order", "evpipe.sby", "bmc", "bounded", None),
    ("evpipe_latency", "evpipe.sby", "latency", "bounded", None),
    ("evpipe_datapath", "evpipe.sby", "datapath", "bounded", None),
    ("evpipe_reach_cnp", "evpipe.sby", "reach_cnp", "reach", None),
    ("evpipe_reach_cfg", "evpipe.sby", "reach_cfg", "reach", None),
    ("evpipe_reach_byte", "evpipe.sby", "reach_byte", "reach", None),
    ("evpipe_reach_timer", "evpipe.sby", "reach_timer", "reach", None),
    ("evpipe_reach_read", "evpipe.sby", "reach_read", "reach", None),
    ("evpipe_cover", "evpipe.sby", "cover", "extra", None),
    ("evpipe_prove", "evpipe.sby", "prove", "undecided", "pdr leaves the order properties open"),
    ("evpipe_kind", "evpipe.sby", "kind", "undecided", "the induction step fails"),
    ("np_drain", "np.sby", "drain", "bounded", None),
    ("np_spacing", "np.sby", "spacing", "bounded", None),
    ("np_cover", "np.sby", "cover", "known", "a second request for one QP is not reached in time"),
    ("np_drain_prove", "np.sby", "prove_drain", "undecided", "pdr leaves the drain bound open"),
    ("np_spacing_prove", "np.sby", "prove_spacing", "undecided", "pdr leaves the spacing open"),
    ("np_drain_kind", "np.sby", "kind_drain", "undecided", "the induction step fails"),
    ("np_spacing_kind", "np.sby", "kind_spacing", "undecided", "the induction step fails"),
    ("txarb_rules", "txarb.sby", "bmc", "bounded", None),
    ("txarb_prove", "txarb.sby", "prove", "unbounded", None),
    ("txarb_cover", "txarb.sby", "cover", "cover", None),
    ("twheel_events", "twheel.sby", "bmc", "bounded", None),
    ("twheel_timely", "twheel.sby", "timely", "bounded", None),
    ("twheel_cover", "twheel.sby", "cover", "cover", None),
    ("twheel_prove", "twheel.sby", "prove", "undecided", "pdr leaves the event properties open"),
    ("twheel_kind", "twheel.sby", "kind", "undecided", "the induction step fails"),
    ("calendar_rules", "calendar.sby", "bmc", "bounded", None),
    ("calendar_grants", "calendar.sby", "grants", "known",
     "undecided after 3,000 s in step 21; it failed head_length there before the class heads "
     "held late reports"),
    ("calendar_reach_take", "calendar.sby", "reach_take", "reach", None),
    ("calendar_reach_regrant", "calendar.sby", "reach_regrant", "extra", None),
    ("calendar_reach_unlimited", "calendar.sby", "reach_unlimited", "extra", None),
    ("calendar_reach_wait", "calendar.sby", "reach_wait", "reach", None),
    ("calendar_reach_pause", "calendar.sby", "reach_pause", "extra", None),
    ("calendar_prove", "calendar.sby", "prove", "undecided", "pdr leaves the calendar open"),
]


# Solver seconds of each proof in recent runs, so that the longest start first and the
# parallel slots end together. A proof not listed starts last.
SECONDS = {
    "calendar_rules": 1020,
    "calendar_reach_wait": 721,
    "calendar_reach_take": 600,
    "evpipe_latency": 617,
    "evpipe_order": 518,
    "txarb_rules": 511,
    "np_drain": 199,
    "np_spacing": 76,
    "twheel_events": 58,
    "twheel_timely": 37,
    "txarb_prove": 32,
    "evpipe_datapath": 24,
    "evpipe_reach_cnp": 19,
    "evpipe_reach_timer": 15,
    "evpipe_reach_byte": 14,
    "twheel_cover": 13,
    "evpipe_reach_cfg": 9,
    "evpipe_reach_read": 9,
    "txarb_cover": 8,
}


def task_option(path, task, option):
    with open(path) as f:
        for line in f:
            m = re.match(rf"\s*{task}:\s*{option}\s+(\w+)", line)
            if m:
                return m.group(1)
    return None


def assertion_names(work):
    """Names of the assertions in the order of the engine's outputs."""
    path = os.path.join(work, "model", "design_aiger.ywa")
    if not os.path.exists(path):
        return []
    with open(path) as f:
        return [a[0].lstrip("\\") for a in json.load(f).get("asserts", [])]


def model_assertions(work):
    """Names of the assertions in the model that the engine was given, in either format."""
    names = assertion_names(work)
    path = os.path.join(work, "model", "design_smt2.smt2")
    if os.path.exists(path):
        with open(path) as f:
            names += re.findall(r"; yosys-smt2-assert \d+ (\S+)", f.read())
    return sorted(set(names))


def run_proof(proof, out, timeout):
    name, sby, task, kind, _ = proof
    path = os.path.join(HERE, sby)
    mode = task_option(path, task, "mode")
    depth = "unbounded" if mode == "prove" else f"depth {task_option(path, task, 'depth')}"
    work = os.path.join(out, name)
    log = os.path.join(out, f"{name}.log")
    start = time.time()
    # The solvers run under the proof tool, so a time-out stops its whole process group
    with open(log, "w") as f:
        proc = subprocess.Popen([PROOF_TOOL, "-f", sby, "-d", work, task], cwd=HERE, stdout=f,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            rc = proc.wait(timeout=timeout)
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
    details = []
    names = assertion_names(work)
    if task.startswith("reach"):
        # The goal's assertion must fail within the depth; its step is the bounded engine's
        # frame, or the last step the SMT engine checked
        m = re.search(r"was asserted in frame (\d+)", text)
        if m:
            step = m.group(1)
        elif "Assert failed" in text:
            steps = re.findall(r"Checking assertions in step (\d+)", text)
            step = steps[-1] if steps else "?"
        else:
            step = None
        ok = step is not None and status == "FAIL" and rc is not None
        details.append(f"goal reached in step {step}" if ok else "goal NOT REACHED")
        return ok, "REACHED" if ok else status, depth, took, details
    if kind in ("bounded", "unbounded") and status == "PASS":
        # A model left without assertions, by a define for example, passes with nothing checked
        if not model_assertions(work):
            details.append("the model holds no assertion")
            status = "EMPTY"
    for line in text.splitlines():
        m = re.search(r"Proved output (\d+)", line)
        if m and int(m.group(1)) < len(names):
            details.append(f"proved {names[int(m.group(1))]}")
        m = re.search(r"Reached cover statement .*in step (\d+) at \S+: (\S+)", line)
        if m:
            details.append(f"{m.group(2)} reached in step {m.group(1)}")
        elif re.search(r"Assert failed|Unreached cover|ERROR|failed assertion|asserted in frame",
                       line):
            details.append(line.split("] ", 1)[-1].strip())
    return status == "PASS" and rc == 0, status, depth, took, details


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("names", nargs="*")
    ap.add_argument("-j", type=int, default=2, help="proofs run in parallel")
    ap.add_argument("--timeout", type=int, default=900, help="seconds per proof")
    ap.add_argument("--all", action="store_true",
                    help="also run the undecided proofs and the known issues")
    ap.add_argument("--out", default=os.path.join(ROOT, "build", "formal"))
    args = ap.parse_args()

    unknown = set(args.names) - {p[0] for p in PROOFS}
    if unknown:
        print(f"unknown proof: {' '.join(sorted(unknown))}")
        return 2
    if args.names:
        chosen = [p for p in PROOFS if p[0] in args.names]
    else:
        chosen = [p for p in PROOFS if args.all or p[3] not in ("undecided", "known", "extra")]
    os.makedirs(args.out, exist_ok=True)

    chosen.sort(key=lambda p: -SECONDS.get(p[0], 0))

    failed = passed = listed = 0
    start = time.time()
    with cf.ThreadPoolExecutor(max_workers=max(1, args.j)) as pool:
        futs = {pool.submit(in_slot, run_proof, p, args.out, args.timeout): p for p in chosen}
        for fut in cf.as_completed(futs):
            name, _, _, kind, note = futs[fut]
            ok, status, depth, took, details = fut.result()
            if ok and kind not in ("undecided", "known"):
                tag = "PASS"
                passed += 1
            elif ok:
                tag = f"PASS (listed as {kind}, now passing)"
                passed += 1
            elif kind in ("undecided", "known"):
                tag = f"{kind.upper()} ({note})"
                listed += 1
            else:
                tag = "FAIL"
                failed += 1
            print(f"{name:24s} {kind:9s} {tag}  {status} {depth}  {took:.0f} s", flush=True)
            for line in details:
                print(f"    {line}")
    print(f"formal wall time {time.time() - start:.0f} s with {args.j} in parallel")
    print(f"{listed} proofs listed as undecided or known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
