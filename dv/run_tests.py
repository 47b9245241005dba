#!/usr/bin/env python3
"""Builds and runs the test list in dv/tests.py and prints a pass/fail count."""
import argparse
import concurrent.futures as cf
import os
import re
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import tests as test_list  # noqa: E402

COVER_FILES = "dv/cover/cover.f"
FAIL_PAT = re.compile(r"(%Error|%Fatal|TEST FAILED|Assertion failed|\bERROR\b)")


def build(key, top, filelist, defines, cov, out):
    if cov:
        # The cover points bind into whichever units the build has
        os.makedirs(out, exist_ok=True)
        with open(os.path.join(out, "files.f"), "w") as dst:
            dst.write(f"-f {filelist}\n-f {COVER_FILES}\n")
        filelist = os.path.join(out, "files.f")
    cmd = ["make", "-s", "-f", "tools/sim.mk", f"TOP={top}", f"FILELIST={filelist}",
           f"OUT={out}", f"DEFINES={' '.join(defines)}", f"COV={1 if cov else 0}"]
    res = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    return res.returncode == 0, res.stdout + res.stderr


def run_cmd(cmd, cwd, timeout, log):
    # Each command runs in a process group of its own, so a time-out stops the simulator that
    # make or the shell started, not only the parent.
    proc = subprocess.Popen(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.PIPE,
                            text=True, shell=isinstance(cmd, str), start_new_session=True)
    try:
        out, err = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        out, err = proc.communicate()
        log.write(out + err + f"\ntime-out after {timeout} s\n")
        return -1, "time-out"
    log.write(out + err)
    return proc.returncode, out + err


def flatten_filelist(path, out):
    """Writes a file list with nested lists expanded and every path absolute."""
    with open(os.path.join(ROOT, path)) as src:
        for line in src:
            word = line.strip()
            if not word or word.startswith(("//", "#")):
                continue
            if word.startswith("-f "):
                flatten_filelist(word[3:].strip(), out)
            elif word.startswith("+incdir+"):
                out.append("+incdir+" + os.path.join(ROOT, word[len("+incdir+"):]))
            elif word.startswith(("+", "-")):
                out.append(word)
            else:
                out.append(os.path.join(ROOT, word))


def onestep_args(t, wd, args):
    """Command that compiles and runs a test in the team's simulator."""
    flist = os.path.join(wd, "files.f")
    words = []
    flatten_filelist(t.filelist, words)
    with open(flist, "w") as dst:
        dst.write("\n".join(words) + "\n")
    return ["make", "-s", "--no-print-directory", "-f", os.path.join(ROOT, "tools", "sim.mk"),
            "run-onestep", f"TOP={t.top}", f"FILELIST={flist}",
            f"DEFINES={' '.join(t.defines)}", f"SEED={t.seed}",
            f"RANDOM_INIT={t.dut() if t.random_init else ''}", "ARGS=" + " ".join(args)]


def run_test(t, binaries, build_root, seed_offset, sim="verilator"):
    wd = os.path.join(build_root, "tests", t.name)
    os.makedirs(wd, exist_ok=True)
    env_subst = {"ROOT": ROOT, "WD": wd, "PY": sys.executable}
    start = time.time()
    with open(os.path.join(wd, "run.log"), "w") as log:
        for pre in t.pre:
            rc, _ = run_cmd(pre.format(**env_subst), wd, t.timeout, log)
            if rc != 0:
                return t, False, "pre-step failed", time.time() - start
        if t.top:
            plus = [a.format(**env_subst) for a in t.plusargs]
            plus.append(f"+seed={t.seed + seed_offset}")
            plus.append(f"+wd={wd}")
            if sim == "onestep":
                args = onestep_args(t, wd, plus)
            else:
                ok, msg = binaries[t.build_key()]
                if not ok:
                    log.write(msg)
                    return t, False, "build failed", time.time() - start
                exe = os.path.join(build_root, "sim", t.build_key(), f"V{t.top}")
                if t.cov and os.path.exists(os.path.join(wd, "coverage.dat")):
                    os.remove(os.path.join(wd, "coverage.dat"))
                args = [exe] + plus
                if t.random_init:
                    args.append("+verilator+rand+reset+2")
                    args.append(f"+verilator+seed+{t.seed + seed_offset + 1}")
            rc, out = run_cmd(args, wd, t.timeout, log)
            if rc != 0:
                return t, False, f"simulation exit {rc}", time.time() - start
            if FAIL_PAT.search(out):
                return t, False, "failure message", time.time() - start
            if "TEST PASSED" not in out:
                return t, False, "no TEST PASSED line", time.time() - start
        for post in t.post:
            rc, _ = run_cmd(post.format(**env_subst), wd, t.timeout, log)
            if rc != 0:
                return t, False, "check step failed", time.time() - start
    return t, True, "", time.time() - start


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("names", nargs="*", help="tests or groups to run (default: all)")
    ap.add_argument("-j", type=int, default=os.cpu_count())
    ap.add_argument("--build", default=os.path.join(ROOT, "build"))
    ap.add_argument("--cov", action="store_true")
    ap.add_argument("--sim", default=os.environ.get("SIM", "onestep"),
                    help="onestep (the team's simulator, compile and run in one step, default) "
                         "or verilator (also for coverage)")
    ap.add_argument("--list", action="store_true")
    ap.add_argument("--check", action="append", default=[],
                    help="NAME=RC of a check run before the tests, counted with them")
    args = ap.parse_args()
    # Tests run in their own folders, so the build folder must not be relative
    args.build = os.path.abspath(args.build)

    tests = test_list.TESTS
    if args.names:
        tests = [t for t in tests if t.name in args.names or t.group in args.names]
    if args.list:
        for t in tests:
            known = t.known(args.sim)
            print(f"{t.group:8s} {t.name}" + (f"  [known issue: {known}]" if known else ""))
        return 0
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    if args.cov and args.sim == "onestep":
        print("coverage needs --sim verilator")
        print("0 passed, 1 failed")
        return 1
    for t in tests:
        t.cov = args.cov
    keys = {}
    for t in tests:
        if t.top and args.sim != "onestep":
            keys.setdefault(t.build_key(), t)
    binaries = {}
    with cf.ThreadPoolExecutor(max_workers=max(1, min(args.j, 4))) as pool:
        futs = {pool.submit(build, k, t.top, t.filelist, t.defines, t.cov,
                            os.path.join(args.build, "sim", k)): k for k, t in keys.items()}
        for f in cf.as_completed(futs):
            binaries[futs[f]] = f.result()
            if not binaries[futs[f]][0]:
                print(f"build failed: {futs[f]}\n{binaries[futs[f]][1][-3000:]}")

    passed = failed = known = 0
    for item in args.check:
        name, rc = item.split("=")
        ok = rc == "0"
        passed += ok
        failed += not ok
        print(f"{name:40s} {'':8s} {'PASS' if ok else 'FAIL'}", flush=True)
    with cf.ThreadPoolExecutor(max_workers=args.j) as pool:
        # The longest tests, which carry the longer time-outs, start first
        ordered = sorted(tests, key=lambda t: -t.timeout)
        futs = [pool.submit(run_test, t, binaries, args.build, 0, args.sim) for t in ordered]
        for f in cf.as_completed(futs):
            t, ok, why, secs = f.result()
            if ok:
                passed += 1
                tag = "PASS"
                if t.known(args.sim):
                    tag += " (listed as a known issue, now passing)"
            elif t.known(args.sim):
                known += 1
                tag = f"KNOWN ISSUE ({why}): {t.known(args.sim)}"
            else:
                failed += 1
                tag = f"FAIL ({why}), log in build/tests/{t.name}/run.log"
            print(f"{t.name:40s} {secs:7.1f}s {tag}", flush=True)

    print(f"{known} failing tests are listed as known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
