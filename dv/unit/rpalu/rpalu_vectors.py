#!/usr/bin/env python3
"""Stimulus and expected results of the reaction-datapath testbench, and its accuracy check."""
import argparse
import os
import random
import sys
from dataclasses import replace

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from vgmodel import (ALPHA_ONE, RATE_400G, RPALU_IN, RPALU_OUT, ClassParam, Context,  # noqa: E402
                     FloatState, Op, apply_ops, apply_ops_float)
from vgmodel.rp import FRAC_BITS, rates  # noqa: E402

RATE_MAX = (1 << 24) - 1
ALPHA_MAX = (1 << 25) - 1
OPS = [Op(cnp=1), Op(alpha_decay=1), Op(inc_timer=1), Op(alpha_decay=1, inc_timer=1),
       Op(inc_byte=1)]


def pack_in(op, ctx, prm):
    return RPALU_IN.pack({"op": op.pack(), "rc": ctx.rc, "rt": ctx.rt, "rc_frac": ctx.rc_frac,
                          "rt_frac": ctx.rt_frac, "alpha": ctx.alpha, "tstage": ctx.tstage,
                          "bstage": ctx.bstage, "inc_flag": ctx.inc_flag, "prm": prm.pack()})


def pack_out(ctx, changed):
    return RPALU_OUT.pack({"rc": ctx.rc, "rt": ctx.rt, "rc_frac": ctx.rc_frac,
                           "rt_frac": ctx.rt_frac, "alpha": ctx.alpha, "tstage": ctx.tstage,
                           "bstage": ctx.bstage, "inc_flag": ctx.inc_flag,
                           "rate_changed": changed})


# Directed cases

def directed():
    base = ClassParam()
    cases = []

    def add(op, prm=base, **fields):
        cases.append((op, replace(Context(), **fields), prm))

    rates = [0, 1, 2, 3, 3_199, 3_200, 3_201, 6_400_000, RATE_400G - 1, RATE_400G,
             RATE_400G + 1, RATE_MAX]
    alphas = [0, 1, 2, 255, 256, 257, 1 << 15, ALPHA_ONE // 2, ALPHA_ONE - 1, ALPHA_ONE,
              ALPHA_ONE + 1, ALPHA_MAX]

    # CNP: rates, alpha, clamping option, inc_flag, gain
    for rc in rates:
        for alpha in alphas:
            for clamp in (0, 1):
                for inc in (0, 1):
                    add(Op(cnp=1), replace(base, tgt_clamp=clamp), rc=rc, rt=RATE_MAX - rc,
                        alpha=alpha, inc_flag=inc, tstage=7, bstage=200)
    for n in range(16):
        for alpha in alphas + [(1 << n) - 1, 1 << n, (1 << n) + 1]:
            add(Op(cnp=1), replace(base, g_shift=n), rc=RATE_400G, rt=5, alpha=alpha)
            add(Op(alpha_decay=1), replace(base, g_shift=n), rc=1_234, rt=99, alpha=alpha,
                tstage=3, bstage=9, inc_flag=n & 1)
    for min_rate in (1, 2, 3_200, RATE_400G):
        for rc in rates:
            add(Op(cnp=1), replace(base, min_rate=min_rate), rc=rc, alpha=ALPHA_ONE)

    # Increases: every stage region, both counters, hyper option, clamps, saturation
    stage_points = [0, 1, 3, 4, 5, 6, 7, 100, 254, 255]
    for op in (Op(inc_timer=1), Op(inc_byte=1), Op(alpha_decay=1, inc_timer=1)):
        for f in (1, 5, 254, 255):
            for hai in (0, 1):
                prm = replace(base, f_rounds=f, hai_en=hai)
                for t in stage_points + [f - 1, f, f + 1]:
                    for b in stage_points + [f - 1, f, f + 1]:
                        if 0 <= t <= 255 and 0 <= b <= 255:
                            add(op, prm, rc=1_000_000, rt=2_000_001, alpha=ALPHA_ONE,
                                tstage=t, bstage=b)
    for rc in rates:
        for rt in rates:
            for prm in (base, replace(base, min_rate=1, max_rate=1),
                        replace(base, min_rate=5_000, max_rate=6_000),
                        replace(base, min_rate=1, r_ai=RATE_MAX, r_hai=RATE_MAX)):
                add(Op(inc_timer=1), prm, rc=rc, rt=rt, tstage=9, bstage=9)
                add(Op(inc_byte=1), prm, rc=rc, rt=rt, tstage=0, bstage=0)
                add(Op(inc_byte=1), replace(prm, f_rounds=1), rc=rc, rt=rt, tstage=255,
                    bstage=255)
    for r_ai in (0, 1, 6_400, RATE_MAX):
        for r_hai in (0, 1, 64_000, RATE_MAX):
            prm = replace(base, r_ai=r_ai, r_hai=r_hai, f_rounds=1)
            for t, b in ((2, 1), (1, 2), (255, 254), (254, 255), (255, 255), (3, 100)):
                add(Op(inc_timer=1), prm, rc=3_200, rt=RATE_400G - 7, tstage=t, bstage=b)
                add(Op(inc_byte=1), prm, rc=RATE_MAX, rt=0, tstage=t, bstage=b)

    # Fractions: carries, half-LSB ties of the cut and of the average
    fracs = [0, 1, 127, 128, 129, 254, 255]
    one = replace(base, min_rate=1)
    for rc in (1, 2, 3, 3_200, 65_535, 65_536, 6_400_001, RATE_400G - 1, RATE_400G, RATE_MAX):
        for rc_frac in fracs:
            for alpha in (0, 1, 2, 1 << 15, ALPHA_ONE // 2, ALPHA_ONE - 1, ALPHA_ONE, ALPHA_MAX):
                for prm in (base, one):
                    add(Op(cnp=1), prm, rc=rc, rc_frac=rc_frac, rt=rc ^ 0x5A5A, rt_frac=rc_frac ^ 0xA5,
                        alpha=alpha, inc_flag=rc_frac & 1)
            for rt_frac in fracs:
                for op in (Op(inc_timer=1), Op(inc_byte=1)):
                    for stage in (0, 5, 6, 9):
                        add(op, one, rc=rc, rc_frac=rc_frac, rt=max(rc - 1, 0), rt_frac=rt_frac,
                            tstage=stage, bstage=6)
    for k in range(25):
        for m in (0, 1, 2, 77, 1_000, (1 << (6 + k)) - 1):
            r = ((2 * m + 1) << (24 - k)) & 0xFFFF_FFFF
            for prm in (base, one):
                add(Op(cnp=1), prm, rc=r >> FRAC_BITS, rc_frac=r & 0xFF, alpha=1 << k)

    # Fields the datapath must not depend on, set to every extreme
    for op in OPS:
        for fill in (0, 1):
            prm = replace(base, mode=3 * fill, rp_en=fill, np_en=fill, k_us=4_095 * fill,
                          t_us=4_095 * fill, b_bytes=((1 << 26) - 1) * fill,
                          static_rate=RATE_MAX * fill, n_ns=RATE_MAX * fill,
                          allowance_ns=0xFFFF * fill, weight=0xFF * fill)
            add(op, prm, rc=4_000_000, rt=8_000_000, alpha=ALPHA_ONE // 3, tstage=6,
                bstage=2, inc_flag=fill)
    return cases


# Random cases over the full operand ranges

def random_rate(rng, prm):
    pick = rng.random()
    if pick < 0.4:
        return rng.randrange(RATE_MAX + 1)
    if pick < 0.7:
        return min(int(2 ** rng.uniform(0, 24)), RATE_MAX)
    edges = [0, 1, 2, prm.min_rate - 1, prm.min_rate, prm.min_rate + 1, prm.max_rate - 1,
             prm.max_rate, prm.max_rate + 1, RATE_400G, RATE_MAX]
    return min(max(rng.choice(edges), 0), RATE_MAX)


def random_alpha(rng, n):
    pick = rng.random()
    if pick < 0.2:
        return rng.randrange(ALPHA_MAX + 1)
    if pick < 0.7:
        return rng.randrange(ALPHA_ONE + 1)
    return min(rng.choice([0, 1, (1 << n) - 1, 1 << n, (1 << n) + 1, ALPHA_ONE - 1, ALPHA_ONE,
                           ALPHA_ONE + 1, ALPHA_MAX]), ALPHA_MAX)


def random_frac(rng):
    return rng.randrange(256) if rng.random() < 0.7 else rng.choice([0, 1, 127, 128, 255])


def random_stage(rng, f):
    pick = rng.random()
    if pick < 0.5:
        return rng.randrange(256)
    if pick < 0.8:
        return min(max(f + rng.randrange(-1, 3), 0), 255)
    return rng.choice([0, 254, 255])


def random_param(rng):
    max_rate = RATE_400G if rng.random() < 0.3 else rng.randrange(1, RATE_400G + 1)
    min_rate = (min(3_200, max_rate) if rng.random() < 0.3
                else max(1, min(int(2 ** rng.uniform(0, 24)), max_rate)))
    f_rounds = rng.randrange(1, 11) if rng.random() < 0.7 else rng.randrange(1, 256)

    def increment():
        pick = rng.random()
        if pick < 0.3:
            return rng.randrange(RATE_MAX + 1)
        if pick < 0.9:
            return min(int(2 ** rng.uniform(0, 24)), RATE_MAX)
        return rng.choice([0, RATE_MAX])

    return ClassParam(mode=rng.randrange(4), rp_en=rng.randrange(2), np_en=rng.randrange(2),
                      hai_en=rng.randrange(2), tgt_clamp=rng.randrange(2),
                      g_shift=rng.randrange(16), f_rounds=f_rounds,
                      k_us=rng.randrange(4_096), t_us=rng.randrange(4_096),
                      b_bytes=rng.randrange(1 << 26), r_ai=increment(), r_hai=increment(),
                      min_rate=min_rate, max_rate=max_rate,
                      static_rate=rng.randrange(RATE_MAX + 1), n_ns=rng.randrange(RATE_MAX + 1),
                      allowance_ns=rng.randrange(1 << 16), weight=rng.randrange(256))


def tie_rate(rng, alpha):
    """A 32-bit R whose cut R * alpha / 2^25 ends in exactly one half, or None."""
    if alpha == 0:
        return None
    k = (alpha & -alpha).bit_length() - 1
    odd = alpha >> k
    modulus = 1 << (25 - k)
    base = ((1 << (24 - k)) * pow(odd, -1, modulus)) % modulus
    return (base + modulus * rng.randrange(max(1, (1 << 32) // modulus))) & 0xFFFF_FFFF


def random_cases(rng, count):
    cases = []
    for _ in range(count):
        prm = random_param(rng)
        ctx = Context(rc=random_rate(rng, prm), rt=random_rate(rng, prm),
                      rc_frac=random_frac(rng), rt_frac=random_frac(rng),
                      alpha=random_alpha(rng, prm.g_shift),
                      tstage=random_stage(rng, prm.f_rounds),
                      bstage=random_stage(rng, prm.f_rounds), inc_flag=rng.randrange(2))
        op = rng.choice(OPS)
        if op.cnp and rng.random() < 0.2:
            r = tie_rate(rng, ctx.alpha)
            if r is not None:
                ctx = replace(ctx, rc=r >> FRAC_BITS, rc_frac=r & 0xFF)
        cases.append((op, ctx, prm))
    return cases


# Event chains for the accuracy measurement

CHAIN_CAPACITIES = [3_200, 3_360, 3_840, 6_400, 16_000, 32_000, 160_000, 1_600_000, 6_400_000,
                    12_160_000]
CHAIN_EVENTS = 10_000


def chains(seed):
    """Ten flows, each held near a bottleneck from 100 Mb/s to 380 Gb/s: a CNP comes with
    some probability while Rc is above the bottleneck, otherwise a timer or byte event.
    Each event's input is the model's result of the flow's previous event."""
    rng = random.Random(seed * 7919 + 3)
    flows = []
    for capacity in CHAIN_CAPACITIES:
        r_ai = rng.choice([6_400, 6_400, 640, 64, 3])
        prm = replace(ClassParam(), g_shift=rng.randrange(4, 12), f_rounds=rng.randrange(1, 8),
                      tgt_clamp=rng.randrange(2), hai_en=rng.randrange(2), r_ai=r_ai,
                      r_hai=10 * r_ai)
        flows.append([capacity, prm, Context(rc=RATE_400G, rt=RATE_400G, alpha=ALPHA_ONE,
                                             inc_flag=1)])
    cases = []
    for _ in range(CHAIN_EVENTS):
        for flow, (capacity, prm, ctx) in enumerate(flows):
            if ctx.rc > capacity and rng.random() < 0.4:
                op = OPS[0]
            else:
                op = rng.choice(OPS[1:])
            cases.append((op, ctx, prm, flow))
            flows[flow][2], _ = apply_ops(ctx, op, prm)
    return cases


def branches(op, ctx, prm):
    """Names of the rule branches a case takes, for the stimulus tally."""
    new, changed = apply_ops(ctx, op, prm)
    hit = [f"rate_changed={changed}"]
    r, t = rates(ctx)
    new_r, new_t = rates(new)
    if new_r != r and not changed:
        hit.append("fraction only")
    if new_r >> FRAC_BITS != r >> FRAC_BITS and abs(new_r - r) < 1 << FRAC_BITS:
        hit.append("fraction carry")
    if op.cnp:
        hit.append("cnp rt=rc" if (prm.tgt_clamp or ctx.inc_flag) else "cnp rt kept")
        product = r * ctx.alpha
        cut = r - ((product + ALPHA_ONE) >> 25)
        hit.append("cnp min clamp" if cut < prm.min_rate << FRAC_BITS else "cnp cut")
        if product % (1 << 25) == 1 << 24:
            hit.append("cnp cut tie")
        n = prm.g_shift
        raw = ctx.alpha - (ctx.alpha >> n) + ((1 << 24) >> n)
        hit.append("cnp alpha clamp" if raw > ALPHA_ONE else "cnp alpha raised")
        hit.append(f"cnp g_shift={n}")
        return hit
    if op.alpha_decay:
        hit.append("decay to zero" if new.alpha == 0 else "decay")
        hit.append(f"decay g_shift={prm.g_shift}")
    if op.inc_timer or op.inc_byte:
        stages = (new.tstage, new.bstage)
        hi, lo = max(stages), min(stages)
        f = prm.f_rounds
        if hi <= f:
            hit.append("fast recovery")
        elif lo <= f or not prm.hai_en:
            hit.append("additive" if lo <= f else "additive, hyper off")
        else:
            hit.append("hyper")
        if hi > f and new_t == prm.max_rate << FRAC_BITS:
            hit.append("rt max clamp")
        average = (new_t + r + 1) >> 1
        if average < prm.min_rate << FRAC_BITS:
            hit.append("increase min clamp")
        elif average > prm.max_rate << FRAC_BITS:
            hit.append("increase max clamp")
        else:
            hit.append("increase average")
            if (new_t + r) & 1:
                hit.append("average tie")
        if ctx.tstage == 255 and op.inc_timer or ctx.bstage == 255 and op.inc_byte:
            hit.append("stage saturated")
        hit.append("combined" if op.alpha_decay else "timer" if op.inc_timer else "byte")
    return hit


REQUIRED = (["rate_changed=0", "rate_changed=1", "fraction only", "fraction carry",
             "cnp rt=rc", "cnp rt kept", "cnp min clamp", "cnp cut", "cnp cut tie",
             "average tie", "cnp alpha clamp", "cnp alpha raised", "decay to zero", "decay",
             "fast recovery", "additive", "additive, hyper off", "hyper", "rt max clamp",
             "increase min clamp", "increase max clamp", "increase average", "stage saturated",
             "combined", "timer", "byte"]
            + [f"cnp g_shift={n}" for n in range(16)] + [f"decay g_shift={n}" for n in range(16)])


def cases_for(kind, seed):
    rng = random.Random(seed)
    if kind == "exact":
        return [(op, ctx, prm, None) for op, ctx, prm in directed() + random_cases(rng, 200_000)]
    return chains(seed)


def write_vectors(kind, seed, wd):
    rng = random.Random(seed + 1)
    cases = cases_for(kind, seed)
    lines = []
    for i, (op, ctx, prm, _) in enumerate(cases):
        # Idle cycles with random payload in the second half of the random cases
        if kind == "exact" and i > len(cases) // 2 and rng.random() < 0.1:
            lines.append(f"0 {rng.getrandbits(RPALU_IN.width):x} 0\n")
        new, changed = apply_ops(ctx, op, prm)
        lines.append(f"1 {pack_in(op, ctx, prm):x} {pack_out(new, changed):x}\n")
    with open(os.path.join(wd, "rpalu_vec.txt"), "w") as f:
        f.writelines(lines)

    tally = {}
    for op, ctx, prm, _ in cases:
        for name in branches(op, ctx, prm):
            tally[name] = tally.get(name, 0) + 1
    for name in sorted(tally):
        print(f"{name:24s} {tally[name]:8d}")
    missing = [name for name in REQUIRED if name not in tally]
    if kind == "exact" and missing:
        print(f"ERROR: no case takes {', '.join(missing)}")
        return 1
    with open(os.path.join(wd, "rpalu_meta.txt"), "w") as f:
        f.write(f"{RPALU_IN.width} {RPALU_OUT.width} {len(lines)} {len(cases)}\n")
    print(f"{kind}: {len(cases)} vectors, {len(lines) - len(cases)} idle cycles")
    return 0


def accuracy(seed, wd):
    """Runs the float64 rules along each flow and compares the design's Rc (the integer part)
    after every event with the requirement's bound of 0.1% plus 1 LSB."""
    cases = chains(seed)
    seen = {}
    with open(os.path.join(wd, "rpalu_out.txt")) as f:
        for line in f:
            index, word = line.split()
            seen[int(index)] = RPALU_OUT.unpack(int(word, 16))["rc"]
    if len(seen) != len(cases):
        print(f"ERROR: {len(seen)} design results for {len(cases)} events")
        return 1

    states = {}
    flow_worst = [0.0] * len(CHAIN_CAPACITIES)
    flow_fails = [0] * len(CHAIN_CAPACITIES)
    flow_low = [float("inf")] * len(CHAIN_CAPACITIES)
    for i, (op, ctx, prm, flow) in enumerate(cases):
        state = states.get(flow) or FloatState.from_context(ctx)
        state = apply_ops_float(state, op, prm)
        states[flow] = state
        ratio = abs(seen[i] - state.rc) / (0.001 * state.rc + 1.0)
        flow_worst[flow] = max(flow_worst[flow], ratio)
        flow_fails[flow] += ratio > 1.0
        flow_low[flow] = min(flow_low[flow], state.rc)

    for flow, capacity in enumerate(CHAIN_CAPACITIES):
        print(f"flow {flow} near {capacity * 31.25 / 1e3:8.1f} Mb/s (lowest "
              f"{flow_low[flow] * 31.25 / 1e3:8.1f} Mb/s): worst {flow_worst[flow]:.3f} of the "
              f"bound, {flow_fails[flow]} events outside")
    fails = sum(flow_fails)
    print(f"MEASURED: Rc against float64 over {len(cases):,} mixed events, "
          f"bottlenecks 100 Mb/s to 380 Gb/s: worst error {max(flow_worst):.3f} of the bound "
          f"(0.1% + 1 LSB), {fails} events outside")
    if fails:
        print(f"ERROR: {fails} events outside 0.1% + 1 LSB")
        return 1
    return 0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("step", choices=["exact", "chains", "accuracy"])
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--wd", default=".")
    args = ap.parse_args()
    if args.step == "accuracy":
        return accuracy(args.seed, args.wd)
    return write_vectors(args.step, args.seed, args.wd)


if __name__ == "__main__":
    sys.exit(main())
