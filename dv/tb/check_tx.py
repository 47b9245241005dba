#!/usr/bin/env python3
"""Checks the grant and CNP logs of a transmit-path test against the reference model."""
import bisect
import os
import sys
from collections import defaultdict
from fractions import Fraction

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from vgmodel.notify import PortReplay, spacing_violations  # noqa: E402
from vgmodel.pacing import (UNITS_PER_NS, DepartureBound, cycle_ns,  # noqa: E402
                            every_window_rates, gbps, interval_nearest, interval_value,
                            jain_index, next_departure, reference_interval)

TOLERANCE = Fraction(5, 1000)
QUEUE_DEPTH = 64
STALE_CYCLES = 40_000

# Requests in the decision pipeline and the one presented at the port, beyond the queue
OCCUPANCY_SLACK = 4

# Interface specification, section Backlog reports: a correction reaches the schedule
# pipeline within 52 cycles of its report, and a QP in a class head register two cycles later.
# A positive correction below 128 ns is charged at the latest after the first grant taken
# that many cycles after its report.
CORRECTION_LIMIT_CYCLES = 52 + 2

# A grant's departure is computed within this many cycles of the grant, with now taken at
# the earliest. The soak's departure check uses the same four cycles.
DEPARTURE_EARLY_CYCLES = 4
DEPARTURE_LATE_CYCLES = 4

# The departure check takes now this many cycles before the grant, since the head register
# can compute a departure before the grant it follows is taken, and L x ivl one fraction LSB
# short for the pacer's truncation
NOW_LAG = 4
DEPARTURE_FRACTION = Fraction(1, 1 << 16)


# Interface specification, section Grants: a QP counts as waiting 64 + 4k cycles after it is
# due, and at most 8 counted cycles in a row pass without a grant. A report that changes the
# length, empties the QP or carries a positive adj keeps its class out of the count for 64
# cycles.
WAIT_CYCLES = 64
RUN_CYCLES = 8
REPORT_WINDOW_CYCLES = 64
SLOT_NS = 16

# Interface specification, section Backlog reports: a new head length applies to every grant
# presented from six cycles after its report is accepted
NEW_LENGTH_CYCLES = 6

# Class modes as in vg_pkg
MODE_STATIC = 1
MODE_UNLIMITED = 2

# A static class's QPs are held to their departures from this many cycles after the last
# commit, which covers the static interval reaching the class heads
COMMIT_SETTLE_CYCLES = 64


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
    lengths_figure = False

    def __init__(self, wd):
        self.wd = wd
        self.failures = 0
        self.ns_per_cycle = cycle_ns()
        self.tb_inc = 50_381_707
        self.grants = None
        self.by_qp = None
        self.reports = None
        self.shown = None
        self.departure_results = {}
        self.classes = {}
        self.destroyed = set()
        self.held = {}
        self.sent = None
        self.lateness = None

    def fail(self, text):
        self.failures += 1
        print(f"CHECK FAILED: {text}")

    def load_grants_rows(self):
        if self.grants is None:
            self.grants = read_rows(os.path.join(self.wd, "grants.txt"), 5)
            if self.grants is None:
                self.fail("grants.txt is missing")
                self.grants = []
        return self.grants

    def load_grants(self):
        if self.by_qp is None:
            self.by_qp = defaultdict(list)
            for row in self.load_grants_rows():
                self.by_qp[row[1]].append((row[0], row[3]))
        return self.by_qp

    def load_shown(self):
        """Each QP's grants as (cycle first shown, cycle taken, length)."""
        if self.shown is None:
            self.shown = defaultdict(list)
            for row in self.load_grants_rows():
                if len(row) < 5 or row[4] > row[0]:
                    self.fail("grants.txt has no valid first-shown cycle")
                    break
                self.shown[row[1]].append((row[4], row[0], row[3]))
        return self.shown

    def load_reports(self):
        if self.reports is None:
            self.reports = defaultdict(list)
            rows = read_rows(os.path.join(self.wd, "reports.txt"), 5)
            if rows is None:
                self.fail("reports.txt is missing")
                rows = []
            for cycle, qpn, _, length, adj in rows:
                self.reports[qpn].append((cycle, length, adj))
        return self.reports

    def departures(self, label, qpn, rate, allowance_ns, first=None, last=None):
        """No grant of the QP is shown before the lowest departure that the pacer's rule gives
        with its corrections landing anywhere inside their limit. With `first`, only the grants
        shown from `first` to `last` are held, for a QP whose rate is fixed only there. The bound
        then starts at the first of them, whose departure is at least now - allowance plus its
        own length, and takes in the negative corrections reported up to the limit before."""
        mant, exp = interval_nearest(rate)
        model = DepartureBound(self.tb_inc, mant, exp, allowance_ns, CORRECTION_LIMIT_CYCLES,
                               DEPARTURE_EARLY_CYCLES, DEPARTURE_LATE_CYCLES,
                               reference_interval(rate))
        reports = self.load_reports()[qpn]
        shown = self.load_shown()[qpn]
        if first is not None:
            # A report before the first grant held is no activation the bound can start from
            model.active = True
            end = last if last is not None else float("inf")
            reports = [r for r in reports if first - CORRECTION_LIMIT_CYCLES <= r[0] <= end]
            shown = [g for g in shown if first <= g[0] <= end]
        events = [(cycle, 1, (length, adj)) for cycle, length, adj in reports]
        events += [(cycle, 0, (taken, length)) for cycle, taken, length in shown]

        # A report taken in the cycle a grant is shown cannot have moved that grant
        events.sort(key=lambda e: (e[0], e[1]))
        early = []
        least = None
        for cycle, kind, (a, b) in events:
            if kind == 1:
                model.report(cycle, a, b)
                continue
            result = model.grant(cycle, a, b)
            if result is None:
                continue
            margin = Fraction(result[1], UNITS_PER_NS)
            if least is None or margin < least[0]:
                least = (margin, cycle)
            if margin < 0:
                early.append((cycle, -margin))
        self.departure_results.setdefault(label, []).append((qpn, model, least, early))
        for cycle, amount in early[:10]:
            self.fail(f"{label}: QP {qpn} shown at cycle {cycle}, {float(amount):.2f} ns before "
                      f"its departure bound")
        if len(early) > 10:
            self.fail(f"{label}: {len(early) - 10} further early grants of QP {qpn}")

    def departure_coverage(self, rate_lines):
        """Extends the departure check to the QPs whose pacing the test fixed without asking
        for it: every QP of a static class from the last commit on, and every QP with a window
        rate over that window. The reference departure does not apply to unlimited classes, and
        a DCQCN QP without a window rate has no rate stated to hold it to."""
        shown = self.load_shown()
        by_qp_class = defaultdict(set)
        for row in self.load_grants_rows():
            by_qp_class[row[1]].add(row[2])
        granted = sorted(q for q, g in shown.items() if g)
        if not self.classes:
            own = sum(1 for q in granted if q in self.held)
            print(f"MEASURED: departure coverage: the test noted no class settings, {own} of "
                  f"{len(granted)} granted QPs held by the test's own departures lines")
            return
        reasons = defaultdict(int)
        static_qps = 0
        window_qps = set()
        windows = 0
        rates = defaultdict(list)
        for label, qpn, rate, first, last in rate_lines:
            rates[qpn].append((label, rate, first, last))
        for qpn in granted:
            if qpn in self.held:
                continue
            classes = by_qp_class[qpn]
            tc = min(classes)
            mode, allowance, static_rate, since = self.classes[tc]
            if (len(classes) == 1 and mode == MODE_STATIC and qpn not in self.destroyed):
                start = since + COMMIT_SETTLE_CYCLES
                if sum(1 for g in shown[qpn] if g[0] >= start) >= 2:
                    self.departures(f"static_class_{tc}", qpn, static_rate, allowance, start)
                    self.held[qpn] = "static"
                    static_qps += 1
                    continue
            if rates[qpn]:
                for label, rate, first, last in rates[qpn]:
                    self.departures("rate_windows", qpn, rate, allowance, first, last)
                    windows += 1
                self.held[qpn] = "window"
                window_qps.add(qpn)
                continue
            if mode == MODE_UNLIMITED:
                reasons["of an unlimited class, where D does not apply"] += 1
            elif mode == MODE_STATIC and qpn in self.destroyed:
                reasons["destroyed and created again in a static class, with no window rate"] += 1
            elif mode == MODE_STATIC:
                reasons["of a static class with fewer than two grants after the last commit"] += 1
            elif len(classes) > 1:
                reasons["granted in more than one class, with no window rate"] += 1
            else:
                reasons["of a DCQCN class with no window rate, so no rate is stated"] += 1
        own = sum(1 for q in granted if self.held.get(q) == "own")
        text = ", ".join(f"{n} {why}" for why, n in sorted(reasons.items())) or "none"
        print(f"MEASURED: departure coverage: {len(granted)} granted QPs, {own} held by the "
              f"test's own departures lines, {static_qps} of static classes from "
              f"{COMMIT_SETTLE_CYCLES} cycles after the last commit, {len(window_qps)} over "
              f"{windows} window-rate spans; not held: {text}")

    def departure_summary(self):
        """A line per QP for small groups and one per label. A label whose corrections were
        never followed by a grant fails, since the check then tested nothing."""
        for label, results in self.departure_results.items():
            for qpn, model, least, early in results if 1 < len(results) <= 40 else []:
                where = f"{float(least[0]):.2f} ns at cycle {least[1]}" if least else "none"
                print(f"MEASURED: departures {label}: QP {qpn}, {model.checked} grants held to "
                      f"the departure bound, {model.reported} corrections reported, "
                      f"{model.counted} followed by a grant, least margin {where}, "
                      f"{len(early)} grants early")
            checked = sum(model.checked for _, model, _, _ in results)
            reported = sum(model.reported for _, model, _, _ in results)
            counted = sum(model.counted for _, model, _, _ in results)
            early = sum(len(e) for _, _, _, e in results)
            margins = [(least[0], qpn, least[1]) for qpn, _, least, _ in results if least]
            where = "none"
            if margins:
                margin, qpn, cycle = min(margins)
                where = f"{float(margin):.2f} ns (QP {qpn} at cycle {cycle})"
            qps = len({qpn for qpn, _, _, _ in results})
            spans = f" ({len(results)} spans)" if len(results) != qps else ""
            print(f"MEASURED: departures {label}: {qps} QPs{spans}, {checked} grants held to "
                  f"the departure bound with corrections inside {CORRECTION_LIMIT_CYCLES} "
                  f"cycles, {reported} corrections reported, {counted} followed by a grant, "
                  f"least margin {where}, {early} grants early")
            if checked == 0:
                self.fail(f"{label}: no grant was held to a departure bound")
            if reported and not counted:
                self.fail(f"{label}: no correction was followed by a grant")

    def latest(self, label, qpn, rate, allowance_ns, stamp_cycle, stamp_ns, last):
        """Every grant of a lone QP of a static or DCQCN class at a fixed rate, gnt_ready_i high
        and no CNP request, comes by the latest cycle the grant-gap rule allows after its
        reference departure D. The timebase is taken from a TIME_LO read sampled at
        stamp_cycle, and now is placed one cycle early, so a deadline is never too early."""
        ivl = reference_interval(rate)

        def now(cycle):
            return stamp_ns + (cycle - stamp_cycle - 1) * self.ns_per_cycle

        def deadline(d, windows):
            slot_end = (d // SLOT_NS + 1) * SLOT_NS
            due = stamp_cycle + 1 + int((slot_end - stamp_ns) // self.ns_per_cycle)
            while now(due) <= slot_end:
                due += 1
            end = due + WAIT_CYCLES + RUN_CYCLES + 1
            end += sum(REPORT_WINDOW_CYCLES + 1 for w in windows if w + REPORT_WINDOW_CYCLES >= due)
            return due, end

        events = [(cycle, 0, (length, adj)) for cycle, length, adj in self.load_reports()[qpn]]
        events += [(taken, 1, (length, 0)) for _, taken, length in self.load_shown()[qpn]]
        events.sort(key=lambda e: (e[0], e[1]))
        d = None
        head = 0
        windows = []
        checked = 0
        worst = None
        late = []
        for cycle, kind, (length, adj) in events:
            if kind == 0:
                if length != head or adj > 0:
                    windows.append(cycle)
                if length and not head and d is not None:
                    d = max(d, now(cycle))
                elif length and d is None:
                    d = now(cycle)
                if d is not None and adj > 0:
                    d += adj * ivl
                head = length
                continue
            if d is None:
                continue
            due, end = deadline(d, windows)
            checked += 1
            if worst is None or cycle - end > worst[0]:
                worst = (cycle - end, cycle, due)
            if cycle > end:
                late.append((cycle, due, end))
            d = max(d, now(cycle)) + length * ivl
            windows = [w for w in windows if w + REPORT_WINDOW_CYCLES >= cycle]
        if head and d is not None:
            due, end = deadline(d, windows)
            if end < last:
                late.append((None, due, end))
        if worst:
            print(f"MEASURED: latest grant {label}: QP {qpn}, {checked} grants held to the "
                  f"grant-gap rule, closest {-worst[0]} cycles before its deadline (grant at "
                  f"cycle {worst[1]}, due at {worst[2]})")
        if not checked:
            self.fail(f"{label}: no grant of QP {qpn} was held to the grant-gap rule")
        for cycle, due, end in late[:10]:
            if cycle is None:
                self.fail(f"{label}: QP {qpn} due at cycle {due} and not granted by cycle {end} "
                          f"nor by the end of the run at {last}")
            else:
                self.fail(f"{label}: QP {qpn} due at cycle {due}, granted at cycle {cycle}, "
                          f"{cycle - end} cycles after the latest cycle {end}")

    def sent_lengths(self, qpn):
        """Bytes the transport sent for each grant of the QP, from the sent log."""
        sent_rows = self.load_sent()[0]
        if sent_rows is None:
            self.fail("sent.txt is missing")
            return None
        sent = {(cycle, q): length for cycle, q, _, length in sent_rows}
        lengths = []
        for cycle, _ in self.load_grants()[qpn]:
            if (cycle, qpn) not in sent:
                self.fail(f"QP {qpn}: grant at cycle {cycle} has no row in sent.txt")
                return None
            lengths.append(sent[(cycle, qpn)])
        return lengths

    def rate(self, label, qpn, rate, first, last, pattern=None, sent=False):
        grants = self.load_grants()[qpn]
        if sent:
            lengths = self.sent_lengths(qpn)
            if lengths is None:
                return
        elif pattern:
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
        self.window_ends(qpn, cycles, start, seen, windows)
        if worst > TOLERANCE:
            self.fail(f"{label}: window from cycle {float(start):.0f} at {gbps(seen):.4f} Gb/s, "
                      f"{float(worst) * 100:.3f}% from {gbps(rate):.4f} Gb/s")

    def load_lateness(self):
        """Lateness in ns of each grant against the pacer's departure, keyed by (qpn, cycle),
        from the lateness.txt that some tests write. Empty when there is none."""
        if self.lateness is None:
            self.lateness = {}
            path = os.path.join(self.wd, "lateness.txt")
            if os.path.exists(path):
                with open(path) as f:
                    for line in f:
                        words = line.split()
                        if words and not words[0].startswith("#"):
                            self.lateness[(int(words[0]), int(words[1]))] = float(words[2])
        return self.lateness

    def window_ends(self, qpn, cycles, start, seen, windows):
        """The first and last grant of the worst window, with their lateness where the test
        logged it"""
        count = next(n for s, r, n in windows if s == start and r == seen)
        first = bisect.bisect_left(cycles, start)
        ends = [cycles[first], cycles[first + count - 1]]
        late = self.load_lateness()
        text = ", ".join(f"{c}" + (f" ({late[(qpn, c)]:.1f} ns late)" if (qpn, c) in late else "")
                         for c in ends)
        print(f"MEASURED: worst window of QP {qpn}: {count} grants, first and last at cycles "
              f"{text}")

    def departure(self, label, qpn, rate, allowance):
        """Every grant of the QP at or after the lower bound of its departure, which each grant
        of length L moves to max(d, now - allowance) + L x ivl. The grants must be taken in the
        cycle they are presented (transport always ready). The first grant starts the bound
        from now - allowance."""
        grants = self.load_grants()[qpn]
        if len(grants) < 2:
            self.fail(f"{label}: fewer than two grants of QP {qpn}")
            return
        ivl = interval_value(*interval_nearest(rate))
        bound = None
        least = None
        for cycle, length in grants:
            shown = cycle * self.ns_per_cycle
            if bound is not None:
                margin = shown - bound
                if least is None or margin < least[0]:
                    least = (margin, cycle)
                if margin < 0:
                    self.fail(f"{label}: QP {qpn} granted at cycle {cycle}, "
                              f"{float(-margin):.3f} ns before its departure's lower bound")
            now = (cycle - NOW_LAG) * self.ns_per_cycle
            floor = now - allowance if bound is None else bound
            bound = next_departure(floor, now, allowance, length, ivl) - DEPARTURE_FRACTION
        print(f"MEASURED: departure {label}: QP {qpn}, {len(grants) - 1} grants held to the "
              f"rule at {float(ivl):.6f} ns per byte and {allowance} ns allowance, least margin "
              f"{float(least[0]):.3f} ns at cycle {least[1]}")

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

    def load_sent(self):
        """The sent log's rows, the QPs with reports still waiting when it was closed or lost
        at a reset, and whether it was closed at all."""
        if self.sent is None:
            rows, owed, lost, closed = [], {}, set(), False
            path = os.path.join(self.wd, "sent.txt")
            if os.path.exists(path):
                with open(path) as f:
                    for line in f:
                        words = line.split()
                        if not words:
                            continue
                        if words[0] != "#":
                            rows.append(tuple(int(w) for w in words[:4]))
                        elif words[1:2] == ["owed"]:
                            owed[int(words[2])] = int(words[3])
                        elif words[1:2] == ["lost"]:
                            lost.add(int(words[3]))
                        elif words[1:2] == ["end"]:
                            closed = True
                self.sent = (rows, owed, lost, closed)
            else:
                self.sent = (None, owed, lost, closed)
        return self.sent

    def contract(self, label, qpns, implicit=False):
        """A grant first shown six or more cycles after a report of its QP must carry that
        report's length or the length of a report taken since, so only a grant shown while the
        report after the QP's previous grant was still owed can differ from the packet sent.
        Over each QP, the lengths charged plus every adj equal the bytes sent, which holds only
        if each difference reached the port in exactly one report. Grants the transport dropped
        on an emptied queue send nothing and are left out of the charge. A QP with a report
        still waiting at the end of the run, or lost at a reset, cannot balance and is listed
        and left out."""
        sent_rows, owed_at_end, lost, closed = self.load_sent()
        if sent_rows is None:
            self.fail(f"{label}: sent.txt is missing")
            return
        if not closed:
            self.fail(f"{label}: sent.txt was not closed by the transport")
        shown_by_qp = self.load_shown()
        if implicit and not any(shown_by_qp.values()):
            print(f"MEASURED: report contract {label}: no grant taken, so no charge to balance")
            return
        sent_by_qp = defaultdict(list)
        for cycle, qpn, charged, sent in sent_rows:
            sent_by_qp[qpn].append((cycle, charged, sent))
        reports = self.load_reports()
        if not qpns:
            qpns = sorted(q for q, g in shown_by_qp.items() if g)
        left_out = sorted(q for q in qpns if q in owed_at_end or q in lost)
        if left_out:
            waiting = sum(owed_at_end.get(q, 0) for q in left_out)
            print(f"MEASURED: report contract {label}: {len(left_out)} QPs left out of the "
                  f"balance, {waiting} reports still waiting at the end and "
                  f"{sum(1 for q in left_out if q in lost)} QPs with reports lost at a reset or a destroy "
                  f"(QPs {', '.join(str(q) for q in left_out[:10])}"
                  f"{' ...' if len(left_out) > 10 else ''})")
        qpns = [q for q in qpns if q not in left_out]
        if not qpns:
            self.fail(f"{label}: no QP left to balance")
        dropped = sum(1 for _, q, _, sent in sent_rows if sent == 0 and q in qpns)
        grants = stale = owed = differing = corrections = unbalanced = 0
        adj_total = 0
        for qpn in qpns:
            shown = shown_by_qp[qpn]
            rows = sent_by_qp[qpn]
            if [(t, length) for _, t, length in shown] != [(c, g) for c, g, _ in rows]:
                self.fail(f"{label}: QP {qpn}: the grants of sent.txt and grants.txt differ")
                continue
            stated = [(cycle, length) for cycle, length, _ in reports[qpn]]
            k = 0
            head = None
            applied = None
            previous = None
            recent = 0
            for (first, taken, length), (_, _, sent) in zip(shown, rows):
                while k < len(stated) and stated[k][0] + NEW_LENGTH_CYCLES <= first:
                    applied, head = stated[k]
                    k += 1
                recent = max(recent, k)
                while recent < len(stated) and stated[recent][0] <= first:
                    recent += 1
                grants += 1
                if previous is not None and (applied is None or applied <= previous):
                    owed += 1
                previous = taken
                if sent and sent != length:
                    differing += 1
                newer = {n for _, n in stated[k:recent]}
                if head and length != head and length not in newer:
                    stale += 1
                    if stale <= 10 and not self.lengths_figure:
                        self.fail(f"{label}: QP {qpn} shown at cycle {first} with {length} "
                                  f"bytes, {NEW_LENGTH_CYCLES} or more cycles after a report of "
                                  f"{head}")
            charged = sum(g for _, g, sent in rows if sent)
            sent_bytes = sum(sent for _, _, sent in rows)
            adj = sum(a for _, _, a in reports[qpn])
            corrections += sum(1 for _, _, a in reports[qpn] if a)
            adj_total += adj
            if charged + adj != sent_bytes:
                unbalanced += 1
                if unbalanced <= 10:
                    self.fail(f"{label}: QP {qpn} charged {charged} bytes with {adj} of adj, "
                              f"{sent_bytes} bytes sent")
        if stale > 10 and not self.lengths_figure:
            self.fail(f"{label}: {stale - 10} further grants with a stale length")
        if stale and self.lengths_figure:
            print(f"MEASURED: report contract {label}: the stale lengths are counted here and "
                  f"checked in the test of the same load named _lengths")
        print(f"MEASURED: report contract {label}: {len(qpns)} QPs, {grants} grants, {owed} "
              f"taken while a report of the QP was owed, {differing} charged other than the "
              f"packet sent, {dropped} dropped by the transport on an emptied queue, {stale} "
              f"shown with a stale length, {corrections} non-zero adj (sum {adj_total}), "
              f"{unbalanced} QPs whose charge plus adj differs from the bytes sent")
        if not grants:
            self.fail(f"{label}: no grant to check")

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
    options = dict(arg.split("=", 1) for arg in sys.argv[2:])
    checker = Checker(wd)
    checker.lengths_figure = options.get("lengths") == "figure"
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
                checker.tb_inc = int(words[1])
                checker.ns_per_cycle = cycle_ns(checker.tb_inc)
            elif words[0] == "np_class":
                n_class[int(words[1])] = int(words[2])
            elif words[0] == "np_qp":
                qp_class[int(words[1])] = int(words[2])
            elif words[0] == "np_dropped":
                dropped[int(words[1])] = int(words[2])
            elif words[0] == "class":
                c, mode, allowance, static_rate, since = (int(w) for w in words[1:6])
                checker.classes[c] = (mode, allowance, static_rate, since)
            elif words[0] == "destroyed":
                checker.destroyed.add(int(words[1]))
            else:
                actions.append(words)
    if not actions:
        checker.fail("the test wrote nothing to check")

    def n_of(qpn):
        return n_class[qp_class[qpn]]

    rate_lines = []
    for words in actions:
        kind = words[0]
        if kind == "rate":
            rate_lines.append((words[1], int(words[2]), int(words[3]), int(words[4]),
                               int(words[5])))
            pattern = [int(w) for w in words[6].split(",")] if len(words) > 6 else None
            checker.rate(words[1], int(words[2]), int(words[3]), int(words[4]), int(words[5]),
                         pattern)
        elif kind == "rate_sent":
            # As rate, with the bytes of each grant taken from the sent log
            rate_lines.append((words[1], int(words[2]), int(words[3]), int(words[4]),
                               int(words[5])))
            checker.rate(words[1], int(words[2]), int(words[3]), int(words[4]), int(words[5]),
                         sent=True)
        elif kind == "departures":
            checker.departures(words[1], int(words[2]), int(words[3]), int(words[4]))
            checker.held[int(words[2])] = "own"
        elif kind == "departure":
            checker.departure(words[1], int(words[2]), int(words[3]), int(words[4]))
        elif kind == "latest":
            checker.latest(words[1], *(int(w) for w in words[2:8]))
        elif kind == "jain":
            checker.jain(words[1], int(words[2]), int(words[3]), float(words[4]),
                         [int(w) for w in words[5:]])
        elif kind == "jain_values":
            checker.jain_values(words[1], float(words[2]), [int(w) for w in words[3:]])
        elif kind == "contract":
            checker.contract(words[1], [int(w) for w in words[2:]])
        elif kind == "np_check":
            checker.np_check(n_of, dropped)
        elif kind == "np_spacing":
            checker.np_spacing(n_of)
        else:
            checker.fail(f"unknown line in tx_expect.txt: {' '.join(words)}")

    # Every run that took grants has its charges balanced and its paced QPs held to their
    # departures, whether or not the test asked for it
    if not any(words[0] == "contract" for words in actions):
        checker.contract("all_qps", [], implicit=True)
    checker.departure_coverage(rate_lines)
    checker.departure_summary()
    if checker.failures:
        print(f"CHECK FAILED: {checker.failures} problems")
        return 1
    print("check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
