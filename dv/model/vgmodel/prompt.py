"""Deficit round robin with prompt grants and kept debts, one grant per cycle."""
from .pacing import QUANTUM, prompt_limit


class PromptArbiter:
    """Grant-level model of section Arbitration with prompt grants. Each class is either
    backlogged (a head in every cycle) or holds one paced QP, which shows a head from its due
    cycle until its grant and makes its class prompt while it does. Prompt grants stop at a
    debt of two quanta of the class. Fill-ins and the registered inputs are left out, so a
    decision and its grant fall in the same cycle. With forgive set, a class with no head loses
    a negative deficit as well, which the specification forbids."""

    def __init__(self, weights, forgive=False):
        self.weights = list(weights)
        self.count = len(weights)
        self.deficit = [0] * self.count
        self.selected = self.count - 1
        self.last_prompt = self.count - 1
        self.forgive = forgive

    def _order(self, after):
        return [(after + 1 + i) % self.count for i in range(self.count)]

    def _credit(self, tc, has_head):
        if self.deficit[tc] <= 0:
            self.deficit[tc] += self.weights[tc] * QUANTUM
            if not has_head:
                self.deficit[tc] = min(self.deficit[tc], 0)

    def step(self, heads, prompt):
        """heads[c] is the length of class c's head or 0; prompt[c] says the class holds a QP
        that waited for its departure. Returns the class granted, or None."""
        for tc in range(self.count):
            if not heads[tc] and (self.deficit[tc] > 0 or self.forgive):
                self.deficit[tc] = 0

        for tc in self._order(self.last_prompt):
            if prompt[tc] and heads[tc] and self.deficit[tc] > -prompt_limit(self.weights[tc]):
                self.deficit[tc] -= heads[tc]
                self.last_prompt = tc
                return tc

        if not any(heads):
            return None
        current = self.selected
        if not (heads[current] and self.deficit[current] > 0):
            # Visits in order after the selected class, which comes last, until a class with a
            # head is positive. Each pass of the loop is one round.
            while True:
                found = None
                for tc in self._order(self.selected):
                    self._credit(tc, bool(heads[tc]))
                    if heads[tc] and self.deficit[tc] > 0:
                        found = tc
                        break
                if found is not None:
                    current = found
                    break
            self.selected = current
        self.deficit[current] -= heads[current]
        return current


def run_paced_beside_backlogged(weights, paced_tc, paced_len, period, busy_len, cycles,
                                forgive=False):
    """One paced QP in class paced_tc, due `period` cycles after each of its grants, beside
    backlogged classes with busy_len packets. Returns the granted (class, len) per cycle."""
    arb = PromptArbiter(weights, forgive)
    due = 0
    grants = []
    for cycle in range(cycles):
        heads = [busy_len] * len(weights)
        heads[paced_tc] = paced_len if cycle >= due else 0
        prompt = [False] * len(weights)
        prompt[paced_tc] = cycle >= due
        tc = arb.step(heads, prompt)
        if tc is None:
            continue
        grants.append((tc, heads[tc]))
        if tc == paced_tc:
            due = cycle + period
    return grants


def visit_starts(grants, lead, skipped):
    """Indexes of the grants that open a visit of class lead, with the grants of the classes
    in skipped left out of the search, as the debt test finds them at the ports."""
    starts = []
    previous = None
    for i, (tc, _) in enumerate(grants):
        if tc in skipped:
            continue
        if tc == lead and previous is not None and previous != lead:
            starts.append(i)
        previous = tc
    return starts


def span_errors(grants, starts, tc, quantum):
    """Worst error of the bytes of class tc against R x quantum over every span of whole
    rounds, as (low, high)."""
    low = high = 0
    low_seen = high_seen = 0
    total = 0
    k = 1
    for i in range(starts[0], starts[-1]):
        if grants[i][0] == tc:
            total += grants[i][1]
        if i + 1 == starts[k]:
            error = total - k * quantum
            low = min(low, error - high_seen)
            high = max(high, error - low_seen)
            low_seen = min(low_seen, error)
            high_seen = max(high_seen, error)
            k += 1
    return low, high
