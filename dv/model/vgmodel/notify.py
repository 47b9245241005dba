"""Notification point: the N window, pending marks, the CNP queue and the rate cap."""
from collections import deque

NP_TS_MOD = 1 << 30


class NotificationPoint:
    """CE marks in, CNP requests out. Times are the timebase's whole ns. A last-CNP time
    is taken as expired once the full time since it reaches n_ns, which is what the
    background scrub guarantees across the 2^30 ns wrap."""

    def __init__(self, num_qp=8192, queue_depth=64):
        self.num_qp = num_qp
        self.queue_depth = queue_depth
        self.last = {}
        self.pending = set()
        self.queue = deque()
        self.ce_marked = [0] * 8
        self.ce_ignored = [0] * 8
        self.cnp_dropped = [0] * 8
        self.cnp_sent = 0
        self.bad_qpn = 0
        self.not_created = 0
        self.queue_full = False

    def mark(self, qpn, tc, now_ns, created, params):
        """A CE-marked data packet of class tc for QP qpn. Returns the outcome."""
        if qpn >= self.num_qp:
            self.bad_qpn += 1
            return "bad_qpn"
        self.ce_marked[tc] += 1
        if not created:
            self.not_created += 1
            return "not_created"
        prm = params[tc]
        if not prm.np_en or prm.mode != 0:
            self.ce_ignored[tc] += 1
            return "ignored"
        if qpn in self.pending:
            return "pending"
        if qpn in self.last and now_ns - self.last[qpn] < prm.n_ns:
            return "window"
        if len(self.queue) >= self.queue_depth:
            self.cnp_dropped[tc] += 1
            self.queue_full = True
            return "dropped"
        self.queue.append(qpn)
        self.pending.add(qpn)
        return "queued"

    def head(self):
        return self.queue[0] if self.queue else None

    def accept(self, now_ns):
        """The head request is accepted at the port at now_ns."""
        qpn = self.queue.popleft()
        self.pending.discard(qpn)
        self.last[qpn] = now_ns
        self.cnp_sent += 1
        return qpn


def spacing_violations(accepted, n_ns_of):
    """Pairs of requests for one QP accepted less than N apart.
    accepted: [(time_ns, qpn), ...] in time order; n_ns_of(qpn) gives the window."""
    last = {}
    bad = []
    for t, qpn in accepted:
        if qpn in last and t - last[qpn] < n_ns_of(qpn):
            bad.append((qpn, last[qpn], t))
        last[qpn] = t
    return bad


class CnpRateCap:
    """Global token bucket: one token per `interval` cycles up to `burst`; interval 0
    means no cap. The bucket starts full."""

    def __init__(self, interval, burst):
        self.interval = interval
        self.burst = burst
        self.tokens = burst
        self.count = 0

    def tick(self):
        if self.interval == 0:
            return
        self.count += 1
        if self.count >= self.interval:
            self.count = 0
            self.tokens = min(self.tokens + 1, self.burst)

    def allowed(self):
        return self.interval == 0 or self.tokens > 0

    def take(self):
        if self.interval:
            self.tokens -= 1
