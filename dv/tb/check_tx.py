#!/usr/bin/env python3
"""Checks the grant and CNP logs of a transmit-path test against the reference model."""
import os
import sys
from collections import defaultdict
from fractions import Fraction

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from vgmodel.notify import PortReplay, spacing_violations  # noqa: E402
from vgmodel.pacing import cycle_ns, every_window_rates, gbps, jain_index  # noqa: E402

TOLERANCE = Fraction(5, 1000)
QUEUE_DEPTH = 64
STALE_CYCLES = 40_000

# Requests in the decision pipeline and the one presented at the port, beyond the queue
OCCUPANCY_SLACK = 4


def read_rows(path, width):
    rows = []
    if not os.path.exists(path):
        return None
    with open(path) as f:
        for line in f:
            words = line.split()
            if words and not words[0].startswith("#"):
                rows.append(tuple(int(w) for w in words[:width]))
    return rows


class Checker:
    def __init__(self, wd):
        self.wd = wd
        self.failures = 0
        self.ns_per_cycle = cycle_ns()
        self.grants = None
        self.by_qp = None

    def fail(self, text):
        self.failures += 1
        print(f"CHECK FAILED: {text}")

    def load_grants(self):
        if self.grants is None:
            self.grants = read_rows(os.path.join(self.wd, "grants.txt"), 4)
            if self.grants is None:
                self.fail("grants.txt is missing")
                self.grants = []
            self.by_qp = defaultdict(list)
            for cycle, qpn, _, length in self.grants:
                self.by_qp[qpn].append((cycle, length))
        return self.by_qp

    def rate(self, label, qpn, rate, first, last, pattern=None):
        grants = self.load_grants()[qpn]
        if pattern:
            lengths = [pattern[k % len(pattern)] for k in range(len(grants))]
        else:
            lengths = [length for _, length in grants]
        keep = [k for k, (cycle, _) in enumerate(grants) if first <= cycle <= last]
        cycles = [grants[k][0] for k in keep]
        lengths = [lengths[k] for k in keep]
        windows = every_window_rates(cycles, lengths, self.ns_per_cycle, first=first, last=last)
        if not windows:
            self.fail(f"{label}: no 100 us window with two grants of QP {qpn} between cycles "
                      f"{first} and {last}")
            return
        errors = [(abs(r - rate) / rate, start, r) for start, r, _ in windows]
        worst, start, seen = max(errors)
        low = min(r for _, r, _ in windows)
        high = max(r for _, r, _ in windows)
        print(f"MEASURED: window rate {label}: QP {qpn}, every placement of a 100 us window "
              f"({len(windows)} distinct sets of grants), "
              f"{gbps(low):.4f} to {gbps(high):.4f} Gb/s against {gbps(rate):.4f}, worst error "
              f"{float(worst) * 100:.4f}% (limit 0.5%)")
        if worst > TOLERANCE:
            self.fail(f"{label}: window from cycle {float(start):.0f} at {gbps(seen):.4f} Gb/s, "
                      f"{float(worst) * 100:.3f}% from {gbps(rate):.4f} Gb/s")

    def jain(self, label, first, last, limit, qpns):
        by_qp = self.load_grants()
        if not qpns:
            qpns = [q for q, g in by_qp.items() if any(first <= c <= last for c, _ in g)]
        shares = [sum(length for c, length in by_qp[q] if first <= c <= last) for q in qpns]
        index = jain_index(shares)
        print(f"MEASURED: Jain's index {label}: {index:.6f} over {len(qpns)} QPs, bytes granted "
              f"from cycle {first} to {last}")
        if index < limit:
            self.fail(f"{label}: Jain's index {index:.6f} below {limit}")

    def jain_values(self, label, limit, values):
        index = jain_index(values)
        print(f"MEASURED: Jain's index {label}: {index:.6f} over {len(values)} flows")
        if index < limit:
            self.fail(f"{label}: Jain's index {index:.6f} below {limit}")

    def np_logs(self):
        marks = read_rows(os.path.join(self.wd, "tx_marks.txt"), 3)
        accepts = read_rows(os.path.join(self.wd, "cnp_requests.txt"), 2)
        if marks is None or accepts is None:
            self.fail("tx_marks.txt or cnp_requests.txt is missing")
            return [], []
        return marks, accepts

    def np_spacing(self, n_of):
        _, accepts = self.np_logs()
        times = [(cycle * self.ns_per_cycle, qpn) for cycle, qpn in accepts]

        # The block stamps whole ns, so an exact gap one ns short of N can still be legal
        bad = spacing_violations(times, lambda q: n_of(q) - 1)
        print(f"MEASURED: CNP requests accepted: {len(accepts)}, pairs of one QP closer than N: "
              f"{len(bad)}")
        for qpn, t0, t1 in bad[:10]:
            self.fail(f"QP {qpn}: CNP requests at {float(t0):.0f} and {float(t1):.0f} ns, "
                      f"N is {n_of(qpn)} ns")
        return accepts

    def np_check(self, n_of, dropped_expected):
        marks, accepts = self.np_logs()
        self.np_spacing(n_of)
        replay = PortReplay(n_of, QUEUE_DEPTH, self.ns_per_cycle, stale_cycles=STALE_CYCLES)
        problems = replay.run(marks, [(c, q) for c, q in accepts])
        outcomes = ", ".join(f"{k} {v}" for k, v in sorted(replay.outcomes.items()))
        print(f"MEASURED: CE marks replayed: {len(marks)} ({outcomes})")
        for text in problems[:20]:
            self.fail(text)
        if len(problems) > 20:
            self.fail(f"{len(problems) - 20} further replay problems")
        occupancy = replay.max_occupancy()
        print(f"MEASURED: most CNP requests waiting at once, from mark to acceptance: {occupancy}")
        if occupancy > QUEUE_DEPTH + OCCUPANCY_SLACK:
            self.fail(f"{occupancy} CNP requests waiting at once, the queue holds {QUEUE_DEPTH}")
        for tc, count in dropped_expected.items():
            model = replay.dropped.get(tc, 0)
            if model != count:
                self.fail(f"class {tc}: CNP_DROPPED {count}, the replay dropped {model}")


def main():
    wd = sys.argv[1] if len(sys.argv) > 1 else "."
    checker = Checker(wd)
    path = os.path.join(wd, "tx_expect.txt")
    if not os.path.exists(path):
        print(f"CHECK FAILED: {path} is missing")
        return 1
    n_class, qp_class, dropped = {}, {}, {}
    actions = []
    with open(path) as f:
        for line in f:
            words = line.split()
            if not words:
                continue
            if words[0] == "tb_inc":
                checker.ns_per_cycle = cycle_ns(int(words[1]))
            elif words[0] == "np_class":
                n_class[int(words[1])] = int(words[2])
            elif words[0] == "np_qp":
                qp_class[int(words[1])] = int(words[2])
            elif words[0] == "np_dropped":
                dropped[int(words[1])] = int(words[2])
            else:
                actions.append(words)
    if not actions:
        checker.fail("the test wrote nothing to check")

    def n_of(qpn):
        return n_class[qp_class[qpn]]

    for words in actions:
        kind = words[0]
        if kind == "rate":
            pattern = [int(w) for w in words[6].split(",")] if len(words) > 6 else None
            checker.rate(words[1], int(words[2]), int(words[3]), int(words[4]), int(words[5]),
                         pattern)
        elif kind == "jain":
            checker.jain(words[1], int(words[2]), int(words[3]), float(words[4]),
                         [int(w) for w in words[5:]])
        elif kind == "jain_values":
            checker.jain_values(words[1], float(words[2]), [int(w) for w in words[3:]])
        elif kind == "np_check":
            checker.np_check(n_of, dropped)
        elif kind == "np_spacing":
            checker.np_spacing(n_of)
        else:
            checker.fail(f"unknown line in tx_expect.txt: {' '.join(words)}")

    if checker.failures:
        print(f"CHECK FAILED: {checker.failures} problems")
        return 1
    print("check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
