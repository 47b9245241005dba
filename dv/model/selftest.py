#!/usr/bin/env python3
"""Reference model self-test: hand-worked cases of the update rules and helpers."""
import random
import sys
from dataclasses import replace
from fractions import Fraction

from vgmodel import (ALPHA_ONE, EPOCH_MOD, RATE_400G, ByteCounter, ClassParam, Context,
                     DeficitRoundRobin, FloatState, NotificationPoint, Op, ReactionPoint, TraceChecker,
                     TraceRecord, apply_ops, apply_ops_float, deadline_at, interval_error,
                     interval_nearest, interval_ok, interval_value, next_departure, service_bound,
                     share_slack, prompt_limit,
                     parse_trace_line, passed, reset_params, spacing_violations, window_rate,
                     within_accuracy, RPALU_IN, TRACE)
from vgmodel.rp import DEADLINE_MOD

failures = 0


def check(name, got, want):
    global failures
    ok = got == want
    failures += not ok
    print(f"{'ok  ' if ok else 'FAIL'} {name}: {got}" + ("" if ok else f" (expected {want})"))


def alu(prm, op, **fields):
    ctx = replace(Context(), **fields)
    new, changed = apply_ops(ctx, op, prm)
    return new, changed


def rule_cases():
    p = ClassParam()

    # CNP at line rate with alpha 1.0 halves Rc and keeps alpha at 1.0
    new, changed = alu(p, Op(cnp=1), rc=RATE_400G, rt=RATE_400G, alpha=ALPHA_ONE, inc_flag=1,
                       tstage=3, bstage=4)
    check("cnp rc", new.rc, 6_400_000)
    check("cnp rt", new.rt, RATE_400G)
    check("cnp alpha", new.alpha, 16_777_216)
    check("cnp stages and flag", (new.tstage, new.bstage, new.inc_flag, changed), (0, 0, 0, 1))

    # alpha 0.5 cuts by a quarter and moves alpha by g (1 - 0.5)
    new, _ = alu(p, Op(cnp=1), rc=8_000_000, rt=1, alpha=ALPHA_ONE // 2, inc_flag=0)
    check("cnp alpha 0.5 rc", new.rc, 6_000_000)
    check("cnp alpha 0.5 alpha", new.alpha, 8_388_608 - 32_768 + 65_536)
    check("cnp clamp on, rt takes rc", new.rt, 8_000_000)

    # 3 LSB halve to 1.5, kept in the fraction
    new, _ = alu(p, Op(cnp=1), rc=3, alpha=ALPHA_ONE, inc_flag=1)
    check("cnp below min", (new.rc, new.rc_frac), (3_200, 0))
    one = replace(p, min_rate=1)
    new, changed = alu(one, Op(cnp=1), rc=3, alpha=ALPHA_ONE)
    check("cnp halves into the fraction", (new.rc, new.rc_frac, changed), (1, 128, 1))
    new, _ = alu(one, Op(cnp=1), rc=1, alpha=ALPHA_ONE)
    check("cnp at 1 LSB", (new.rc, new.rc_frac), (1, 0))

    # R = 769: the cut of 384.5 rounds up to 385
    new, _ = alu(one, Op(cnp=1), rc=3, rc_frac=1, alpha=ALPHA_ONE)
    check("cnp half rounds the cut up", (new.rc, new.rc_frac), (1, 128))

    # alpha = 2^-24: R = 2^24 gives a cut of exactly one half, R = 2^24 - 1 just below
    new, changed = alu(one, Op(cnp=1), rc=65_536, alpha=1)
    check("cnp tiny alpha, tie", (new.rc, new.rc_frac, changed), (65_535, 255, 1))
    new, changed = alu(one, Op(cnp=1), rc=65_535, rc_frac=255, alpha=1)
    check("cnp tiny alpha, below the tie", (new.rc, new.rc_frac, changed), (65_535, 255, 0))

    # A cut of 8/256 LSB moves only the fraction, so the pacer hears nothing
    new, changed = alu(one, Op(cnp=1), rc=1_000, rc_frac=200, alpha=1 << 10)
    check("cnp fraction only", (new.rc, new.rc_frac, changed), (1_000, 192, 0))

    # Rt takes the whole of R, fraction included
    new, _ = alu(p, Op(cnp=1), rc=5_000, rc_frac=77, rt=9, rt_frac=3, alpha=0)
    check("cnp rt takes the fraction", (new.rt, new.rt_frac), (5_000, 77))

    # Cut below the minimum rate
    new, _ = alu(p, Op(cnp=1), rc=3_200, alpha=ALPHA_ONE)
    check("cnp min clamp", new.rc, 3_200)

    # Target kept without clamping after a CNP, taken after an increase
    q = replace(p, tgt_clamp=0)
    new, _ = alu(q, Op(cnp=1), rc=5_000_000, rt=9_000_000, alpha=0, inc_flag=0)
    check("clamp off, no increase: rt kept", (new.rc, new.rt), (5_000_000, 9_000_000))
    new, _ = alu(q, Op(cnp=1), rc=5_000_000, rt=9_000_000, alpha=0, inc_flag=1)
    check("clamp off, after increase: rt = rc", new.rt, 5_000_000)

    # g_shift 0 and 15
    new, _ = alu(replace(p, g_shift=0), Op(cnp=1), rc=100, alpha=12_345)
    check("cnp g_shift 0 alpha", new.alpha, ALPHA_ONE)
    new, _ = alu(replace(p, g_shift=15), Op(cnp=1), rc=100, alpha=0)
    check("cnp g_shift 15 alpha", new.alpha, 512)

    # Alpha decay rounds the decrement up and reaches zero
    new, changed = alu(p, Op(alpha_decay=1), rc=77, alpha=ALPHA_ONE)
    check("decay from 1.0", (new.alpha, changed), (16_711_680, 0))
    new, _ = alu(p, Op(alpha_decay=1), alpha=1)
    check("decay 1 LSB to zero", new.alpha, 0)
    new, _ = alu(p, Op(alpha_decay=1), alpha=257)
    check("decay 257", new.alpha, 255)
    new, _ = alu(replace(p, g_shift=0), Op(alpha_decay=1), alpha=ALPHA_ONE)
    check("decay g_shift 0", new.alpha, 0)

    # Fast recovery toward Rt
    new, _ = alu(p, Op(inc_timer=1), rc=6_400_000, rt=RATE_400G, rc_frac=0, rt_frac=0)
    check("fast recovery", (new.rc, new.rt, new.tstage, new.inc_flag),
          (9_600_000, RATE_400G, 1, 1))
    new, _ = alu(p, Op(inc_byte=1), rc=4, rt=7, bstage=4, tstage=5)
    check("fast recovery at F", (new.rc, new.rt, new.bstage), (3_200, 7, 5))

    # (2562 + 2561) / 2 = 2561.5 rounds up
    new, _ = alu(replace(p, min_rate=1), Op(inc_byte=1), rc=10, rc_frac=1, rt=10, rt_frac=2)
    check("average half rounds up", (new.rc, new.rc_frac, new.rt, new.rt_frac), (10, 2, 10, 2))

    # Additive step keeps Rt's fraction
    new, _ = alu(p, Op(inc_timer=1), rc=6_400_000, rt=6_400_000, rt_frac=9, tstage=5)
    check("additive keeps rt fraction", (new.rt, new.rt_frac), (6_406_400, 9))

    # Additive: one counter past F
    new, _ = alu(p, Op(inc_timer=1), rc=6_400_000, rt=6_400_000, tstage=5)
    check("additive", (new.rt, new.rc, new.tstage), (6_406_400, 6_403_200, 6))

    # Hyper: both past F, lo - F = 2
    new, _ = alu(p, Op(inc_byte=1), rc=1_000_000, rt=1_000_000, tstage=7, bstage=8)
    check("hyper", (new.rt, new.rc), (1_128_000, 1_064_000))
    new, _ = alu(replace(p, hai_en=0), Op(inc_byte=1), rc=1_000_000, rt=1_000_000, tstage=7,
                 bstage=8)
    check("hyper off: additive", new.rt, 1_006_400)

    # Max clamps and stage saturation
    new, _ = alu(p, Op(inc_timer=1), rc=RATE_400G, rt=RATE_400G - 1, tstage=255, bstage=255)
    check("saturated stages, rt at max", (new.rt, new.rc, new.tstage, new.bstage),
          (RATE_400G, RATE_400G, 255, 255))
    big = replace(p, r_hai=(1 << 24) - 1, max_rate=(1 << 24) - 1, f_rounds=1)
    new, _ = alu(big, Op(inc_byte=1), rc=0, rt=(1 << 24) - 1, tstage=255, bstage=254)
    check("33-bit hyper step clamps", new.rt, (1 << 24) - 1)

    # Max clamp takes the fraction to zero
    new, _ = alu(p, Op(inc_timer=1), rc=RATE_400G, rc_frac=200, rt=RATE_400G, rt_frac=200,
                 tstage=255, bstage=255)
    check("max clamp clears fractions", (new.rc, new.rc_frac, new.rt, new.rt_frac),
          (RATE_400G, 0, RATE_400G, 0))

    # Combined timer event: decay, then increase; the odd sum leaves half an LSB
    new, _ = alu(p, Op(alpha_decay=1, inc_timer=1), rc=2_000_000, rt=3_000_001, alpha=512)
    check("combined", (new.alpha, new.rc, new.rc_frac, new.tstage), (510, 2_500_000, 128, 1))


def timer_cases():
    top = DEADLINE_MOD
    check("deadline wraps", deadline_at(top - 2, 55), 53)
    check("not passed before wrap", passed(top - 1, 53), False)
    check("passed at deadline", passed((top + 53) % top, 53), True)
    check("passed 4,096 us late", passed(53 + 4_096, 53), True)
    check("passed 51.2 ms late", passed(53 + 51_244, 53), True)
    check("half the range late reads as early", passed((53 + top // 2) % top, 53), False)

    rp = ReactionPoint(num_qp=4)
    check("create", rp.create(1, 2)[0], "OK")
    check("create again", rp.create(1, 2)[0], "EXISTS")
    c = rp.ctx[1]
    check("create context", (c.rc, c.rt, c.rc_frac, c.rt_frac, c.alpha, c.inc_flag, c.k_armed,
                             c.epoch),
          (RATE_400G, RATE_400G, 0, 0, ALPHA_ONE, 1, 0, 1))
    _, rec = rp.cnp(1, top - 2)
    check("cnp arms", (rec.ctx.k_armed, rec.ctx.t_armed, rec.ctx.k_deadline, rec.ctx.epoch),
          (1, 1, 53, 2))
    check("timer too early", rp.timer(1, 0, top - 1)[0], "early")
    out, rec = rp.timer(1, 0, 53)
    check("combined timer", (out, str(rec.op), rec.ctx.rc, rec.ctx.t_deadline),
          ("applied", "alpha_decay+inc_timer", 9_600_000, 108))
    out, rec = rp.timer(1, 0, 108 + 5_000)
    check("timer 5,000 us late", (out, str(rec.op), rec.ctx.k_deadline),
          ("applied", "alpha_decay+inc_timer", 108 + 5_055))
    check("stale generation", rp.timer(1, 1, 200)[0], "stale")
    check("stale epoch", rp.byte(1, 1)[0], "stale")
    check("byte event", rp.byte(1, 2)[0], "applied")

    # Class leaves DCQCN: CNPs are ignored, timers keep running without acting
    before = rp.ctx[1]
    rp.params[2] = replace(rp.params[2], mode=1)
    check("cnp ignored", rp.cnp(1, 300)[0], "ignored")
    out, rec = rp.timer(1, 0, 5_163 - 1)
    check("timer early out of DCQCN", (out, rec.ctx == before), ("idle", True))
    out, rec = rp.timer(1, 0, 5_165)
    check("timer re-arms out of DCQCN", (out, rec.ctx.k_armed, rec.ctx.t_armed,
                                         rec.ctx.k_deadline, rec.ctx.t_deadline, rec.ctx.rc,
                                         rec.ctx.alpha),
          ("idle", 1, 1, 5_220, 5_220, before.rc, before.alpha))
    before = rp.ctx[1]
    out, rec = rp.byte(1, 2)
    check("byte event out of DCQCN", (out, rec.ctx == before), ("idle", True))
    rp.params[2] = ClassParam()
    out, rec = rp.timer(1, 0, 5_220)
    check("timers act again after the return", (out, str(rec.op)),
          ("applied", "alpha_decay+inc_timer"))

    # K disarms when alpha reaches zero, T when the integer part of Rc reaches the maximum
    rp.write(1, 3_200, 3_200, 1, 6, 0)
    rp.cnp(1, 0)
    rp.write(1, RATE_400G - 1, RATE_400G, 1, 0, 0, rc_frac=255)
    _, rec = rp.timer(1, 0, 55)
    check("both timers stop", (rec.ctx.alpha, rec.ctx.k_armed, rec.ctx.rc, rec.ctx.t_armed),
          (0, 0, RATE_400G, 0))
    rp.cnp(1, 100)
    rp.write(1, RATE_400G - 1, RATE_400G, 0, 0, 0)
    _, rec = rp.timer(1, 0, 155)
    check("T stays armed half an LSB below the maximum",
          (rec.ctx.rc, rec.ctx.rc_frac, rec.ctx.t_armed, rec.ctx.t_deadline),
          (RATE_400G - 1, 128, 1, 210))
    rp.write(1, 5, 6, 7, 8, 9, rc_frac=10, rt_frac=11)
    c = rp.ctx[1]
    check("context write", (c.rc, c.rt, c.rc_frac, c.rt_frac, c.alpha, c.tstage, c.bstage),
          (5, 6, 10, 11, 7, 8, 9))

    check("destroy", rp.destroy(1)[0], "OK")
    check("destroy again", rp.destroy(1)[0], "MISSING")
    check("destroyed context", (rp.ctx[1].created, rp.ctx[1].gen), (0, 1))
    check("bad QPN", rp.create(4, 0)[0], "BAD_QPN")


def byte_counter_cases():
    params = reset_params()
    params[0] = replace(params[0], b_bytes=1_000)
    bc = ByteCounter(num_qp=4)
    check("not created", bc.completion(0, 500, params)[0], "not_created")
    bc.epoch_write(0, 1, 1, 0)
    check("count", bc.completion(0, 600, params), ("counted", None))
    check("crossing keeps remainder", bc.completion(0, 600, params), ("event", (0, 1)))
    check("remainder", bc.count[0], 200)
    bc.epoch_write(0, 2, 1, 0)
    check("new epoch restarts the count", bc.completion(0, 900, params), ("counted", None))

    # A run of CNPs that brings the epoch back to its old value still restarts the count
    bc = ByteCounter(num_qp=4)
    bc.epoch_write(0, 2, 1, 0)
    bc.completion(0, 900, params)
    for k in range(EPOCH_MOD):
        bc.epoch_write(0, (3 + k) % EPOCH_MOD, 1, 0, restart=True)
    check("a full turn of CNPs restarts the count", bc.completion(0, 200, params), ("counted", None))
    check("count after a full turn of CNPs", bc.count[0], 200)


def trace_cases():
    params = reset_params()
    params[3] = replace(params[3], g_shift=4, f_rounds=2, k_us=7, t_us=9, tgt_clamp=0)
    rp = ReactionPoint(num_qp=16, params=params)
    rng = random.Random(5)
    records = []
    now = 8_100
    for _ in range(3_000):
        qpn = rng.randrange(16)
        now += rng.randrange(4)
        kind = rng.randrange(7)
        if kind == 0:
            _, rec = rp.create(qpn, rng.choice([0, 3]), now)
        elif kind == 1 and rng.random() < 0.1:
            _, rec = rp.destroy(qpn, now)
        elif kind == 2:
            _, rec = rp.cnp(qpn, now)
        elif kind in (3, 4):
            _, rec = rp.timer(qpn, rp.ctx[qpn].gen, now)
        elif kind == 5:
            _, rec = rp.byte(qpn, rp.ctx[qpn].epoch, now)
        else:
            _, rec = rp.write(qpn, rng.randrange(1 << 24), rng.randrange(1 << 24),
                              rng.randrange(ALPHA_ONE + 1), rng.randrange(256),
                              rng.randrange(256), now, rc_frac=rng.randrange(256),
                              rt_frac=rng.randrange(256))
        if rec is not None:
            records.append(TraceRecord.from_applied(rec))

    # K before T in class 3 gives a decay alone, then an increase alone
    sequence = [rp.destroy(15, now)[1], rp.create(15, 3, now)[1], rp.cnp(15, now)[1],
                rp.timer(15, rp.ctx[15].gen, now + 7)[1], rp.timer(15, rp.ctx[15].gen, now + 9)[1]]
    records += [TraceRecord.from_applied(rec) for rec in sequence if rec is not None]

    kinds = {str(r.op) for r in records}
    check("trace covers every op", sorted(kinds),
          sorted(["alpha_decay", "alpha_decay+inc_timer", "cnp", "inc_byte", "inc_timer",
                  "none"]))

    lines = []
    for r in records:
        word = r.pack()
        lines.append(f"{word:045x}")
        c = r.ctx
        lines.append(" ".join(f"{v:x}" for v in [r.op.pack(), r.cfg, r.qpn, r.now_us]
                              + [getattr(c, n) for n in c.__dict__]))
    parsed = [parse_trace_line(line) for line in lines]
    check("trace lines round trip", all(parsed[2 * i] == r and parsed[2 * i + 1] == r
                                        for i, r in enumerate(records)), True)
    check("trace width", TRACE.width, 210)

    checker = TraceChecker(params, num_qp=16)
    problems = [p for r in records for p in checker.check(r)]
    check("clean trace replays", problems, [])

    # Each fault must be caught
    for field, delta in [("rc", 1), ("rc_frac", 1), ("rt_frac", 128), ("alpha", 1),
                         ("bstage", 1), ("k_deadline", 1),
                         ("epoch", 1), ("t_armed", 1)]:
        checker = TraceChecker(params, num_qp=16)
        target = next(i for i, r in enumerate(records) if r.op.cnp and i > 100)
        bad = [replace(r, ctx=replace(r.ctx, **{field: getattr(r.ctx, field) ^ delta}))
               if i == target else r for i, r in enumerate(records)]
        found = [p for r in bad for p in checker.check(r)]
        check(f"corrupt {field} caught", bool(found), True)
    target = next(i for i, r in enumerate(records) if str(r.op) == "alpha_decay+inc_timer")
    bad = [replace(r, op=Op(alpha_decay=1)) if i == target else r for i, r in enumerate(records)]
    checker = TraceChecker(params, num_qp=16)
    check("missing timer flag caught", bool([p for r in bad for p in checker.check(r)]), True)


def float_cases():
    p = ClassParam()
    s = apply_ops_float(FloatState(12_800_000.0, 12_800_000.0, 1.0), Op(cnp=1), p)
    check("float cnp", (s.rc, s.alpha), (6_400_000.0, 1.0))
    s = apply_ops_float(s, Op(alpha_decay=1, inc_timer=1), p)
    check("float combined", (s.rc, s.alpha), (9_600_000.0, 255 / 256))
    check("bound at 100 Mb/s", within_accuracy(3_204, 3_200.0), True)
    check("bound exceeded", within_accuracy(3_205, 3_200.0), False)

    # One step from a common state differs by the rounding of that step only
    rng = random.Random(11)
    worst = 0.0
    for _ in range(20_000):
        prm = replace(p, g_shift=rng.randrange(16), f_rounds=rng.randrange(1, 8),
                      tgt_clamp=rng.randrange(2), hai_en=rng.randrange(2),
                      min_rate=rng.randrange(1, 5_000))
        ctx = Context(rc=rng.randrange(1 << 24), rt=rng.randrange(1 << 24),
                      rc_frac=rng.randrange(256), rt_frac=rng.randrange(256),
                      alpha=rng.randrange(ALPHA_ONE + 1), tstage=rng.randrange(12),
                      bstage=rng.randrange(12), inc_flag=rng.randrange(2))
        op = rng.choice([Op(cnp=1), Op(alpha_decay=1), Op(inc_timer=1),
                         Op(alpha_decay=1, inc_timer=1), Op(inc_byte=1)])
        fixed, _ = apply_ops(ctx, op, prm)
        flt = apply_ops_float(FloatState.from_context(ctx), op, prm)
        worst = max(worst, abs(fixed.rc + fixed.rc_frac / 256 - flt.rc))
    check("one step within half of 2^-8 LSB of float64", worst <= 1 / 512, True)


def helper_cases():
    check("interval at 1 LSB", interval_nearest(1), (64_000, 42))
    check("interval at 400 Gb/s", interval_nearest(RATE_400G), (41_943, 19))
    check("rate 0 is 1 LSB", interval_nearest(0), (64_000, 42))
    check("interval value", interval_value(64_000, 42), Fraction(256_000))
    check("error of one mantissa LSB", interval_error(RATE_400G, 41_944, 19) < Fraction(1, 1 << 15),
          True)
    check("unnormalized mantissa fails", interval_ok(1, 32_000, 43), False)
    worst = max(interval_error(r, *interval_nearest(r)) for r in range(1, 1 << 24, 9_973))
    check("nearest interval within 2^-16", worst <= Fraction(1, 1 << 16), True)

    check("departure", next_departure(1_000, 900, 256, 100, Fraction(1, 2)), 1_050)
    check("departure after idle", next_departure(1_000, 5_000, 256, 100, 2), 4_944)

    # 1,000-byte grants every 80 ns: 3,000 bytes over 240 ns is 100 Gb/s
    check("window rate", window_rate([(0, 1_000), (80, 1_000), (160, 1_000), (240, 1_000)]),
          3_200_000)

    # Weights 1 and 3 with 4,096-byte packets: class 2 gets three grants per class-0 grant
    drr = DeficitRoundRobin(weights=[1, 1, 3, 1, 1, 1, 1, 1])
    eligible = [1, 0, 1, 0, 0, 0, 0, 0]
    served = [0] * 8
    for _ in range(400):
        tc = drr.pick(eligible)
        drr.charge(tc, 4_096)
        served[tc] += 1
    check("weighted shares", (served[0], served[2]), (100, 300))
    check("paused classes are passed", drr.pick(eligible, paused=[1, 1, 1, 1, 1, 1, 1, 1]), None)

    # A class paused while selected keeps its deficit and is not credited again on release
    drr = DeficitRoundRobin(weights=[2, 1, 1, 1, 1, 1, 1, 1])
    eligible = [1, 1, 0, 0, 0, 0, 0, 0]
    tc = drr.pick(eligible)
    drr.charge(tc, 1_000)
    check("paused while selected", (tc, drr.pick(eligible, paused=[1, 0, 0, 0, 0, 0, 0, 0])),
          (0, 1))
    drr.charge(1, 5_000)
    check("served from what it has left", (drr.pick(eligible), drr.deficit[0]), (0, 7_192))

    # A selected class that loses its head while no class is ready stays selected
    drr = DeficitRoundRobin(weights=[2, 1, 1, 1, 1, 1, 1, 1])
    tc = drr.pick([1, 1, 0, 0, 0, 0, 0, 0])
    drr.charge(tc, 9_000)
    check("parked without a head", (drr.pick([0] * 8), drr.deficit[0]), (None, 8_192))
    check("parked class served first", drr.pick([1, 1, 0, 0, 0, 0, 0, 0]), 0)

    # The service bound's examples
    check("service bound, weight 1", service_bound(0, [1] * 8, [162] * 8, 162), 189)
    check("service bound, others 255", service_bound(0, [1] + [255] * 7, [162] * 8, 162), 45_143)
    check("service bound, 16,383-byte packets", service_bound(0, [1] * 8, [162] * 8, 16_383),
          4 * 189)
    check("service bound, every class prompt",
          service_bound(0, [1] * 8, [162] * 8, 162, prompt=range(8)), 1_995)
    lone = [255, 1, 255, 3, 64, 1, 128, 17]
    check("service bound beside a prompt class",
          service_bound(1, lone, [4_194] + [162] * 7, 162, prompt={0}), 12_093 + 2 * 499)
    check("service bound, weight 2 classes prompt",
          service_bound(0, [2, 2, 1, 1, 1, 1, 1, 1], [162] * 8, 162, prompt=range(8)),
          3 * (52 + 6 * 27) + 4 * (102 + 6 * 51))
    check("byte share slack", (share_slack(4_194, 3), share_slack(4_194, 3, prompt=True)),
          (4_193, 28_769))

    # A class without a head keeps a debt, and a search that passes it pays it back
    drr = DeficitRoundRobin(weights=[1, 1, 1, 1, 1, 1, 1, 1])
    tc = drr.pick([1, 1, 0, 0, 0, 0, 0, 0])
    drr.charge(tc, 4_194)
    check("debt kept without a head", (drr.pick([0, 1, 0, 0, 0, 0, 0, 0]), drr.deficit[0]),
          (1, -98))
    drr.charge(1, 4_096)
    check("debt paid back, never above zero", (drr.pick([0, 1, 0, 0, 0, 0, 0, 0]), drr.deficit[0]),
          (1, 0))

    # Prompt grants go ahead of the round down to the prompt limit and leave the selection
    drr = DeficitRoundRobin(weights=[1, 1, 1, 1, 1, 1, 1, 1])
    eligible = [1, 1, 0, 0, 0, 0, 0, 0]
    prompt = [0, 1, 0, 0, 0, 0, 0, 0]
    check("selected before prompt grants", drr.pick(eligible), 0)
    taken = []
    while (tc := drr.pick_prompt(prompt, eligible)) is not None:
        drr.charge(tc, 4_194)
        taken.append(tc)
    check("prompt grants down to the limit", (taken, drr.deficit[1]), ([1, 1], -8_388))
    check("selection kept", drr.pick(eligible), 0)

    # At weight 2 the limit is -16,384, so the same heads get four prompt grants
    drr = DeficitRoundRobin(weights=[1, 2, 1, 1, 1, 1, 1, 1])
    check("selected before prompt grants, weight 2", drr.pick(eligible), 0)
    taken = []
    while (tc := drr.pick_prompt(prompt, eligible)) is not None:
        drr.charge(tc, 4_194)
        taken.append(tc)
    check("prompt grants down to two quanta", (taken, drr.deficit[1]), ([1] * 4, -16_776))

    # Every class backlogged with 162-byte heads. Classes 1 to 7 are prompt in every decision
    # from the 1,000th on, which is the hardest case we found for class 0. Its longest run of
    # grants of other classes must stay within W_0, breaks the bound without prompt classes
    # (189), and no deficit may fall below -(2 x 4,096 + 162 - 1).
    drr = DeficitRoundRobin(weights=[1] * 8)
    eligible = [1] * 8
    since = longest = lowest = 0
    for decision in range(50_000):
        prompt = [0] + [int(decision >= 1_000)] * 7
        tc = drr.pick_prompt(prompt, eligible)
        if tc is None:
            tc = drr.pick(eligible)
        drr.charge(tc, 162)
        lowest = min(lowest, drr.deficit[tc])
        since = 0 if tc == 0 else since + 1
        longest = max(longest, since)
    bound = service_bound(0, [1] * 8, [162] * 8, 162, prompt=range(1, 8))
    print(f"     model run: longest wait of class 0 {longest} grants (W_0 {bound}), lowest "
          f"deficit {lowest}")
    check("model run within W_0", longest <= bound, True)
    check("model run past the bound without prompt classes",
          longest > service_bound(0, [1] * 8, [162] * 8, 162), True)
    check("model run above the deficit floor", lowest > -(prompt_limit(1) + 162), True)

    np_ = NotificationPoint(num_qp=8, queue_depth=2)
    params = reset_params()
    check("first mark queues", np_.mark(1, 0, 0, 1, params), "queued")
    check("pending", np_.mark(1, 0, 10, 1, params), "pending")
    check("second QP", np_.mark(2, 0, 10, 1, params), "queued")
    check("queue full", np_.mark(3, 5, 10, 1, params), "dropped")
    check("drop counted", np_.cnp_dropped[5], 1)
    check("accept", np_.accept(100), 1)
    check("inside N", np_.mark(1, 0, 50_099, 1, params), "window")
    check("at N", np_.mark(1, 0, 50_100, 1, params), "queued")
    check("spacing check", spacing_violations([(100, 1), (50_099, 1)], lambda q: 50_000),
          [(1, 100, 50_099)])
    check("rpalu input width", RPALU_IN.width, 346)


def main():
    rule_cases()
    timer_cases()
    byte_counter_cases()
    trace_cases()
    float_cases()
    helper_cases()
    if failures:
        print(f"TEST FAILED: {failures} cases")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
