#!/usr/bin/env python3
"""Checks an event trace against the parameter sets committed while it was recorded."""
import sys

ONE = 1 << 24
WRAP = 1 << 18  # deadline range in us
EPOCH_MOD = 256

CNP, ALPHA_DECAY, INC_TIMER, INC_BYTE = 8, 4, 2, 1
FIELDS = ["rc", "rt", "rc_frac", "rt_frac", "alpha", "tstage", "bstage", "inc_flag", "k_armed", "t_armed",
          "k_deadline", "t_deadline", "tc", "created", "gen", "epoch"]


def read_trace(path):
    records = []
    with open(path) as f:
        for line in f:
            if line.startswith("#") or not line.strip():
                continue
            words = line.split()
            cycle = int(words[0])
            op, cfg, qpn, now_us = (int(w, 16) for w in words[1:5])
            ctx = dict(zip(FIELDS, (int(w, 16) for w in words[5:])))
            records.append((cycle, op, cfg, qpn, now_us, ctx))
    return records


def read_params(path):
    phases, commits = {}, []
    with open(path) as f:
        for line in f:
            words = line.split()
            if not words:
                continue
            if words[0] == "phase":
                values = dict(zip(words[4::2], (int(w) for w in words[5::2])))
                phases.setdefault(int(words[1]), {})[int(words[3])] = values
            elif words[0] == "commit":
                commits.append((int(words[1]), int(words[3]), int(words[5])))
    commits.sort()
    return phases, commits


def passed(now, deadline):
    return (now - deadline) % WRAP < WRAP // 2


def increase(s, p):
    f = p["f_rounds"]
    hi, lo = max(s["tstage"], s["bstage"]), min(s["tstage"], s["bstage"])
    if hi > f and (lo <= f or not p["hai_en"]):
        s["T"] = min(s["T"] + (p["r_ai"] << 8), p["max_rate"] << 8)
    elif lo > f and p["hai_en"]:
        s["T"] = min(s["T"] + (((lo - f) * p["r_hai"]) << 8), p["max_rate"] << 8)
    s["R"] = min(max((s["T"] + s["R"] + 1) >> 1, p["min_rate"] << 8), p["max_rate"] << 8)
    s["inc_flag"] = 1


def apply(prev, op, now, p):
    """Context after one event, from the reaction-point rules on R = {rc, rc_frac}, T = {rt, rt_frac}."""
    s = dict(prev)
    s["R"] = (s["rc"] << 8) | s["rc_frac"]
    s["T"] = (s["rt"] << 8) | s["rt_frac"]
    n = p["g_shift"]
    if op & CNP:
        if p["tgt_clamp"] or s["inc_flag"]:
            s["T"] = s["R"]
        s["R"] = max(s["R"] - ((s["R"] * s["alpha"] + ONE) >> 25), p["min_rate"] << 8)
        s["alpha"] = min(s["alpha"] - (s["alpha"] >> n) + (ONE >> n), ONE)
        s.update(tstage=0, bstage=0, inc_flag=0, epoch=(s["epoch"] + 1) % EPOCH_MOD, k_armed=1,
                 t_armed=1, k_deadline=(now + p["k_us"]) % WRAP,
                 t_deadline=(now + p["t_us"]) % WRAP)
    else:
        if op & ALPHA_DECAY:
            s["alpha"] -= (s["alpha"] + (1 << n) - 1) >> n
            if s["alpha"] > 0:
                s["k_armed"], s["k_deadline"] = 1, (now + p["k_us"]) % WRAP
            else:
                s["k_armed"] = 0
        if op & INC_TIMER:
            s["tstage"] = min(s["tstage"] + 1, 255)
            increase(s, p)
            if (s["R"] >> 8) < p["max_rate"]:
                s["t_armed"], s["t_deadline"] = 1, (now + p["t_us"]) % WRAP
            else:
                s["t_armed"] = 0
        if op & INC_BYTE:
            s["bstage"] = min(s["bstage"] + 1, 255)
            increase(s, p)
    s["rc"], s["rc_frac"] = s["R"] >> 8, s["R"] & 0xFF
    s["rt"], s["rt_frac"] = s["T"] >> 8, s["T"] & 0xFF
    del s["R"], s["T"]
    return s


def timer_flags_ok(prev, op, now):
    if op & (CNP | INC_BYTE):
        return True
    k_due = prev["k_armed"] and passed(now, prev["k_deadline"])
    t_due = prev["t_armed"] and passed(now, prev["t_deadline"])
    return bool(op & ALPHA_DECAY) == bool(k_due) and bool(op & INC_TIMER) == bool(t_due)


def diff(a, b):
    return ", ".join(f"{k} {a[k]} vs {b[k]}" for k in FIELDS if a[k] != b[k])


def main():
    records = read_trace(sys.argv[1])
    phases, commits = read_params(sys.argv[2])
    errors = 0
    state = {}
    current = 0
    distinct = 0

    def error(msg):
        nonlocal errors
        errors += 1
        if errors <= 40:
            print(f"ERROR: {msg}")

    for cycle, op, cfg, qpn, now, ctx in records:
        # Phases that may be in force at this cycle
        low = sum(1 for _, _, done in commits if done < cycle)
        high = sum(1 for _, start, _ in commits if start <= cycle)
        if cfg:
            state[qpn] = ctx
            continue
        if qpn not in state:
            error(f"cycle {cycle}: record for QP {qpn} with no earlier record")
            state[qpn] = ctx
            continue
        prev = state[qpn]
        state[qpn] = ctx
        if not timer_flags_ok(prev, op, now):
            error(f"cycle {cycle}: QP {qpn} timer event op {op:x} at {now} us with K "
                  f"{prev['k_armed']}@{prev['k_deadline']} T {prev['t_armed']}@{prev['t_deadline']}")
        tc = ctx["tc"]
        matches = [ph for ph in range(len(phases))
                   if tc in phases[ph] and apply(prev, op, now, phases[ph][tc]) == ctx]
        if len({tuple(sorted(phases[ph][tc].items())) for ph in range(len(phases))
                if apply(prev, op, now, phases[ph][tc]) == ctx}) == 1:
            distinct += 1
        allowed = [ph for ph in matches if max(low, current) <= ph <= high]
        if allowed:
            current = allowed[0]
            continue
        if not matches:
            expected = apply(prev, op, now, phases[max(low, current)][tc])
            error(f"cycle {cycle}: QP {qpn} op {op:x} matches no committed set "
                  f"(against phase {max(low, current)}: {diff(ctx, expected)})")
        else:
            error(f"cycle {cycle}: QP {qpn} op {op:x} matches phases {matches}, "
                  f"allowed {max(low, current)} to {high}")

    print(f"{len(records)} records, {distinct} tell the two sets apart, {len(commits)} commits")
    if distinct < 500:
        error("too few records distinguish the parameter sets")
    if errors:
        print(f"TEST FAILED: {errors} errors")
        return 1
    print("trace check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
