"""Reaction point: class parameters, context, update rules and event handling."""
from dataclasses import dataclass, fields, replace

from .fields import CLASS_PARAM, RP_CTX, RP_OP

ALPHA_ONE = 1 << 24
RATE_400G = 12_800_000
STAGE_MAX = 255
FRAC_BITS = 8
FRAC_MASK = (1 << FRAC_BITS) - 1
DEADLINE_MOD = 1 << RP_CTX.widths["k_deadline"]
EPOCH_MOD = 1 << RP_CTX.widths["epoch"]
GEN_MOD = 1 << RP_CTX.widths["gen"]
MODE_DCQCN, MODE_STATIC, MODE_UNLIMITED = 0, 1, 2


@dataclass
class ClassParam:
    mode: int = MODE_DCQCN
    rp_en: int = 1
    np_en: int = 1
    hai_en: int = 1
    tgt_clamp: int = 1
    g_shift: int = 8
    f_rounds: int = 5
    k_us: int = 55
    t_us: int = 55
    b_bytes: int = 4_194_304
    r_ai: int = 6_400
    r_hai: int = 64_000
    min_rate: int = 3_200
    max_rate: int = RATE_400G
    static_rate: int = RATE_400G
    n_ns: int = 50_000
    allowance_ns: int = 256
    weight: int = 1

    def pack(self):
        return CLASS_PARAM.pack(self.__dict__)

    @classmethod
    def unpack(cls, word):
        return cls(**CLASS_PARAM.unpack(word))

    @property
    def dcqcn(self):
        return self.rp_en == 1 and self.mode == MODE_DCQCN

    def in_range(self):
        """The commit's range check of the class set."""
        return (self.mode <= MODE_UNLIMITED and self.f_rounds >= 1 and self.weight >= 1
                and 1 <= self.k_us <= 4095 and 1 <= self.t_us <= 4095
                and 64 <= self.b_bytes < 1 << 26
                and 1 <= self.min_rate <= self.max_rate <= RATE_400G
                and 1 <= self.static_rate <= RATE_400G)

    def registers(self):
        """Register words of the class set by offset."""
        ctrl = (self.mode | self.rp_en << 4 | self.np_en << 5 | self.hai_en << 6
                | self.tgt_clamp << 7 | self.g_shift << 8 | self.f_rounds << 16
                | self.weight << 24)
        return {0x00: ctrl, 0x04: self.k_us | self.t_us << 16, 0x08: self.b_bytes,
                0x0C: self.r_ai, 0x10: self.r_hai, 0x14: self.min_rate, 0x18: self.max_rate,
                0x1C: self.static_rate, 0x20: self.n_ns, 0x24: self.allowance_ns}


def reset_params():
    return [ClassParam() for _ in range(8)]


@dataclass
class Op:
    cnp: int = 0
    alpha_decay: int = 0
    inc_timer: int = 0
    inc_byte: int = 0

    def pack(self):
        return RP_OP.pack(self.__dict__)

    @classmethod
    def unpack(cls, word):
        return cls(**RP_OP.unpack(word))

    def __bool__(self):
        return bool(self.cnp or self.alpha_decay or self.inc_timer or self.inc_byte)

    def __str__(self):
        names = [f.name for f in fields(self) if getattr(self, f.name)]
        return "+".join(names) if names else "none"


@dataclass
class Context:
    rc: int = 0
    rt: int = 0
    rc_frac: int = 0
    rt_frac: int = 0
    alpha: int = 0
    tstage: int = 0
    bstage: int = 0
    inc_flag: int = 0
    k_armed: int = 0
    t_armed: int = 0
    k_deadline: int = 0
    t_deadline: int = 0
    tc: int = 0
    created: int = 0
    gen: int = 0
    epoch: int = 0

    def pack(self):
        return RP_CTX.pack(self.__dict__)

    @classmethod
    def unpack(cls, word):
        return cls(**RP_CTX.unpack(word))

    def words(self):
        """CMD_DATA0 to CMD_DATA4, least significant first."""
        word = self.pack()
        return [(word >> (32 * i)) & 0xFFFFFFFF for i in range(5)]

    @classmethod
    def from_words(cls, words):
        word = 0
        for i, value in enumerate(words):
            word |= (value & 0xFFFFFFFF) << (32 * i)
        return cls.unpack(word & ((1 << RP_CTX.width) - 1))

    def diff(self, other):
        """Names and values of the fields that differ from other."""
        return [(f.name, getattr(self, f.name), getattr(other, f.name))
                for f in fields(self) if getattr(self, f.name) != getattr(other, f.name)]


# Update rules on the datapath fields (rc, rt and their fractions, alpha, tstage, bstage,
# inc_flag). R and T are the rates with their fractions, in units of 2^-8 LSB.

def rates(ctx):
    return ctx.rc << FRAC_BITS | ctx.rc_frac, ctx.rt << FRAC_BITS | ctx.rt_frac


def with_rates(ctx, r, t):
    return replace(ctx, rc=r >> FRAC_BITS, rc_frac=r & FRAC_MASK, rt=t >> FRAC_BITS,
                   rt_frac=t & FRAC_MASK)


def cut(ctx, prm):
    r, t = rates(ctx)
    if prm.tgt_clamp or ctx.inc_flag:
        t = r
    r = max(r - ((r * ctx.alpha + ALPHA_ONE) >> 25), prm.min_rate << FRAC_BITS)
    n = prm.g_shift
    alpha = min(ctx.alpha - (ctx.alpha >> n) + (ALPHA_ONE >> n), ALPHA_ONE)
    return replace(with_rates(ctx, r, t), alpha=alpha, tstage=0, bstage=0, inc_flag=0)


def decay(ctx, prm):
    n = prm.g_shift
    return replace(ctx, alpha=ctx.alpha - ((ctx.alpha + (1 << n) - 1) >> n))


def increase(ctx, prm, by_timer):
    tstage, bstage = ctx.tstage, ctx.bstage
    if by_timer:
        tstage = min(tstage + 1, STAGE_MAX)
    else:
        bstage = min(bstage + 1, STAGE_MAX)
    hi, lo = max(tstage, bstage), min(tstage, bstage)
    f = prm.f_rounds
    r, t = rates(ctx)
    max_rate = prm.max_rate << FRAC_BITS

    if hi <= f:
        pass
    elif lo <= f or not prm.hai_en:
        t = min(t + (prm.r_ai << FRAC_BITS), max_rate)
    else:
        t = min(t + ((lo - f) * prm.r_hai << FRAC_BITS), max_rate)

    r = min(max((t + r + 1) >> 1, prm.min_rate << FRAC_BITS), max_rate)
    return replace(with_rates(ctx, r, t), tstage=tstage, bstage=bstage, inc_flag=1)


def apply_ops(ctx, op, prm):
    """The datapath's result for one event: a CNP, a timer event (decay, then increase)
    or a byte event. Returns the new context and rate_changed, which follows the integer
    part of Rc only."""
    new = ctx
    if op.cnp:
        new = cut(new, prm)
    else:
        if op.alpha_decay:
            new = decay(new, prm)
        if op.inc_timer:
            new = increase(new, prm, by_timer=True)
        if op.inc_byte:
            new = increase(new, prm, by_timer=False)
    return new, int(new.rc != ctx.rc)


# Timer deadlines, modulo 2^18 us

def deadline_at(now_us, delay_us):
    return (now_us + delay_us) % DEADLINE_MOD


def passed(now_us, deadline):
    return (now_us - deadline) % DEADLINE_MOD < DEADLINE_MOD // 2


def nearer_deadline(ctx, now_us):
    """The deadline the wheel holds the QP at, or None when no timer is armed."""
    armed = []
    if ctx.k_armed:
        armed.append(ctx.k_deadline)
    if ctx.t_armed:
        armed.append(ctx.t_deadline)
    if not armed:
        return None
    return min(armed, key=lambda d: (d - now_us) % DEADLINE_MOD)


# Event handling on whole contexts

def create(ctx, tc, prm):
    return replace(ctx, rc=prm.max_rate, rt=prm.max_rate, rc_frac=0, rt_frac=0,
                   alpha=ALPHA_ONE, tstage=0, bstage=0,
                   inc_flag=1, k_armed=0, t_armed=0, tc=tc, created=1,
                   epoch=(ctx.epoch + 1) % EPOCH_MOD)


def destroy(ctx):
    return replace(ctx, created=0, gen=(ctx.gen + 1) % GEN_MOD, k_armed=0, t_armed=0)


def write(ctx, rc, rt, alpha, tstage, bstage, rc_frac=0, rt_frac=0):
    return replace(ctx, rc=rc, rt=rt, rc_frac=rc_frac, rt_frac=rt_frac, alpha=alpha,
                   tstage=tstage, bstage=bstage)


def disarm(ctx):
    return replace(ctx, k_armed=0, t_armed=0)


def rearm_passed(ctx, prm, now_us, op):
    """Timer event of a class out of DCQCN mode or with RP disabled: each passed deadline in
    op is armed again from now_us, and nothing else changes."""
    if op.alpha_decay:
        ctx = replace(ctx, k_deadline=deadline_at(now_us, prm.k_us))
    if op.inc_timer:
        ctx = replace(ctx, t_deadline=deadline_at(now_us, prm.t_us))
    return ctx


def apply_cnp(ctx, prm, now_us):
    new, _ = apply_ops(ctx, Op(cnp=1), prm)
    return replace(new, epoch=(ctx.epoch + 1) % EPOCH_MOD, k_armed=1, t_armed=1,
                   k_deadline=deadline_at(now_us, prm.k_us),
                   t_deadline=deadline_at(now_us, prm.t_us))


def due_ops(ctx, now_us):
    """Flags of a timer event applied at now_us."""
    return Op(alpha_decay=int(bool(ctx.k_armed and passed(now_us, ctx.k_deadline))),
              inc_timer=int(bool(ctx.t_armed and passed(now_us, ctx.t_deadline))))


def apply_timer(ctx, prm, now_us, op):
    new, _ = apply_ops(ctx, op, prm)
    if op.alpha_decay:
        if new.alpha > 0:
            new = replace(new, k_armed=1, k_deadline=deadline_at(now_us, prm.k_us))
        else:
            new = replace(new, k_armed=0)
    if op.inc_timer:
        if new.rc < prm.max_rate:
            new = replace(new, t_armed=1, t_deadline=deadline_at(now_us, prm.t_us))
        else:
            new = replace(new, t_armed=0)
    return new


@dataclass
class Applied:
    """One applied event as the event trace shows it."""
    op: Op
    cfg: int
    qpn: int
    now_us: int
    ctx: Context


class ReactionPoint:
    """Every QP's context, with the outcome of each command and event."""

    def __init__(self, num_qp=8192, params=None):
        self.num_qp = num_qp
        self.params = params if params is not None else reset_params()
        self.ctx = [Context() for _ in range(num_qp)]

    def _record(self, qpn, op, cfg, now_us, ctx):
        self.ctx[qpn] = ctx
        return Applied(op, cfg, qpn, now_us, ctx)

    # Commands: (status, applied record or None)

    def create(self, qpn, tc, now_us=0):
        if qpn >= self.num_qp:
            return "BAD_QPN", None
        if self.ctx[qpn].created:
            return "EXISTS", None
        new = create(self.ctx[qpn], tc, self.params[tc])
        return "OK", self._record(qpn, Op(), 1, now_us, new)

    def destroy(self, qpn, now_us=0):
        if qpn >= self.num_qp:
            return "BAD_QPN", None
        if not self.ctx[qpn].created:
            return "MISSING", None
        return "OK", self._record(qpn, Op(), 1, now_us, destroy(self.ctx[qpn]))

    def read(self, qpn, now_us=0):
        if qpn >= self.num_qp:
            return "BAD_QPN", None
        if not self.ctx[qpn].created:
            return "MISSING", None
        return "OK", self._record(qpn, Op(), 1, now_us, self.ctx[qpn])

    def write(self, qpn, rc, rt, alpha, tstage, bstage, now_us=0, rc_frac=0, rt_frac=0):
        if qpn >= self.num_qp:
            return "BAD_QPN", None
        if not self.ctx[qpn].created:
            return "MISSING", None
        new = write(self.ctx[qpn], rc, rt, alpha, tstage, bstage, rc_frac, rt_frac)
        return "OK", self._record(qpn, Op(), 1, now_us, new)

    # Events: (outcome, applied record or None)

    def cnp(self, qpn, now_us):
        if qpn >= self.num_qp:
            return "bad_qpn", None
        ctx = self.ctx[qpn]
        if not ctx.created:
            return "not_created", None
        prm = self.params[ctx.tc]
        if not prm.dcqcn:
            return "ignored", None
        return "applied", self._record(qpn, Op(cnp=1), 0, now_us, apply_cnp(ctx, prm, now_us))

    def timer(self, qpn, gen, now_us):
        ctx = self.ctx[qpn]
        if not ctx.created or gen != ctx.gen:
            return "stale", None
        prm = self.params[ctx.tc]
        op = due_ops(ctx, now_us)
        if not prm.dcqcn:
            return "idle", self._record(qpn, Op(), 0, now_us, rearm_passed(ctx, prm, now_us, op))
        if not op:
            return "early", self._record(qpn, op, 0, now_us, ctx)
        return "applied", self._record(qpn, op, 0, now_us, apply_timer(ctx, prm, now_us, op))

    def byte(self, qpn, epoch, now_us=0):
        ctx = self.ctx[qpn]
        if not ctx.created or epoch != ctx.epoch:
            return "stale", None
        prm = self.params[ctx.tc]
        if not prm.dcqcn:
            return "idle", self._record(qpn, Op(), 0, now_us, ctx)
        new, _ = apply_ops(ctx, Op(inc_byte=1), prm)
        return "applied", self._record(qpn, Op(inc_byte=1), 0, now_us, new)


class ByteCounter:
    """Per-QP byte counts against B. Every applied CNP and every create restarts the count,
    however many come with no completion in between, so the 4-bit epoch value is not what
    decides. epoch_write says whether the write restarts the count; by default a write that
    changes the epoch does, and a CNP always does."""

    def __init__(self, num_qp=8192):
        self.num_qp = num_qp
        self.epoch = [0] * num_qp
        self.created = [0] * num_qp
        self.tc = [0] * num_qp
        self.count = [0] * num_qp
        self.restarts = [0] * num_qp
        self.count_restarts = [0] * num_qp

    def epoch_write(self, qpn, epoch, created, tc, restart=None):
        if restart is None:
            restart = epoch != self.epoch[qpn]
        self.restarts[qpn] += int(bool(restart))
        self.epoch[qpn] = epoch
        self.created[qpn] = created
        self.tc[qpn] = tc

    def completion(self, qpn, nbytes, params):
        """Returns (outcome, byte event (qpn, epoch) or None)."""
        if qpn >= self.num_qp:
            return "bad_qpn", None
        if not self.created[qpn]:
            return "not_created", None
        if self.count_restarts[qpn] != self.restarts[qpn]:
            self.count[qpn] = 0
            self.count_restarts[qpn] = self.restarts[qpn]
        self.count[qpn] += nbytes
        b_bytes = params[self.tc[qpn]].b_bytes
        if self.count[qpn] >= b_bytes:
            self.count[qpn] -= b_bytes
            return "event", (qpn, self.epoch[qpn])
        return "counted", None


# The same rules in float64, without rounding: rates in LSB, alpha with 1.0 = 1.0

@dataclass
class FloatState:
    rc: float
    rt: float
    alpha: float
    tstage: int = 0
    bstage: int = 0
    inc_flag: int = 0

    @classmethod
    def from_context(cls, ctx):
        return cls(ctx.rc + ctx.rc_frac / 256.0, ctx.rt + ctx.rt_frac / 256.0,
                   ctx.alpha / ALPHA_ONE, ctx.tstage, ctx.bstage, ctx.inc_flag)


def apply_ops_float(state, op, prm):
    g = 2.0 ** -prm.g_shift
    s = replace(state)
    if op.cnp:
        if prm.tgt_clamp or s.inc_flag:
            s.rt = s.rc
        s.rc = max(s.rc * (1.0 - s.alpha / 2.0), float(prm.min_rate))
        s.alpha = min((1.0 - g) * s.alpha + g, 1.0)
        s.tstage = s.bstage = s.inc_flag = 0
        return s
    if op.alpha_decay:
        s.alpha = (1.0 - g) * s.alpha
    for by_timer in [True] * op.inc_timer + [False] * op.inc_byte:
        if by_timer:
            s.tstage = min(s.tstage + 1, STAGE_MAX)
        else:
            s.bstage = min(s.bstage + 1, STAGE_MAX)
        hi, lo = max(s.tstage, s.bstage), min(s.tstage, s.bstage)
        f = prm.f_rounds
        if hi > f and (lo <= f or not prm.hai_en):
            s.rt = min(s.rt + prm.r_ai, float(prm.max_rate))
        elif hi > f:
            s.rt = min(s.rt + (lo - f) * prm.r_hai, float(prm.max_rate))
        s.rc = min(max((s.rt + s.rc) / 2.0, float(prm.min_rate)), float(prm.max_rate))
        s.inc_flag = 1
    return s


def within_accuracy(rc_fixed, rc_float):
    """The requirement's bound on Rc: 0.1% of the float64 result plus 1 LSB. rc_fixed is the
    integer part, as the pacer and the trace see it."""
    return abs(rc_fixed - rc_float) <= 0.001 * rc_float + 1.0
