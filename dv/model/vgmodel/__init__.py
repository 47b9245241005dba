"""verdigris-cc transaction-level reference model."""
from .fields import CLASS_PARAM, IVL, IVL_UPD, RATE_UPD, RP_CTX, RP_OP, RPALU_IN, RPALU_OUT, \
    RU_OPS, TRACE, Layout
from .notify import CnpRateCap, NotificationPoint, spacing_violations
from .pacing import (DeficitRoundRobin, Timebase, activation_departure, interval_error,
                     interval_exact, interval_nearest, interval_ok, interval_value,
                     next_departure, rate_error, service_bound, share_slack, window_rate,
                     window_rates, prompt_limit, PROMPT_QUANTA)
from .rp import (ALPHA_ONE, EPOCH_MOD, RATE_400G, ByteCounter, ClassParam, Context, FloatState, Op,
                 ReactionPoint, apply_cnp, apply_ops, apply_ops_float, apply_timer, cut,
                 deadline_at, decay, due_ops, increase, nearer_deadline, passed, reset_params,
                 within_accuracy)
from .trace import TraceChecker, TraceRecord, parse_trace_line, read_trace
