#!/usr/bin/env python3
"""Window rate of every steady QP from the takes the pacer testbench recorded."""
import argparse
import os
import sys
from fractions import Fraction

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from vgmodel.pacing import cycle_ns, gbps, rate_error, sliding_window_rates  # noqa: E402

LIMIT = Fraction(5, 1000)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--wd", required=True)
    ap.add_argument("--settle-us", type=int, default=20,
                    help="time after a QP's first take before its windows start")
    args = ap.parse_args()

    takes = {}
    steady = {}
    with open(os.path.join(args.wd, "pacer_takes.txt")) as f:
        for line in f:
            words = line.split()
            if not words:
                continue
            if words[0] == "#":
                steady[int(words[1])] = int(words[2])
            else:
                cycle, qpn, length = map(int, words)
                takes.setdefault(qpn, []).append((cycle, length))

    per_cycle = cycle_ns()
    settle = Fraction(args.settle_us * 1000) / per_cycle
    checked = 0
    worst = (Fraction(0), None, None)
    failures = 0
    for qpn, rate in sorted(steady.items()):
        grants = takes.get(qpn, [])
        if len(grants) < 3:
            print(f"QP {qpn}: only {len(grants)} takes")
            failures += 1
            continue
        cycles = [c for c, _ in grants]
        lengths = [n for _, n in grants]
        windows = sliding_window_rates(cycles, lengths, per_cycle, first=cycles[0] + settle)
        for start, measured, count in windows:
            checked += 1
            error = rate_error(measured, rate)
            if error > worst[0]:
                worst = (error, qpn, rate)
            if error > LIMIT:
                failures += 1
                if failures <= 20:
                    print(f"QP {qpn} at {gbps(rate):.3f} Gb/s: window from cycle "
                          f"{float(start):.0f} with {count} takes delivered "
                          f"{gbps(measured):.3f} Gb/s, "
                          f"error {float(error) * 100:.3f}%")

    if checked == 0:
        print("no window was long enough to check")
        return 1
    if worst[1] is not None:
        print(f"MEASURED: pacer window rate worst error {float(worst[0]) * 100:.3f}% "
              f"(QP {worst[1]} at {gbps(worst[2]):.3f} Gb/s) over {checked} windows of 100 us, "
              f"limit 0.5%")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
