#!/usr/bin/env python3
"""Replays the event pipeline's trace through the reference model."""
import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from vgmodel import ClassParam, TraceChecker, parse_trace_line, reset_params  # noqa: E402

MAX_REPORTS = 20


def masked(ctx):
    """Context fields that carry meaning: a disarmed timer's deadline does not."""
    fields = dict(ctx.__dict__)
    if not fields["k_armed"]:
        fields["k_deadline"] = 0
    if not fields["t_armed"]:
        fields["t_deadline"] = 0
    return fields


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--wd", required=True)
    ap.add_argument("--num-qp", type=int, default=8192)
    args = ap.parse_args()

    path = os.path.join(args.wd, "evpipe_trace.txt")
    params = reset_params()
    checker = TraceChecker(params=params, num_qp=args.num_qp)
    problems = 0
    records = 0
    with open(path) as f:
        for line in f:
            words = line.split()
            if not words:
                continue
            if words[0] == "P":
                params[int(words[1])] = ClassParam.unpack(int(words[2], 16))
                continue
            rec = parse_trace_line(line, skip=1)
            expected, found = checker.expect(rec, params)
            want, seen = masked(expected), masked(rec.ctx)
            found += [f"{name}: expected {want[name]:#x}, seen {seen[name]:#x}"
                      for name in want if want[name] != seen[name]]
            for text in found:
                problems += 1
                if problems <= MAX_REPORTS:
                    print(f"record {records} qpn {rec.qpn} op {rec.op} cfg {rec.cfg} "
                          f"now_us {rec.now_us}: {text}")
            checker.ctx[rec.qpn] = expected
            records += 1

    print(f"{records} records replayed through the reference model, {problems} problems")
    if records == 0:
        print("no record in the trace")
        return 1
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
