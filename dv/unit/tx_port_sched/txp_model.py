"""Port scheduler and token bucket rules from the interface specification."""

from fractions import Fraction
from itertools import combinations

QUANTUM = 2048
MAX_FRAME = 9216
G = QUANTUM + MAX_FRAME  # most bytes one decision sends: its quantum and one frame past it
TAG_FRAC = 4
PAUSE_LIMIT = 2 * MAX_FRAME  # bytes of a class that may still start after pause

# A 100 Gb/s port at 360 MHz, with preamble and inter-frame gap per frame
LINK_BYTES_PER_CYCLE = Fraction(100_000_000_000, 8 * 360_000_000)
WIRE_OVERHEAD = 20

TOKEN_BITS = 18
TOKEN_MIN = -(1 << (TOKEN_BITS - 1))


def charge_units(weight):
    """Quotient and remainder of the fixed charge 2048 / w in units of 2^-4."""
    return divmod(QUANTUM << TAG_FRAC, weight or 1)


def pair_bound(w_i, w_j, g=G):
    """Bound L_i/w_i + L_j/w_j of self-clocked fair queuing, with L = G for both."""
    return Fraction(g, w_i) + Fraction(g, w_j)


class FinishTagWfq:
    """WFQ among the functions of one class on a port, selecting on finish tags.

    Tags and virtual time are exact fractions of a byte. A function that becomes
    eligible starts at max(T, V). A start tag is taken within one charge of V, at
    the weight in force, which matters only after a weight change or for a tag that
    V left behind. The candidate whose next decision finishes first, start + 2048 / w,
    wins, and ties go to the first function at or after the pointer, which then moves
    past the winner. The winner's tag grows by the charge from its start, and V takes
    the larger of V and that start.
    """

    def __init__(self, weights):
        self.weights = list(weights)
        self.tag = [Fraction(0)] * len(weights)
        self.vtime = Fraction(0)
        self.pointer = 0

    def charge(self, func):
        return Fraction(QUANTUM, self.weights[func] or 1)

    def join(self, func):
        self.tag[func] = max(self.tag[func], self.vtime)

    def start(self, func):
        charge = self.charge(func)
        return min(max(self.tag[func], self.vtime - charge), self.vtime + charge)

    def finish(self, func):
        return self.start(func) + self.charge(func)

    def decide(self, candidates):
        count = len(self.weights)
        best = min(candidates, key=lambda f: (self.finish(f), (f - self.pointer) % count))
        start = self.start(best)
        self.vtime = max(self.vtime, start)
        self.tag[best] = start + self.charge(best)
        self.pointer = (best + 1) % count
        return best


def pair_spread(sequence, weight, a, b):
    """Largest |S_a/w_a - S_b/w_b| over every interval of SEQUENCE (key, bytes)."""
    d = Fraction(0)
    low = high = d
    for key, length in sequence:
        if key == a:
            d += Fraction(length, weight[a])
        elif key == b:
            d -= Fraction(length, weight[b])
        else:
            continue
        low = min(low, d)
        high = max(high, d)
    return high - low


def worst_pair(sequence, weight, keys, g=G):
    """Largest spread over bound among the pairs, its pair, and the pairs over the bound."""
    worst = (0.0, None)
    over = []
    for a, b in combinations(sorted(keys), 2):
        spread = pair_spread(sequence, weight, a, b)
        limit = pair_bound(weight[a], weight[b], g)
        worst = max(worst, (float(spread / limit), (a, b)))
        if spread > limit:
            over.append((a, b, float(spread), float(limit)))
    return worst, over


class TokenModel:
    """Token bucket and unsent bytes of each function.

    Within one cycle the refill is applied first, then the dequeue's debit, and
    a fetch counts before a dequeue or drop of the same cycle. A
    bucket with rate zero is held empty and never limits. A function in FLR has
    no tokens. Unsent bytes grow at a fetch and shrink at a dequeue or a drop.
    """

    def __init__(self, functions):
        self.tokens = [0] * functions
        self.unsent = [0] * functions

    def cycle(self, rate, burst, flr, refill=None, deq=None, fetch=None, drop=None):
        """Apply one cycle of events: refill func, (func, len, discard), (func, len) x 2."""
        touched = set()
        if refill is not None:
            f = refill
            touched.add(f)
            if not flr[f]:
                self.tokens[f] = 0 if rate[f] == 0 else min(self.tokens[f] + rate[f], burst[f])
        if fetch is not None:
            f, length = fetch
            touched.add(f)
            self.unsent[f] += length
        if deq is not None:
            f, length, discard = deq
            touched.add(f)
            if not discard and rate[f] != 0 and not flr[f]:
                self.tokens[f] = max(TOKEN_MIN, self.tokens[f] - length)
            self.unsent[f] -= length
        if drop is not None:
            f, length = drop
            touched.add(f)
            self.unsent[f] -= length
        for f in range(len(flr)):
            if flr[f]:
                self.tokens[f] = 0
        assert all(u >= 0 for u in self.unsent), "more bytes left than were fetched"
        return touched

    def send_ok(self, f, rate):
        return rate[f] == 0 or self.tokens[f] >= 0

    def send_full(self, f, rate):
        return rate[f] == 0 or self.tokens[f] >= QUANTUM

    def fetch_ok(self, f, rate):
        return rate[f] == 0 or self.tokens[f] - self.unsent[f] >= 0


def refill_limit(rate, period, cycles):
    """Most bytes a limited function may send in CYCLES from an empty bucket: the
    refills, and one frame sent while its tokens were not negative."""
    return rate * (cycles // period + 1) + MAX_FRAME
