#!/usr/bin/env python3
"""Replays a reaction-point test's event trace through the reference model."""
import bisect
import os
import sys
from collections import Counter, defaultdict
from dataclasses import replace

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
from vgmodel import ByteCounter, ClassParam, TraceChecker, parse_trace_line, reset_params  # noqa: E402
from vgmodel.fields import CLASS_PARAM  # noqa: E402

NS_PER_CYCLE = 50_381_707 / (1 << 24)
US_MOD = 1 << 32
MAX_REPORTS = 40

errors = 0


def error(msg):
    global errors
    errors += 1
    if errors <= MAX_REPORTS:
        print(f"ERROR: {msg}")


def read_setup(path):
    """Parameter phases, commits, timebase loads, options and expectations written by the test."""
    phases = {0: reset_params()}
    commits, loads, options, expects = [], [], {}, {}
    with open(path) as f:
        for line in f:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            kind = words[0]
            if kind == "phase":
                index, tc = int(words[1]), int(words[3])
                values = dict(w.split("=") for w in words[4:])
                prm = ClassParam(**{k: int(v) for k, v in values.items()
                                    if k in CLASS_PARAM.names})
                phases.setdefault(index, reset_params())[tc] = prm
            elif kind == "commit":
                commits.append((int(words[1]), int(words[2]), int(words[3])))
            elif kind == "tbload":
                loads.append((int(words[1]), int(words[2])))
            elif kind == "option":
                options[words[1]] = [int(w) for w in words[2:]]
            elif kind == "expect":
                expects[words[1]] = int(words[2])
    return phases, sorted(commits, key=lambda c: c[1]), loads, options, expects


def read_stimulus(path):
    cnps, completions = [], []
    if not os.path.exists(path):
        return cnps, completions
    with open(path) as f:
        for line in f:
            words = line.split()
            if words and words[0] == "cnp":
                cnps.append((int(words[1]), int(words[2])))
            elif words and words[0] == "cpl":
                completions.append((int(words[1]), int(words[2]), int(words[3])))
    return cnps, completions


def loose_equal(expected, seen):
    """Contexts equal apart from the deadline of a timer that the model has not armed."""
    for armed, name in (("k_armed", "k_deadline"), ("t_armed", "t_deadline")):
        if not getattr(expected, armed):
            expected = replace(expected, **{name: getattr(seen, name)})
    return expected == seen


def replay(records, phases, commits, options, loads):
    """Checks every record bit for bit. Returns the checker and per-record facts."""
    # The deadline of a timer that is not armed is compared only where the specification
    # fixes it (create and destroy keep it); disarming after an increase is counted apart.
    checker = TraceChecker(phases[0], strict_deadlines=False)
    loose = Counter()
    current = 0
    lateness = []
    early = 0
    last_now = 0
    last_cycle = 0
    settle = options.get("settle", [0])[0]
    late_limit = options.get("late_limit", [None])[0]

    for cycle, rec in records:
        low = max([i for i, _, done in commits if done < cycle] + [current])
        high = max([i for i, start, _ in commits if start <= cycle] + [low])
        chosen = low
        for index in range(low, high + 1):
            expected, problems = checker.expect(rec, phases[index])
            if not problems and loose_equal(expected, rec.ctx):
                chosen = index
                break
        current = chosen

        prior = checker.state(rec.qpn)
        # An empty record of a DCQCN class is a timer event too, and counts when a deadline
        # had passed, however long ago. Out of DCQCN mode an empty record that moved a passed
        # deadline is a timer event, and one that moved none may be a byte event.
        dcqcn = phases[current][prior.tc].dcqcn
        rearmed = (not rec.cfg and not rec.op and prior.created and not dcqcn
                   and bool(checker.due(rec.qpn, prior, rec.now_us))
                   and (rec.ctx.k_deadline, rec.ctx.t_deadline)
                   != (prior.k_deadline, prior.t_deadline))
        timer = not rec.cfg and (rec.op.alpha_decay or rec.op.inc_timer or rearmed or (
            not rec.op and prior.created and dcqcn))
        late = checker.lateness(rec.qpn, prior, rec.now_us) if timer else None
        if timer and (rec.op or late is not None):
            if late is not None:
                lateness.append((cycle, late))
                if late_limit is not None and cycle >= settle and late > late_limit:
                    error(f"cycle {cycle}: QP {rec.qpn} timer applied {late} us after its "
                          f"deadline (limit {late_limit})")
        elif timer:
            early += 1

        if any(last_cycle < c <= cycle for c, _ in loads):
            last_now = rec.now_us
        if (rec.now_us - last_now) % US_MOD >= US_MOD // 2:
            error(f"cycle {cycle}: now_us {rec.now_us} after {last_now}")
        last_now = rec.now_us
        last_cycle = cycle

        for problem in checker.check(rec, phases[current]):
            error(f"cycle {cycle}: {problem} (parameter phase {current})")
        model = checker.state(rec.qpn)
        for armed, name in (("k_armed", "k_deadline"), ("t_armed", "t_deadline")):
            if not getattr(model, armed) and getattr(model, name) != getattr(rec.ctx, name):
                loose[name] += 1
                if rec.cfg:
                    error(f"cycle {cycle}: QP {rec.qpn} config record changed {name} of a timer "
                          f"that is not armed")
                else:
                    checker.ctx[rec.qpn] = replace(model, **{name: getattr(rec.ctx, name)})
                    model = checker.ctx[rec.qpn]

    # Timers still armed and overdue when the trace ends were lost
    if late_limit is not None and records:
        for qpn, ctx in checker.ctx.items():
            if not ctx.created:
                continue
            late = checker.lateness(qpn, ctx, last_now)
            if late is not None and late > late_limit:
                error(f"QP {qpn}: armed deadline {late} us behind the last record, no timer event")
    if loose:
        print("MEASURED: records whose disarmed deadline differs from the kept one: "
              + ", ".join(f"{k} {v}" for k, v in sorted(loose.items())))
    return checker, lateness, early, current


def check_timebase(records, loads):
    """now_us follows the loaded value, counted on from the load command."""
    checked = 0
    for cycle, rec in records:
        active = [(c, ns) for c, ns in loads if c + 100 <= cycle]
        if not active:
            continue
        start, ns = active[-1]
        low = int((ns + (cycle - start - 100) * NS_PER_CYCLE) // 1000)
        high = int((ns + (cycle - start) * NS_PER_CYCLE) // 1000) + 1
        checked += 1
        if (rec.now_us - low) % US_MOD > high - low:
            error(f"cycle {cycle}: now_us {rec.now_us}, expected {low} to {high} after the "
                  f"load of {ns} ns at cycle {start}")
    return checked


def increases_apply(all_phases, commits, tc, first, last):
    """Whether class tc applies increases (DCQCN mode with RP on) from cycle first to last:
    True or False, or None where a commit in that span could give either."""
    low = max([i for i, _, done in commits if done < first] + [0])
    high = max([i for i, start, _ in commits if start <= last] + [low])
    states = {all_phases[i][tc].dcqcn for i in range(low, high + 1) if i in all_phases}
    return states.pop() if len(states) == 1 else None


def match_bytes(expected, seen):
    """Byte records of one QP against the model's events. An event of a class that does not
    apply increases leaves a record without the inc_byte flag, so it is not looked for, and
    an event near a commit that changes this may or may not show. Each record must come at
    or after the completion that gave its event."""
    reachable = {0}
    for cycle, epoch, state in expected:
        if state is False:
            continue
        after = set()
        for k in reachable:
            if k < len(seen) and seen[k][1] == epoch and seen[k][0] >= cycle:
                after.add(k + 1)
            if state is None:
                after.add(k)
        reachable = after
    return len(seen) in reachable


def check_bytes(records, cnps, completions, phases, guard, modes=None):
    """Byte events of every QP against the byte counter fed with the accepted completions.
    A CNP's epoch write is placed at the cycle the CNP was at rx_i, and a create's at its
    record. Every CNP restarts the count, whatever the epoch value. With modes, a pair of
    (every parameter phase, commits), the class modes may change during the test."""
    rx_cycles = defaultdict(list)
    for cycle, qpn in cnps:
        rx_cycles[qpn].append(cycle)
    for cycles in rx_cycles.values():
        cycles.sort()

    # Each CNP record belongs to the latest CNP of its QP at rx_i before it. An ignored CNP
    # (class not in DCQCN mode or RP disabled) leaves no record and is skipped.
    cnp_cycles = defaultdict(list)
    events = []
    for cycle, rec in records:
        if rec.op.cnp or rec.cfg:
            at = cycle
            if rec.op.cnp:
                before = rx_cycles[rec.qpn][:bisect.bisect_right(rx_cycles[rec.qpn], cycle)]
                if not before or (cnp_cycles[rec.qpn] and before[-1] <= cnp_cycles[rec.qpn][-1]):
                    error(f"cycle {cycle}: CNP record of QP {rec.qpn} with no CNP at rx_i before it")
                else:
                    at = before[-1]
                    cnp_cycles[rec.qpn].append(at)
            events.append((at, 0, "epoch", rec.qpn, rec))

    # A completion near its QP's CNP could fall on either side of the epoch write
    ambiguous = 0
    for cycle, qpn, nbytes in completions:
        ambiguous += any(-guard <= cycle - c <= guard for c in cnp_cycles[qpn])
        events.append((cycle, 1, "cpl", qpn, nbytes))
    if ambiguous:
        error(f"{ambiguous} completions within {guard} cycles of their QP's CNP")
    ordered = sorted(events, key=lambda e: (e[0], e[1]))

    counter = ByteCounter()
    expected = defaultdict(list)
    for cycle, _, kind, qpn, data in ordered:
        if kind == "epoch":
            restart = True if data.op.cnp and not data.cfg else None
            counter.epoch_write(qpn, data.ctx.epoch, data.ctx.created, data.ctx.tc, restart)
        else:
            _, event = counter.completion(qpn, data, phases)
            if event:
                state = True
                if modes:
                    state = increases_apply(*modes, counter.tc[qpn], cycle, cycle + guard)
                expected[qpn].append((cycle, event[1], state))
    seen = defaultdict(list)
    for cycle, rec in records:
        if rec.op.inc_byte and not rec.cfg:
            seen[rec.qpn].append((cycle, rec.ctx.epoch))
    wrong = [q for q in set(expected) | set(seen) if not match_bytes(expected[q], seen[q])]
    for qpn in sorted(wrong)[:10]:
        error(f"QP {qpn}: byte events in epochs {[e for _, e in seen[qpn]]}, model has "
              f"{[e for _, e, state in expected[qpn] if state is not False]}")
    total = sum(len(v) for v in expected.values())
    print(f"MEASURED: byte events {sum(len(v) for v in seen.values())} applied, "
          f"{total} expected from {len(completions)} completions, {len(wrong)} QPs differ")
    return total


def check_byte_stale(records, completions, margin):
    """A byte event still waiting when a CNP of its QP is applied is stale and must leave no
    record. The event of a record comes from a completion accepted no later than the QP's
    last one before the record, and its epoch is read within `margin` cycles of that, so a
    CNP record of the QP after that point and before the byte record shows a stale event
    applied. Sixteen of them are the epoch alias."""
    accepted = defaultdict(list)
    for cycle, qpn, _ in completions:
        accepted[qpn].append(cycle)
    cnp_at = defaultdict(list)
    byte_at = defaultdict(list)
    for cycle, rec in records:
        if rec.cfg:
            continue
        if rec.op.cnp:
            cnp_at[rec.qpn].append(cycle)
        elif rec.op.inc_byte:
            byte_at[rec.qpn].append(cycle)
    stale = Counter()
    waits = []
    for qpn, cycles in byte_at.items():
        for r in cycles:
            before = accepted[qpn][:bisect.bisect_left(accepted[qpn], r)]
            if not before:
                error(f"QP {qpn}: byte record at cycle {r} with no completion before it")
                continue
            start = before[-1] + margin
            cuts = bisect.bisect_left(cnp_at[qpn], r) - bisect.bisect_right(cnp_at[qpn], start)
            if cuts > 0:
                stale[min(cuts, 16)] += 1
                error(f"QP {qpn}: byte event applied at cycle {r} after {cuts} CNPs of its QP "
                      f"were applied while it waited (its last completion before it at cycle "
                      f"{before[-1]})")
        # Without CNPs every completion of B bytes gives one event, in order
        if not cnp_at[qpn] and len(cycles) == len(accepted[qpn]):
            waits += [r - c for c, r in zip(accepted[qpn], cycles)]
    targets = [q for q in accepted if cnp_at[q]]
    applied = sum(len(byte_at[q]) for q in targets)
    print(f"MEASURED: {applied} byte events applied of {len(targets)} QPs with CNPs and "
          f"completions, {sum(stale.values())} applied after a CNP of their QP"
          + (f" (16 or more CNPs: {stale[16]})" if stale else ""))
    if waits:
        waits.sort()
        print(f"MEASURED: byte events of QPs without CNPs, completion to record: "
              f"{len(waits)} events, median {waits[len(waits) // 2]} cycles, "
              f"longest {waits[-1]} cycles")
        # How near the alias came: CNPs of a QP applied within that longest wait after one
        # of its completions
        nearest = max((bisect.bisect_right(cnp_at[q], c + margin + waits[-1])
                       - bisect.bisect_right(cnp_at[q], c + margin), q, c)
                      for q in targets for c in accepted[q]) if targets else (0, None, None)
        print(f"MEASURED: at most {nearest[0]} CNPs of one QP applied within {waits[-1]} "
              f"cycles of one of its completions (QP {nearest[1]}, cycle {nearest[2]})")
    if not targets:
        error("no QP with both CNPs and completions, the byte stale rule is not exercised")


def main():
    wd = sys.argv[1] if len(sys.argv) > 1 else "."
    trace_path = os.path.join(wd, "rp_trace.txt")
    setup_path = os.path.join(wd, "rp_setup.txt")
    for path in (trace_path, setup_path):
        if not os.path.exists(path):
            print(f"TEST FAILED: {path} is missing")
            return 1
    phases, commits, loads, options, expects = read_setup(setup_path)
    if "done" not in expects:
        error("the test did not reach its end")
    cnps, completions = read_stimulus(os.path.join(wd, "rp_stim.txt"))
    records = []
    with open(trace_path) as f:
        for line in f:
            rec = parse_trace_line(line, skip=1)
            if rec is not None:
                records.append((int(line.split()[0]), rec))

    checker, lateness, early, last_phase = replay(records, phases, commits, options, loads)
    events = [(c, r) for c, r in records if not r.cfg]
    ops = Counter(str(r.op) for _, r in events)
    print(f"{len(records)} records ({len(events)} events: "
          + ", ".join(f"{k} {v}" for k, v in sorted(ops.items())) + f"), "
          f"{len(commits)} commits, last parameter phase {last_phase}")

    minimum = options.get("min_records", [1])[0]
    if len(events) < minimum:
        error(f"{len(events)} event records, the test needs at least {minimum}")

    # Every CNP that reached rx_i for a QP in DCQCN mode is applied once
    applied = sum(1 for _, r in events if r.op.cnp)
    if "cnp_records" in expects and applied != expects["cnp_records"]:
        error(f"{applied} CNP records, expected {expects['cnp_records']} "
              f"({len(cnps)} CNPs driven at rx_i)")
    if "cnp_records" in expects:
        print(f"MEASURED: CNP records {applied} of {expects['cnp_records']} expected, "
              f"{len(cnps)} CNPs at rx_i")

    if lateness:
        late = [t for _, t in lateness]
        histogram = Counter(min(t, 10) for t in late)
        print(f"MEASURED: timer lateness over {len(late)} timer events: max {max(late)} us, "
              f"mean {sum(late) / len(late):.2f} us, by us "
              + " ".join(f"{k}{'+' if k == 10 else ''}:{v}" for k, v in sorted(histogram.items())))
    print(f"MEASURED: {early} timer events found no passed deadline")

    # A test of late timer events must have made some that late
    if "late_over" in options:
        limit, needed = options["late_over"]
        over = sum(1 for _, t in lateness if t > limit)
        print(f"MEASURED: {over} timer events more than {limit} us after their deadline")
        if over < needed:
            error(f"{over} timer events more than {limit} us late, the test needs {needed}")

    if "accuracy" in options:
        compared = sum(1 for _, r in events if r.op)
        if compared < options["accuracy"][0]:
            error(f"Rc compared after {compared} events, the test needs {options['accuracy'][0]}")
        print(f"MEASURED: Rc against float64 over {compared:,} events at the top level: "
              f"worst error {checker.worst_excess:.3f} of the bound (0.1% + 1 LSB), "
              f"{checker.accuracy_fails} outside, worst {checker.worst_lsb:.2f} LSB")
        if checker.accuracy_fails:
            error(f"{checker.accuracy_fails} events with Rc outside 0.1% + 1 LSB of float64")

    if "load" in options:
        num_qp, spacing_us, start, end = options["load"]
        window = [c for c, _ in events if start <= c < end]
        occupancy = len(window) / (end - start)
        formula = 2 * num_qp / spacing_us * NS_PER_CYCLE / 1000
        per_us = Counter(int((c - start) // (1000 / NS_PER_CYCLE)) for c in window)
        peak = max(per_us.values()) / (1000 / NS_PER_CYCLE) if per_us else 0.0
        print(f"MEASURED: event-pipeline occupancy {occupancy:.4f} events per cycle over "
              f"{end - start} cycles (formula 2 x {num_qp} / {spacing_us} us = {formula:.4f}), "
              f"busiest microsecond {peak:.3f}")
        if abs(occupancy - formula) > 0.02 * formula:
            error(f"occupancy {occupancy:.4f} is not within 2% of the formula's {formula:.4f}")

    if "spacing" in options:
        last = {}
        gaps = Counter()
        pairs = Counter()
        for cycle, rec in events:
            kind = "cnp" if rec.op.cnp else "byte" if rec.op.inc_byte else "timer"
            if rec.qpn in last:
                gap = cycle - last[rec.qpn][0]
                gaps[min(gap, 6)] += 1
                if gap == 3:
                    pairs[f"{last[rec.qpn][1]}>{kind}"] += 1
            last[rec.qpn] = (cycle, kind)
        print("MEASURED: cycles between events of one QP: "
              + " ".join(f"{k}{'+' if k == 6 else ''}:{v}" for k, v in sorted(gaps.items())))
        print("MEASURED: kinds of same-QP events three cycles apart: "
              + " ".join(f"{k}:{v}" for k, v in sorted(pairs.items())))
        # A byte event right after a CNP carries the old epoch and leaves no record
        missing = [p for p in ("byte>cnp", "timer>byte", "byte>timer", "cnp>timer", "timer>cnp")
                   if not pairs[p]]
        if missing:
            error(f"no same-QP events back to back for {', '.join(missing)}")
        if any(k < 3 for k in gaps):
            error("events of one QP applied less than three cycles apart")
        if gaps[3] < options["spacing"][0]:
            error(f"only {gaps[3]} back-to-back events of one QP at three cycles")

    if loads:
        checked = check_timebase(records, loads)
        print(f"MEASURED: now_us of {checked} records follows the loaded timebase")
        if checked == 0:
            error("no record after the timebase load")

    if "byte_stale" in options:
        check_byte_stale(records, completions, options["byte_stale"][0])

    if "bytes" in options:
        modes = (phases, commits) if "bytes_modes" in options else None
        total = check_bytes(records, cnps, completions, phases[last_phase], options["bytes"][0],
                            modes)
        if "byte_events" in expects and expects["byte_events"] != total:
            error(f"BYTE_EVENTS counted {expects['byte_events']}, model has {total}")
        if total == 0:
            error("no byte event expected, the test checks nothing")

    print(f"{checker.records} records replayed, {errors} errors")
    if errors:
        print(f"TEST FAILED: {errors} errors")
        return 1
    print("trace replay passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
