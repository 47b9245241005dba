#!/usr/bin/env python3
"""Self-test of the prompt-grant arbiter model and of the debt test's share check."""
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from vgmodel.pacing import prompt_limit  # noqa: E402
from vgmodel.prompt import (QUANTUM, PromptArbiter, run_paced_beside_backlogged,  # noqa: E402
                            span_errors, visit_starts)

failures = 0


def check(name, got, want):
    global failures
    ok = got == want
    failures += not ok
    print(f"{'ok  ' if ok else 'FAIL'} {name}: {got}" + ("" if ok else f" (expected {want})"))


def example_case():
    # Section Arbitration: A (weight 2) is prompt in the middle of B's visit, B and C weight 1.
    # B, A and C are classes 0, 1 and 2, so the decision that selects C passes A.
    arb = PromptArbiter([1, 2, 1])
    served = [arb.step([162, 0, 162], [False] * 3) for _ in range(10)]
    check("B's visit starts", served, [0] * 10)
    check("prompt grant of A", arb.step([162, 4194, 162], [False, True, False]), 1)
    check("A's debt", arb.deficit[1], -4194)
    served = []
    while True:
        tc = arb.step([162, 0, 162], [False] * 3)
        if tc != 0:
            break
        served.append(tc)
    check("B goes on with its visit, 26 packets in all", len(served) + 10, 26)
    check("B ends at -116", arb.deficit[0], -116)
    check("C takes its turn", tc, 2)
    check("A passed, credited 8,192 and kept at zero", arb.deficit[1], 0)


def limit_case():
    # A paced class alone beside a backlogged one takes back-to-back prompt grants of 4,194
    # bytes until its debt reaches two of its quanta: two grants at weight 1, four at weight 2
    for weight, want in ((1, 2), (2, 4)):
        arb = PromptArbiter([1, weight])
        served = [arb.step([162, 4194], [False, True]) for _ in range(6)]
        check(f"prompt grants at weight {weight}", served.count(1), want)
        check(f"debt at weight {weight}", arb.deficit[1], -4194 * want)


def debt_case(forgive):
    # The load of top_tx_bound_debt_headless over 10 rounds: 200 Gb/s with 4,194-byte packets
    # is one packet every 56 cycles
    weights = [1, 255, 255, 255]
    grants = run_paced_beside_backlogged(weights, 0, 4194, 56, 162, 200_000, forgive)
    starts = visit_starts(grants, 1, {0})
    slack = prompt_limit(weights[0]) + 4194 - 1
    low, high = span_errors(grants, starts, 0, weights[0] * QUANTUM)
    print(f"     {'forgiving' if forgive else 'keeping'} arbiter: {len(starts) - 1} rounds, "
          f"class 0 off its quantum by {low} to {high}, bound {slack} above")
    return high <= slack


def main():
    example_case()
    limit_case()
    check("debt kept: class 0 within the bound", debt_case(False), True)
    check("debt forgiven: class 0 over the bound", debt_case(True), False)
    if failures:
        print(f"TEST FAILED: {failures} cases")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
