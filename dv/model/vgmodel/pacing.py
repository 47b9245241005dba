"""Rate intervals, pacer departures, window rate, class arbitration and the timebase."""
from fractions import Fraction

IVL_BIAS = 40
MANT_MIN = 1 << 15
INTERVAL_BOUND = Fraction(1, 1 << 15)
BYTES_PER_NS_LSB = 256_000
TS_MOD = 1 << 48
QUANTUM = 4096
PROMPT_QUANTA = 2
NUM_TC = 8


# Rate to interval

def interval_exact(rate):
    """ns per byte at `rate` (LSB 31.25 kb/s); a rate of zero counts as one LSB."""
    return Fraction(BYTES_PER_NS_LSB, max(rate, 1))


def interval_value(mant, exp):
    return Fraction(mant * (1 << exp), 1 << IVL_BIAS)


def interval_error(rate, mant, exp):
    exact = interval_exact(rate)
    return abs(interval_value(mant, exp) - exact) / exact


def interval_ok(rate, mant, exp):
    return MANT_MIN <= mant < 2 * MANT_MIN and interval_error(rate, mant, exp) <= INTERVAL_BOUND


def interval_nearest(rate):
    """The representable interval nearest the exact quotient, as (mant, exp)."""
    exact = interval_exact(rate)
    k = exact.numerator.bit_length() - exact.denominator.bit_length()
    if exact < Fraction(2) ** k:
        k -= 1
    exp = k - 15 + IVL_BIAS
    mant = round(exact * Fraction(2) ** (IVL_BIAS - exp))
    if mant == 2 * MANT_MIN:
        mant, exp = MANT_MIN, exp + 1
    return mant, exp


# Pacer

def ts_later(a, b):
    """The later of two timestamps compared modulo 2^48 ns."""
    return a if (a - b) % TS_MOD < TS_MOD // 2 else b


def departure_floor(d, now, allowance_ns):
    return ts_later(d, (now - allowance_ns) % TS_MOD)


def next_departure(d, now, allowance_ns, length, ivl):
    """Departure after a grant of `length` bytes at `now`; exact, in ns (Fractions work)."""
    return (departure_floor(d, now, allowance_ns) + length * ivl) % TS_MOD


def activation_departure(d, now, allowance_ns):
    """Departure of a QP that becomes backlogged at `now`."""
    return departure_floor(d, now, allowance_ns)


# Departures with corrections in flight

UNITS_PER_NS = 1 << 40
TIMEBASE_FRACTION = 1 << 24

# A positive correction whose adj x I lies below this holds nothing back and is charged one
# grant late at the latest, I being the interval of the grant-gap rule
SMALL_POSITIVE_NS = 128
REFERENCE_MARGIN = 1 + Fraction(1, 1 << 15)


def reference_interval(rate):
    """I of the grant-gap rule in ns per byte: 256,000 / rate times (1 + 2^-15)."""
    return Fraction(BYTES_PER_NS_LSB, max(rate, 1)) * REFERENCE_MARGIN


class DepartureBound:
    """Lower bound of one QP's departure at each of its grants, for a QP whose interval does
    not change. Times are integers in 2^-40 ns and cycles count from the same edge as the
    timebase. The pacer computes d' = max(d, now - allowance) + L x ivl at every grant and
    d' = max(d, now - allowance) at an activation. Unrolled, d before a grant is the largest
    over every earlier computation j of floor_j + the steps from j on + the corrections
    that landed after j. A correction lands somewhere from the cycle after its report to
    `limit` cycles after it. A positive one never raises a term by landing early and a
    negative one never by landing late, so each is placed where the bound is lowest: a
    positive one is counted at a grant shown `limit` or more cycles after its report and
    joins only the terms it surely follows, and a negative one is counted at every grant
    shown after its report and joins every term it may follow. A positive one whose
    adj x `reference` lies below SMALL_POSITIVE_NS ns can be overtaken: it is charged at the
    latest in the departure that follows the first grant taken `limit` or more cycles after
    its report, so it is counted only from the grant after that one. The computation of a
    grant's departure is taken as anywhere from `early` cycles before the grant is shown to
    `late` cycles after it is taken, and now as the timebase `early` cycles before it is
    shown. `reference` is I of the grant-gap rule in ns per byte."""

    def __init__(self, tb_inc, mant, exp, allowance_ns, limit, early, late, reference):
        self.tb_inc = tb_inc
        self.reference = Fraction(reference)
        self.small = []
        self.ivl = mant << exp
        self.allowance = allowance_ns * UNITS_PER_NS
        self.limit = limit
        self.early = early
        self.late = late
        self.steps = 0
        self.merged = None
        self.terms = []
        self.positive = []
        self.negative = []
        self.negative_open = []
        self.active = False
        self.reported = 0
        self.counted = 0
        self.checked = 0

    def time(self, cycle):
        return cycle * self.tb_inc * (UNITS_PER_NS // TIMEBASE_FRACTION)

    def step(self, length):
        """L x ivl truncated to the departure's 16-bit fraction."""
        unit = UNITS_PER_NS >> 16
        return length * self.ivl // unit * unit

    def correction(self, adj):
        """adj x ivl, one fraction LSB on the low side of any rounding."""
        unit = UNITS_PER_NS >> 16
        return adj * self.ivl // unit * unit - unit

    def add_term(self, shown, taken):
        # The timebase is truncated to the same 16-bit fraction, one LSB below at most
        floor = self.time(shown - self.early) - self.allowance - (UNITS_PER_NS >> 16)
        base = floor - self.steps
        first = shown - self.early
        for cycle, amount in self.negative_open:
            if cycle + self.limit > first:
                base += amount
        self.terms.append([first, taken + self.late, base])

    def report(self, cycle, length, adj):
        if length == 0:
            self.active = False
        elif not self.active:
            self.active = True
            self.add_term(cycle, cycle)
        if adj:
            self.reported += 1
            if 0 < adj and adj * self.reference < SMALL_POSITIVE_NS:
                self.small.append([cycle, self.correction(adj), False])
            else:
                (self.positive if adj > 0 else self.negative).append(
                    (cycle, self.correction(adj)))

    def join_positive(self, cycle, amount):
        if self.merged is not None:
            self.merged += amount
        for term in self.terms:
            if cycle + 1 > term[1]:
                term[2] += amount
        self.counted += 1

    def grant(self, shown, taken, length):
        """The bound for a grant first shown at cycle `shown` and taken at `taken`, as
        (bound, margin) with times in 2^-40 ns, or None before any activation."""
        while self.negative and self.negative[0][0] < shown:
            cycle, amount = self.negative.pop(0)
            if self.merged is not None:
                self.merged += amount
            for term in self.terms:
                if cycle + self.limit > term[0]:
                    term[2] += amount
            self.negative_open.append((cycle, amount))
            self.counted += 1
        while self.positive and self.positive[0][0] + self.limit <= shown:
            self.join_positive(*self.positive.pop(0))

        # Small positive corrections whose last chance to be charged was an earlier grant
        for cycle, amount, charged in self.small:
            if charged:
                self.join_positive(cycle, amount)
        self.small = [entry for entry in self.small if not entry[2]]

        result = None
        bases = [term[2] for term in self.terms]
        if self.merged is not None:
            bases.append(self.merged)
        if bases:
            bound = self.steps + max(bases)
            result = (bound, self.time(shown) - bound)
            self.checked += 1

        self.add_term(shown, taken)
        self.steps += self.step(length)
        for entry in self.small:
            if taken >= entry[0] + self.limit:
                entry[2] = True

        # Terms that every later correction joins fold into one
        settled = min([shown] + [cycle for cycle, _ in self.positive] +
                      [cycle for cycle, _, _ in self.small])
        reach = min([shown] + [cycle for cycle, _ in self.negative]) + self.limit
        keep = []
        for term in self.terms:
            if term[1] <= settled and term[0] < reach:
                self.merged = term[2] if self.merged is None else max(self.merged, term[2])
            else:
                keep.append(term)
        self.terms = keep
        self.negative_open = [(c, a) for c, a in self.negative_open
                              if c + self.limit > shown - self.early]
        return result


# Window rate

def window_rate(grants):
    """Rate in LSB of grants [(time_ns, length), ...] in one window: the bytes of every
    grant but the last over the time from the first to the last. None below two grants."""
    if len(grants) < 2:
        return None
    span = grants[-1][0] - grants[0][0]
    if span <= 0:
        return None
    sent = sum(length for _, length in grants[:-1])
    return Fraction(sent) * BYTES_PER_NS_LSB / Fraction(span)


def window_rates(grants, window_ns=100_000, start=None, step=None):
    """(start, rate, grants) of each window over a QP's grants, sorted by time."""
    if not grants:
        return []
    step = step or window_ns
    t = grants[0][0] if start is None else start
    end = grants[-1][0]
    out = []
    first = 0
    while t <= end:
        while first < len(grants) and grants[first][0] < t:
            first += 1
        last = first
        while last < len(grants) and grants[last][0] < t + window_ns:
            last += 1
        rate = window_rate(grants[first:last])
        if rate is not None:
            out.append((t, rate, last - first))
        t += step
    return out


def rate_error(measured, rate):
    return abs(Fraction(measured) - rate) / rate


# Arbitration among data classes

class DeficitRoundRobin:
    """Each visit adds weight x 4,096 bytes to a class whose deficit is zero or negative; a
    class is served while its deficit is positive. A class without an eligible head loses a
    positive deficit and keeps a negative one, which the searches that pass it credit, never
    above zero. Paused classes with a head are passed over and keep their deficit, and a class
    still positive when it is visited again is served from what it has left. When no class is
    ready, the selected class stays selected with one visit's credit if it has no head. A
    prompt class is served ahead of the round while its deficit is above the prompt limit."""

    def __init__(self, weights=(1,) * NUM_TC):
        self.weights = list(weights)
        self.deficit = [0] * NUM_TC
        self.current = NUM_TC - 1
        self.last_prompt = NUM_TC - 1

    def pick(self, eligible, paused=(False,) * NUM_TC):
        for tc in range(NUM_TC):
            if not eligible[tc] and self.deficit[tc] > 0:
                self.deficit[tc] = 0
        ready = [bool(eligible[tc]) and not paused[tc] for tc in range(NUM_TC)]
        if not any(ready):
            # A selected class without a head is parked with one visit's credit
            if not eligible[self.current]:
                self.deficit[self.current] = self.weights[self.current] * QUANTUM
            return None
        if ready[self.current] and self.deficit[self.current] > 0:
            return self.current
        while True:
            self.current = (self.current + 1) % NUM_TC
            tc = self.current
            credit = self.weights[tc] * QUANTUM
            if ready[tc]:
                if self.deficit[tc] <= 0:
                    self.deficit[tc] += credit
                if self.deficit[tc] > 0:
                    return tc
            elif not eligible[tc] and self.deficit[tc] < 0:
                self.deficit[tc] = min(0, self.deficit[tc] + credit)

    def pick_prompt(self, prompt, eligible, paused=(False,) * NUM_TC):
        """The first class after that of the last prompt grant that is prompt, has a head, is
        not paused and has a deficit above its prompt limit, or None. Its grant is charged with
        charge() and leaves the selection as it was."""
        for step in range(1, NUM_TC + 1):
            tc = (self.last_prompt + step) % NUM_TC
            if (prompt[tc] and eligible[tc] and not paused[tc]
                    and self.deficit[tc] > -prompt_limit(self.weights[tc])):
                self.last_prompt = tc
                return tc
        return None

    def charge(self, tc, length):
        self.deficit[tc] -= length


def prompt_limit(weight):
    """Bytes of debt at which a prompt class stops getting prompt grants, two quanta."""
    return PROMPT_QUANTA * weight * QUANTUM


# Timebase

class Timebase:
    """48-bit ns with a 24-bit fraction, advanced by TB_INC (8.24) every cycle."""

    def __init__(self, tb_inc=50_381_707, ns=0):
        self.tb_inc = tb_inc
        self.value = (ns % TS_MOD) << 24

    def tick(self, cycles=1):
        self.value = (self.value + cycles * self.tb_inc) % (TS_MOD << 24)

    def load(self, ns):
        self.value = (ns % TS_MOD) << 24

    @property
    def ns(self):
        return self.value >> 24

    @property
    def now(self):
        return Fraction(self.value, 1 << 24)

    @property
    def now_us(self):
        return (self.ns // 1000) % (1 << 32)


# Measurement helpers for the top-level tests

def cycle_ns(tb_inc=50_381_707):
    """Exact ns per cycle for a timebase increment in 8.24 fixed point."""
    return Fraction(tb_inc, 1 << 24)


def sliding_window_rates(cycles, lengths, ns_per_cycle, window_ns=100_000, step_ns=10_000,
                         first=None, last=None):
    """Window rate of one QP over every window of `window_ns` that starts on a `step_ns` grid
    and lies inside [first, last] (cycles). cycles must be sorted. Returns
    [(start_cycle, rate, grants)], rate in LSB as a Fraction, windows with fewer than two
    grants left out. Prefix sums keep this linear in the number of grants."""
    if not cycles:
        return []
    first = cycles[0] if first is None else first
    last = cycles[-1] if last is None else last
    window = Fraction(window_ns) / ns_per_cycle
    step = Fraction(step_ns) / ns_per_cycle
    prefix = [0]
    for length in lengths:
        prefix.append(prefix[-1] + length)
    out = []
    lo = hi = 0
    start = Fraction(first)
    while start + window <= last:
        while lo < len(cycles) and cycles[lo] < start:
            lo += 1
        hi = max(hi, lo)
        while hi < len(cycles) and cycles[hi] < start + window:
            hi += 1
        if hi - lo >= 2 and cycles[hi - 1] > cycles[lo]:
            span = (cycles[hi - 1] - cycles[lo]) * ns_per_cycle
            sent = prefix[hi - 1] - prefix[lo]
            out.append((start, Fraction(sent) * BYTES_PER_NS_LSB / span, hi - lo))
        start += step
    return out


def every_window_rates(cycles, lengths, ns_per_cycle, window_ns=100_000, first=None, last=None):
    """Window rate of one QP over every placement of a `window_ns` window inside [first, last]
    (cycles). A placement is told apart only by the grants it holds, a run i..j with i the
    first grant at or after its start and j the last before its end, so each run that some
    placement holds is returned once as (start_cycle, rate, grants), where start_cycle is the
    latest start that holds it. cycles must be sorted; runs of fewer than two grants, or with
    no time between the first and the last, are left out."""
    if not cycles:
        return []
    first = cycles[0] if first is None else first
    last = cycles[-1] if last is None else last
    window = Fraction(window_ns) / ns_per_cycle
    latest_start = Fraction(last) - window
    prefix = [0]
    for length in lengths:
        prefix.append(prefix[-1] + length)
    n = len(cycles)
    out = []
    j_low = j_high = 0
    for i in range(n):
        # Starts that make grant i the first held: after grant i - 1, at or before grant i
        start_high = min(Fraction(cycles[i]), latest_start)
        if i > 0 and start_high <= cycles[i - 1]:
            continue
        if start_high < first:
            continue
        start_low = max(Fraction(first), Fraction(cycles[i - 1]) if i > 0 else Fraction(first))
        open_low = i > 0 and start_low == cycles[i - 1]

        # The last grant held ranges from that of the earliest start to that of the latest
        while j_low < n and (cycles[j_low] <= start_low + window if open_low
                             else cycles[j_low] < start_low + window):
            j_low += 1
        while j_high < n and cycles[j_high] < start_high + window:
            j_high += 1
        for j in range(max(j_low - 1, i + 1), j_high):
            if cycles[j] > cycles[i]:
                span = (cycles[j] - cycles[i]) * ns_per_cycle
                sent = prefix[j] - prefix[i]
                out.append((start_high, Fraction(sent) * BYTES_PER_NS_LSB / span, j - i + 1))
    return out


def jain_index(values):
    """Jain's fairness index (sum x)^2 / (n sum x^2); 1.0 when every share is equal."""
    values = [float(v) for v in values]
    square = sum(v * v for v in values)
    if not values or square == 0:
        return 0.0
    return sum(values) ** 2 / (len(values) * square)


def gbps(rate):
    """LSB of 31.25 kb/s to Gb/s."""
    return float(rate) * 31.25e3 / 1e9


def service_bound(c, weights, shortest, longest_c, showing=None, prompt=()):
    """Longest run of counted cycles class c can go without a grant (W_c of the service
    bound): r_c x S_c + (r_c + 1) x P_c. S_c sums ceil(q_j / l_j) + 1 over the other classes
    j showing a head, P_c sums ceil(2 x q_j / l_j) over the other classes in `prompt`, with
    q_j = weight_j x 4,096 and l_j class j's shortest len. r_c = ceil((L_c + D_c) / q_c), and
    D_c is taken as 2 x q_c when c itself is in `prompt`, the worst case for its last grant."""
    showing = range(NUM_TC) if showing is None else showing
    debt = prompt_limit(weights[c]) if c in prompt else 0
    rounds = -(-(longest_c + debt) // (weights[c] * QUANTUM))
    total = sum(-(-weights[j] * QUANTUM // shortest[j]) + 1 for j in showing if j != c)
    prompt_grants = sum(-(-prompt_limit(weights[j]) // shortest[j]) for j in prompt if j != c)
    return rounds * total + (rounds + 1) * prompt_grants


def share_slack(longest_c, weight, prompt=False):
    """Error allowed to a class's bytes over whole rounds (section Byte share bound): its
    longest len less one, and two quanta more when the class may be prompt."""
    return longest_c - 1 + (prompt_limit(weight) if prompt else 0)
