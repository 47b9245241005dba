#!/usr/bin/env python3
"""Self-test of the notification-point and pacing parts of the reference model."""
import os
import random
import sys
from fractions import Fraction

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from vgmodel.notify import CnpRateCap, NotificationPoint, PortReplay  # noqa: E402
from vgmodel.pacing import (SMALL_POSITIVE_NS, UNITS_PER_NS, DepartureBound,  # noqa: E402
                            cycle_ns, every_window_rates, gbps, interval_exact,
                            interval_nearest, jain_index, next_departure, reference_interval,
                            sliding_window_rates, window_rate)
from vgmodel.rp import reset_params  # noqa: E402

failures = 0


def check(name, got, want):
    global failures
    ok = got == want
    failures += not ok
    print(f"{'ok  ' if ok else 'FAIL'} {name}: {got}" + ("" if ok else f" (expected {want})"))


def notify_cases():
    params = reset_params()
    np_ = NotificationPoint(num_qp=8, queue_depth=2)
    check("not created is not CE_MARKED", (np_.mark(3, 2, 0, 0, params), np_.ce_marked[2]),
          ("not_created", 0))
    check("created is CE_MARKED", (np_.mark(3, 2, 0, 1, params), np_.ce_marked[2]), ("queued", 1))
    check("bad QPN", np_.mark(8, 0, 0, 1, params), "bad_qpn")

    # Rate cap: burst 2, one token per 3 cycles
    cap = CnpRateCap(3, 2)
    cap.take()
    cap.take()
    check("cap empty", cap.allowed(), False)
    for _ in range(3):
        cap.tick()
    check("cap refilled after the interval", cap.allowed(), True)

    ns = Fraction(3)
    n_of = {1: 300, 2: 300, 3: 300}.get

    # Pending until accepted, then the N window from the acceptance, not the mark
    replay = PortReplay(n_of, 4, ns)
    marks = [(10, 1, 0), (12, 1, 0), (100, 1, 0), (135, 1, 0)]
    problems = replay.run(marks, [(30, 1), (150, 1)])
    check("pending, window, then queued", (problems, replay.outcomes),
          ([], {"queued": 2, "pending": 1, "window": 1}))

    # A request accepted in the mark's own cycle counts as pending for that mark
    replay = PortReplay(n_of, 4, ns)
    problems = replay.run([(10, 2, 0), (20, 2, 0)], [(20, 2)])
    check("acceptance in the mark's cycle", (problems, replay.outcomes),
          ([], {"queued": 1, "pending": 1}))

    # Requests nobody asked for, and one out of order
    replay = PortReplay(n_of, 4, ns)
    check("request without a mark", len(replay.run([], [(5, 3)])), 1)
    replay = PortReplay(n_of, 4, ns)
    problems = replay.run([(1, 1, 0), (2, 2, 0)], [(5, 2), (7, 1)])
    check("order kept", len(problems) >= 1, True)
    replay = PortReplay(n_of, 4, ns)
    check("queued and never sent", len(replay.run([(1, 1, 0)], [])), 1)

    # A mark within one ns of N is flagged as a stimulus problem
    replay = PortReplay(n_of, 4, ns)
    check("mark on the N boundary", len(replay.run([(0, 1, 0), (100, 1, 0)], [(0, 1)])), 1)

    # Near the depth the accepted requests decide; the rest count as dropped
    replay = PortReplay(lambda q: 10**9, 4, ns, band=1)
    marks = [(c, 10 + c, 5) for c in range(8)]
    accepts = [(100 + c, 10 + c) for c in range(3)] + [(200, 15)]
    problems = replay.run(marks, accepts)
    check("maybes resolved by acceptance", (problems, replay.dropped), ([], {5: 4}))
    check("occupancy from the accepted requests", replay.max_occupancy(), 4)


def pacing_cases():
    check("ns per cycle at 333 MHz", float(cycle_ns()), 50_381_707 / 2**24)
    check("1 Gb/s", gbps(32_000), 1.0)

    # 1,000 bytes every 80 ns is 100 Gb/s, with the last grant's bytes left out
    cycles = list(range(0, 4000, 80))
    lengths = [1000] * len(cycles)
    rates = sliding_window_rates(cycles, lengths, Fraction(1), window_ns=800, step_ns=400)
    check("sliding windows at 100 Gb/s", {r for _, r, _ in rates}, {3_200_000})
    check("window count", len(rates), 8)
    check("agrees with window_rate",
          rates[0][1], window_rate([(c, 1000) for c in cycles if c < 800]))

    # A gap one grant late reads 10% slow in a ten-gap window
    cycles = [0, 80, 160, 240, 320, 400, 480, 560, 640, 720, 880]
    rates = sliding_window_rates(cycles, [1000] * len(cycles), Fraction(1), window_ns=1000,
                                 step_ns=1000, last=1000)
    check("late grant", rates[0][1], Fraction(10_000 * 256_000, 880))
    check("too few grants", sliding_window_rates([0], [100], Fraction(1)), [])

    # Every placement: the runs held by starts a quarter cycle apart, found by brute force
    rng = random.Random(5)
    cycles = sorted(rng.sample(range(2000), 120))
    lengths = [rng.choice((162, 1122, 4194)) for _ in cycles]
    first, last, window = 100, 1900, 250
    runs = set()
    for k in range(4 * first, 4 * (last - window) + 1):
        start = Fraction(k, 4)
        held = [i for i, c in enumerate(cycles) if start <= c < start + window]
        if len(held) >= 2:
            runs.add((held[0], held[-1]))
    want = {Fraction(sum(lengths[i:j]) * 256_000, cycles[j] - cycles[i]) for i, j in runs}
    got = every_window_rates(cycles, lengths, Fraction(1), window_ns=window, first=first,
                             last=last)
    check("every placement, same rates as the brute force", {r for _, r, _ in got} == want, True)
    check("every placement, one entry a run", len(got), len(runs))
    check("every placement holds the grid's windows",
          {r for _, r, _ in sliding_window_rates(cycles, lengths, Fraction(1), window_ns=window,
                                                 step_ns=50, first=first, last=last)} <= want,
          True)

    check("Jain equal", jain_index([5, 5, 5, 5]), 1.0)
    check("Jain one of two", jain_index([7, 0]), 0.5)
    check("Jain empty", jain_index([0, 0]), 0.0)

    # Pacing one QP with the departure rule gives its rate exactly
    d = Fraction(0)
    ivl = interval_exact(320_000)
    times = []
    for _ in range(20):
        times.append(d)
        d = next_departure(d, d, 256, 4194, ivl)
    check("departures at 10 Gb/s", window_rate([(t, 4194) for t in times]), 320_000)


def paced_run(rng, rate, allowance_ns, limit, drop_positive=False, small_late=False,
              drop_small=False):
    """One QP paced by the departure rule with corrections that land 1 to `limit` cycles
    after their reports, grants held off at random and reports 1 to 60 cycles late. With
    `small_late` a positive correction below SMALL_POSITIVE_NS is charged instead in the
    departure that follows the first grant taken `limit` or more cycles after its report, the
    latest the rule allows, and with `drop_small` it is never charged. Returns the (shown,
    taken, length) grants and the (cycle, length, adj) reports."""
    tb_inc = 50_381_707
    unit = UNITS_PER_NS >> 16
    mant, exp = interval_nearest(rate)
    ivl = mant << exp
    reference = reference_interval(rate)
    d = 0
    landing = {}
    small = []
    reports = [(1000, 162, 0)]
    grants = []
    shown = None
    report_at = 1000
    for cycle in range(1001, 40_000):
        for adj in landing.pop(cycle, []):
            if not (drop_positive and adj > 0):
                d += adj * ivl // unit * unit
        now = cycle * tb_inc * (UNITS_PER_NS >> 24) // unit * unit
        if cycle == 1001:
            d = max(d, now - allowance_ns * UNITS_PER_NS)
        if shown is None and now >= d:
            shown = cycle
        if shown is not None and rng.random() < 0.8:
            charged = rng.choice([162, 600, 4194])
            sent = rng.choice([charged, charged, 64, 162, 4194, 9000])
            grants.append((shown, cycle, charged))
            shown = None
            d = max(d, now - allowance_ns * UNITS_PER_NS) + charged * ivl // unit * unit
            for entry in [e for e in small if cycle >= e[0] + limit]:
                small.remove(entry)
                if not drop_small:
                    d += entry[1] * ivl // unit * unit
            if sent != charged:
                adj = sent - charged
                report_at = max(report_at + 1, cycle + rng.randint(1, 60))
                reports.append((report_at, charged, adj))
                if small_late and 0 < adj and adj * reference < SMALL_POSITIVE_NS:
                    small.append((report_at, adj))
                else:
                    landing.setdefault(report_at + rng.randint(1, limit), []).append(adj)
    return grants, sorted(reports)


def early_grants(rate, allowance, limit, grants, reports, reference=None):
    mant, exp = interval_nearest(rate)
    reference = reference_interval(rate) if reference is None else reference
    model = DepartureBound(50_381_707, mant, exp, allowance, limit, 4, 4, reference)
    events = sorted([(c, 1, (n, a)) for c, n, a in reports] +
                    [(s, 0, (t, n)) for s, t, n in grants], key=lambda e: e[:2])
    early = 0
    for cycle, kind, (a, b) in events:
        if kind:
            model.report(cycle, a, b)
        else:
            result = model.grant(cycle, a, b)
            early += result is not None and result[1] < 0
    return early, model


def departure_cases():
    rng = random.Random(7)
    for rate, allowance in ((12_800_000, 256), (400_000, 0), (1_600_000, 256), (3_200_000, 0)):
        name = f"departure bound at rate {rate}, allowance {allowance}"
        grants, reports = paced_run(rng, rate, allowance, 54)
        early, model = early_grants(rate, allowance, 54, grants, reports)
        check(f"{name}: early grants over {model.checked} with {model.counted} corrections",
              early, 0)

        # The bound is sound only with the limit the corrections keep to
        early, _ = early_grants(rate, allowance, 2, grants, reports)
        check(f"{name}, limit taken as 2 cycles: early grants found", early > 0, True)

        grants, reports = paced_run(rng, rate, allowance, 54, drop_positive=True)
        early, _ = early_grants(rate, allowance, 54, grants, reports)
        check(f"{name}, positive corrections lost: early grants found", early > 0, True)

        # Positive corrections below 128 ns charged one grant late, the latest the rule allows
        grants, reports = paced_run(rng, rate, allowance, 54, small_late=True)
        small = sum(1 for c, _, a in reports if 0 < a and a * reference_interval(rate) < 128)
        early, model = early_grants(rate, allowance, 54, grants, reports)
        check(f"{name}, {small} small positive corrections charged one grant late: early grants "
              f"over {model.checked}", early, 0)
        if small:
            # Held to the rule before it let a grant overtake a small correction
            early, _ = early_grants(rate, allowance, 54, grants, reports, Fraction(10**9))
            check(f"{name}, the same grants under the earlier rule: early grants found",
                  early > 0, True)

            grants, reports = paced_run(rng, rate, allowance, 54, small_late=True,
                                        drop_small=True)
            early, _ = early_grants(rate, allowance, 54, grants, reports)
            check(f"{name}, small positive corrections never charged: early grants found",
                  early > 0, True)


def small_correction_case():
    """One QP at 400 Gb/s, allowance 0, granted 1,000 bytes in the cycle each departure
    passes. After its third grant a report corrects it by +5,000 bytes (102 ns, below 128 ns),
    and the pacer charges that in the departure that follows the first grant taken 54 or more
    cycles after the report, or never. Returns the margins as (cycle, margin in ns) and the
    cycle of that grant."""
    rate = 12_800_000
    tb_inc = 50_381_707
    mant, exp = interval_nearest(rate)
    unit = UNITS_PER_NS >> 16
    step = 1000 * (mant << exp) // unit * unit
    amount = 5000 * (mant << exp) // unit * unit

    def run(charged, reference):
        model = DepartureBound(tb_inc, mant, exp, 0, 54, 4, 4, reference)
        d = None
        pending = None
        margins = []
        last_chance = None
        for cycle in range(100, 600):
            now = cycle * tb_inc * (UNITS_PER_NS >> 24) // unit * unit
            if d is None:
                model.report(cycle, 1000, 0)
                d = now
                continue
            if now < d:
                continue
            margins.append((cycle, Fraction(model.grant(cycle, cycle, 1000)[1], UNITS_PER_NS)))
            d = max(d, now) + step
            if pending is not None and cycle >= pending + 54:
                pending = None
                last_chance = cycle
                if charged:
                    d += amount
            if len(margins) == 3:
                pending = cycle + 2
                model.report(pending, 1000, 5000)
        return margins, last_chance

    margins, last_chance = run(True, reference_interval(rate))
    check("+5,000 bytes at 400 Gb/s charged one grant late: early grants",
          sum(1 for _, m in margins if m < 0), 0)
    margins, _ = run(True, Fraction(10**9))
    check("the same grants under the earlier rule: the grant that takes the correction is early",
          [c for c, m in margins if m < 0][:1], [last_chance])
    margins, _ = run(False, reference_interval(rate))
    early = [c for c, m in margins if m < 0]
    check("+5,000 bytes never charged: the first early grant is the one after the last chance",
          early[:1] and early[0] > last_chance and
          early[0] == min(c for c, _ in margins if c > last_chance), True)


def main():
    notify_cases()
    pacing_cases()
    departure_cases()
    small_correction_case()
    if failures:
        print(f"TEST FAILED: {failures} cases")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
