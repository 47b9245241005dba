"""Event-trace records and their replay through the reaction-point model."""
from dataclasses import dataclass

from .fields import RP_CTX, RP_OP, TRACE
from .rp import (DEADLINE_MOD, Context, FloatState, Op, apply_cnp, apply_ops,
                 apply_ops_float, apply_timer, create, destroy, passed, rearm_passed, reset_params,
                 write)

TIMERS = (("k", "k_armed", "k_deadline", "alpha_decay"), ("t", "t_armed", "t_deadline",
                                                          "inc_timer"))


@dataclass
class TraceRecord:
    op: Op
    cfg: int
    qpn: int
    now_us: int
    ctx: Context

    def pack(self):
        return TRACE.pack({"op": self.op.pack(), "cfg": self.cfg, "qpn": self.qpn,
                           "now_us": self.now_us, "ctx": self.ctx.pack()})

    @classmethod
    def unpack(cls, word):
        v = TRACE.unpack(word)
        return cls(Op.unpack(v["op"]), v["cfg"], v["qpn"], v["now_us"], Context.unpack(v["ctx"]))

    @classmethod
    def from_applied(cls, applied):
        return cls(applied.op, applied.cfg, applied.qpn, applied.now_us, applied.ctx)


def parse_trace_line(line, skip=0):
    """One record from a line of hex numbers, after `skip` leading columns.

    Accepted forms: the whole 200-bit record; op, cfg, qpn, now_us and the packed context;
    op, cfg, qpn, now_us and the 16 context fields; or the same with the 4 op flags apart.
    Returns None for a blank or '#' line."""
    text = line.split("#", 1)[0].strip()
    if not text:
        return None
    words = [int(w, 16) for w in text.replace(",", " ").split()[skip:]]
    if len(words) == 1:
        return TraceRecord.unpack(words[0])
    if len(words) == 5:
        op, cfg, qpn, now_us, ctx = words
        return TraceRecord(Op.unpack(op), cfg, qpn, now_us, Context.unpack(ctx))
    nctx = len(RP_CTX.fields)
    if len(words) in (4 + nctx, 3 + len(RP_OP.fields) + nctx):
        nop = len(words) - 3 - nctx
        if nop == 1:
            op = Op.unpack(words[0])
        else:
            op = Op(*words[:nop])
        cfg, qpn, now_us = words[nop:nop + 3]
        ctx = Context(**dict(zip(RP_CTX.names, words[nop + 3:])))
        RP_CTX.pack(ctx.__dict__)  # range check of every field
        return TraceRecord(op, cfg, qpn, now_us, ctx)
    raise ValueError(f"trace line with {len(words)} fields: {line.strip()}")


def read_trace(path, skip=0):
    with open(path) as f:
        return [r for r in (parse_trace_line(line, skip) for line in f) if r is not None]


class TraceChecker:
    """Replays trace records in order and compares every context field after every event.
    The event kind is taken from the record (op flags, cfg and the change of `created`);
    the model decides which timer deadlines had passed and checks the flags against it.

    The context holds deadlines modulo 2^18 us, and the checker also keeps each armed
    deadline in whole microseconds of the record's now_us and decides from those whether it
    has passed. The two agree within 131,072 us of a deadline."""

    def __init__(self, params=None, num_qp=8192, strict_deadlines=True):
        self.params = params if params is not None else reset_params()
        self.strict_deadlines = strict_deadlines
        self.num_qp = num_qp
        self.ctx = {}
        self.deadline_us = {}
        self.float_state = {}
        self.records = 0
        self.worst_excess = 0.0
        self.worst_lsb = 0.0
        self.worst_rel = 0.0
        self.accuracy_fails = 0

    def state(self, qpn):
        return self.ctx.get(qpn, Context())

    def _deadline(self, qpn, ctx, name):
        """Armed deadline `name` (k or t) of ctx in unwrapped microseconds, or None."""
        for key, armed, _, _ in TIMERS:
            if key == name and getattr(ctx, armed):
                return self.deadline_us.get(qpn, {}).get(name)
        return None

    def due(self, qpn, ctx, now_us):
        """Flags of a timer event of qpn applied at now_us on the context ctx."""
        flags = {}
        for key, armed, field, flag in TIMERS:
            at = self._deadline(qpn, ctx, key)
            if at is not None:
                flags[flag] = int(now_us >= at)
            else:
                flags[flag] = int(bool(getattr(ctx, armed)
                                       and passed(now_us, getattr(ctx, field))))
        return Op(**flags)

    def lateness(self, qpn, ctx, now_us):
        """Microseconds since the oldest armed deadline of ctx that has passed, or None."""
        late = []
        for key, armed, field, _ in TIMERS:
            at = self._deadline(qpn, ctx, key)
            if at is not None:
                if now_us >= at:
                    late.append(now_us - at)
            elif getattr(ctx, armed) and passed(now_us, getattr(ctx, field)):
                late.append((now_us - getattr(ctx, field)) % DEADLINE_MOD)
        return max(late) if late else None

    def _track_deadlines(self, rec, expected):
        """Unwrapped deadlines after rec. A CNP arms both timers and a timer event re-arms
        the ones it applied; every other record keeps what was armed."""
        kept = self.deadline_us.setdefault(rec.qpn, {})
        for key, armed, field, flag in TIMERS:
            if not getattr(expected, armed):
                kept.pop(key, None)
                continue
            if (not rec.cfg and (rec.op.cnp or getattr(rec.op, flag)) or key not in kept
                    or kept[key] % DEADLINE_MOD != getattr(expected, field)):
                kept[key] = rec.now_us + (getattr(expected, field) - rec.now_us) % DEADLINE_MOD

    def expect(self, rec, params=None):
        """Expected context after rec, with every rule broken. Changes nothing."""
        params = params if params is not None else self.params
        problems = []
        prior = self.state(rec.qpn)
        got = rec.ctx
        op = rec.op
        prm = params[prior.tc]

        if rec.qpn >= self.num_qp:
            return got, [f"QPN {rec.qpn} out of range"]

        if rec.cfg:
            if op:
                problems.append(f"config record with op {op}")
            if not prior.created and got.created:
                expected = create(prior, got.tc, params[got.tc])
            elif prior.created and not got.created:
                expected = destroy(prior)
            elif prior.created:
                expected = write(prior, got.rc, got.rt, got.alpha, got.tstage, got.bstage,
                                 got.rc_frac, got.rt_frac)
            else:
                problems.append("config record for a QP that is not created")
                expected = got
            return expected, problems

        if not prior.created:
            return got, problems + [f"{op} record for a QP that is not created"]

        if not op:
            # Out of DCQCN mode a timer event re-arms its passed deadlines and a byte event
            # changes nothing. Both leave an empty record, so the record tells them apart.
            if not prm.dcqcn:
                due = self.due(rec.qpn, prior, rec.now_us)
                rearmed = rearm_passed(prior, prm, rec.now_us, due)
                return (rearmed if due and rec.ctx == rearmed else prior), problems
            due = self.due(rec.qpn, prior, rec.now_us)
            if due:
                late = self.lateness(rec.qpn, prior, rec.now_us)
                problems.append(f"empty timer record although {due} was due, its deadline "
                                f"{late} us before")
            return prior, problems

        if not prm.dcqcn:
            problems.append(f"{op} applied in class {prior.tc}, which is not in DCQCN mode")

        if op.cnp:
            if op.alpha_decay or op.inc_timer or op.inc_byte:
                problems.append(f"mixed op {op}")
            return apply_cnp(prior, prm, rec.now_us), problems

        if op.inc_byte:
            if op.alpha_decay or op.inc_timer:
                problems.append(f"mixed op {op}")
            expected, _ = apply_ops(prior, Op(inc_byte=1), prm)
            return expected, problems

        due = self.due(rec.qpn, prior, rec.now_us)
        if due != op:
            late = self.lateness(rec.qpn, prior, rec.now_us)
            problems.append(f"timer flags {op}, model has {due} due at {rec.now_us % DEADLINE_MOD} us"
                            + (f", {late} us after the deadline" if late is not None else ""))
        if not due:
            return prior, problems
        return apply_timer(prior, prm, rec.now_us, due), problems

    def check(self, rec, params=None):
        """Checks rec and moves the model on. Returns a list of problem lines."""
        params = params if params is not None else self.params
        prior = self.state(rec.qpn)
        expected, problems = self.expect(rec, params)
        for name, want, seen in expected.diff(rec.ctx):
            if not self.strict_deadlines and name in ("k_deadline", "t_deadline"):
                armed = "k_armed" if name == "k_deadline" else "t_armed"
                if not getattr(expected, armed):
                    continue
            problems.append(f"{name}: expected {want:#x}, seen {seen:#x}")
        self._track_float(rec, prior, expected, params)
        self._track_deadlines(rec, expected)
        self.ctx[rec.qpn] = expected
        self.records += 1
        where = f"record {self.records - 1} qpn {rec.qpn} op {rec.op} cfg {rec.cfg} " \
                f"now_us {rec.now_us}"
        return [f"{where}: {p}" for p in problems]

    def _track_float(self, rec, prior, expected, params):
        if rec.cfg or not expected.created:
            self.float_state[rec.qpn] = FloatState.from_context(expected)
            return
        state = self.float_state.get(rec.qpn, FloatState.from_context(prior))
        op = rec.op
        if op.alpha_decay or op.inc_timer or op.cnp or op.inc_byte:
            state = apply_ops_float(state, op, params[prior.tc])
            diff = abs(expected.rc - state.rc)
            bound = 0.001 * state.rc + 1.0
            self.worst_excess = max(self.worst_excess, diff / bound)
            self.worst_lsb = max(self.worst_lsb, diff)
            self.worst_rel = max(self.worst_rel, diff / state.rc if state.rc else 0.0)
            if diff > bound:
                self.accuracy_fails += 1
        self.float_state[rec.qpn] = state
