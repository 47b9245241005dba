#!/usr/bin/env python3
"""Builds and runs the test list in dv/tests.py and prints a pass/fail count."""
import argparse
import concurrent.futures as cf
import contextlib
import fcntl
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


@contextlib.contextmanager
def core_slot():
    """Holds one of the lock files in the folder named by VG_SLOTS while a simulation, build or
    proof runs, so that runners started side by side never run more jobs than the folder has
    files. Without VG_SLOTS only the runner's own -j limits."""
    folder = os.environ.get("VG_SLOTS")
    if not folder:
        yield
        return
    names = sorted(os.listdir(folder))
    while True:
        for name in names:
            fd = os.open(os.path.join(folder, name), os.O_RDWR)
            try:
                fcntl.flock(fd, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except BlockingIOError:
                os.close(fd)
                continue
            try:
                yield
            finally:
                os.close(fd)
            return
        time.sleep(0.5)


def in_slot(function, *args):
    with core_slot():
        return function(*args)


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
                    help="NAME=RC of a check counted with the tests, or NAME=@FILE of one that "
                         "runs beside them and writes its exit status to FILE when it ends")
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
    started = time.time()

    passed = failed = known = 0

    # Tests of one build key share its model, and each test starts once its model is built,
    # without waiting for the other builds. The longest tests, which carry the longer
    # time-outs, start first, and so do the builds they need.
    by_key = {}
    for t in tests:
        if t.top and args.sim != "onestep":
            by_key.setdefault(t.build_key(), []).append(t)
    waiting = sorted((t for t in tests if not (t.top and args.sim != "onestep")),
                     key=lambda t: -t.timeout)
    binaries = {}
    builds = {}
    running = {}
    build_pool = cf.ThreadPoolExecutor(max_workers=max(1, min(args.j, 4)))
    test_pool = cf.ThreadPoolExecutor(max_workers=max(1, args.j))
    for key in sorted(by_key, key=lambda k: (-max(t.timeout for t in by_key[k]),
                                             -len(by_key[k]))):
        first = by_key[key][0]
        fut = build_pool.submit(in_slot, build, key, first.top, first.filelist, first.defines,
                                first.cov, os.path.join(args.build, "sim", key))
        builds[fut] = key

    while builds or running or waiting:
        while waiting and len(running) < args.j:
            t = waiting.pop(0)
            fut = test_pool.submit(in_slot, run_test, t, binaries, args.build, 0, args.sim)
            running[fut] = t
        done, _ = cf.wait(list(builds) + list(running), return_when=cf.FIRST_COMPLETED)
        for fut in done:
            if fut in builds:
                key = builds.pop(fut)
                binaries[key] = fut.result()
                if not binaries[key][0]:
                    print(f"build failed: {key}\n{binaries[key][1][-3000:]}", flush=True)
                waiting = sorted(waiting + by_key[key], key=lambda t: -t.timeout)
                continue
            running.pop(fut)
            t, ok, why, secs = fut.result()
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
    build_pool.shutdown()
    test_pool.shutdown()

    for item in args.check:
        name, rc = item.split("=", 1)
        if rc.startswith("@"):
            while not os.path.exists(rc[1:]):
                time.sleep(2)
            with open(rc[1:]) as f:
                rc = f.read().strip()
        ok = rc == "0"
        passed += ok
        failed += not ok
        print(f"{name:40s} {'':8s} {'PASS' if ok else 'FAIL'}", flush=True)

    print(f"wall time {time.time() - started:.0f} s with {args.j} tests at a time")
    print(f"{known} failing tests are listed as known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
