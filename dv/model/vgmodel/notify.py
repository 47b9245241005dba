"""Notification point: the N window, pending marks, the CNP queue and the rate cap."""
from collections import deque
from fractions import Fraction

NP_TS_MOD = 1 << 30


class NotificationPoint:
    """CE marks in, CNP requests out. Times are the timebase's whole ns. A last-CNP time
    is taken as expired once the full time since it reaches n_ns, which is what the
    background scrub guarantees across the 2^30 ns wrap. CE_MARKED counts created QPs only."""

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
        if not created:
            self.not_created += 1
            return "not_created"
        self.ce_marked[tc] += 1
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


class PortReplay:
    """Replays CE marks seen at rx_i and CNP requests accepted at cnp_o against the N rule.

    Cycles are converted to ns exactly, so a mark less than one ns from the N boundary is
    reported as a problem of the stimulus. A maybe older than stale_cycles when its QP is
    marked again was dropped, because the queue would have delivered it by then. A request
    leaves the hardware queue when it is presented, which can be a while before the builder
    takes it, so once the model queue nears its depth every mark is a maybe, and the depth
    is checked afterwards from the requests that were accepted (max_occupancy). The queue can hold a few more or fewer entries
    than its depth in the hardware (the presented request and the decision pipeline), so a
    mark that finds the model queue within that band is kept as a maybe, and the accepted
    requests decide whether it was queued or dropped.
    """

    def __init__(self, n_ns_of, depth, ns_per_cycle, band=3, stale_cycles=None):
        self.n_ns_of = n_ns_of
        self.depth = depth
        self.ns_per_cycle = Fraction(ns_per_cycle)
        self.low = depth - band
        self.stale_cycles = stale_cycles
        self.spans = []
        self.queue = deque()
        self.last = {}
        self.problems = []
        self.dropped = {}
        self.outcomes = {}
        self.accepted = []

    def _count(self, what):
        self.outcomes[what] = self.outcomes.get(what, 0) + 1

    def _drop(self, tc):
        self.dropped[tc] = self.dropped.get(tc, 0) + 1
        self._count("dropped")

    def mark(self, cycle, qpn, tc):
        if self.stale_cycles is not None:
            for entry in [e for e in self.queue if e[0] == qpn and e[2]]:
                if cycle - entry[3] > self.stale_cycles:
                    self.queue.remove(entry)
                    self._drop(entry[1])
        entries = [e for e in self.queue if e[0] == qpn]
        if any(not e[2] for e in entries):
            self._count("pending")
            return
        if entries:
            self.problems.append(f"cycle {cycle}: mark for QP {qpn} while its request may "
                                 "have been dropped")
            return
        if qpn in self.last:
            since = (cycle - self.last[qpn]) * self.ns_per_cycle
            n_ns = self.n_ns_of(qpn)
            if since < n_ns - 1:
                self._count("window")
                return
            if since < n_ns + 1:
                self.problems.append(f"cycle {cycle}: mark for QP {qpn} {float(since):.1f} ns "
                                     f"after its last CNP, within 1 ns of N")
                return
        if len(self.queue) < self.low:
            self.queue.append([qpn, tc, False, cycle])
            self._count("queued")
        else:
            self.queue.append([qpn, tc, True, cycle])

    def accept(self, cycle, qpn):
        while self.queue and self.queue[0][2] and self.queue[0][0] != qpn:
            self._drop(self.queue.popleft()[1])
        if not self.queue:
            self.problems.append(f"cycle {cycle}: CNP request for QP {qpn} that no mark asked for")
            return
        head = self.queue.popleft()
        if head[0] != qpn:
            self.problems.append(f"cycle {cycle}: CNP request for QP {qpn}, expected QP {head[0]}")
            return
        if head[2]:
            self._count("queued")
        self.spans.append((head[3], cycle))
        self.last[qpn] = cycle
        self.accepted.append((cycle, qpn))

    def run(self, marks, accepts):
        """marks: [(cycle, qpn, tc)], accepts: [(cycle, qpn)]. A request accepted in a mark's
        own cycle counts as pending for that mark, so marks go first within a cycle."""
        events = [(c, 0, q, tc) for c, q, tc in marks] + [(c, 1, q, 0) for c, q in accepts]
        events.sort(key=lambda e: (e[0], e[1]))
        for cycle, kind, qpn, tc in events:
            if kind == 0:
                self.mark(cycle, qpn, tc)
            else:
                self.accept(cycle, qpn)
        while self.queue and self.queue[0][2]:
            self._drop(self.queue.popleft()[1])
        for qpn, _, maybe, _ in self.queue:
            if not maybe:
                self.problems.append(f"request for QP {qpn} queued and never accepted")
        return self.problems

    def max_occupancy(self):
        """Most requests queued or presented at once, from marks to acceptance."""
        steps = sorted([(start, 1) for start, _ in self.spans] +
                       [(end, -1) for _, end in self.spans])
        level = peak = 0
        for _, step in steps:
            level += step
            peak = max(peak, level)
        return peak
