"""Fairness bound of the receive host scheduler, evaluated on a send sequence."""

from fractions import Fraction
from itertools import combinations

FIXED_CHARGE = 2048
MAX_FRAME = 9216
GRANULE = FIXED_CHARGE + MAX_FRAME  # G


def bound(w_i, w_j, granule=GRANULE):
    """The bound of self-clocked fair queuing, L_i/w_i + L_j/w_j, where a turn of either
    function sends at most L = G bytes, in exact fractions."""
    return Fraction(granule, w_i) + Fraction(granule, w_j)


def backlogged_prefix(sequence, funcs, last_fid):
    """Cut SEQUENCE of (func, bytes, fid) after the first frame that empties any of FUNCS.
    last_fid maps a function to the fid of its last queued frame."""
    out = []
    for entry in sequence:
        out.append(entry)
        if entry[0] in funcs and entry[2] == last_fid[entry[0]]:
            break
    return out


def pair_spread(sequence, weight, f_i, f_j):
    """Largest |S_i/w_i - S_j/w_j| over every interval bounded by frame ends."""
    d = Fraction(0)
    low = high = d
    for func, length, *_ in sequence:
        if func == f_i:
            d += Fraction(length, weight[f_i])
        elif func == f_j:
            d -= Fraction(length, weight[f_j])
        else:
            continue
        low = min(low, d)
        high = max(high, d)
    return high - low


def violations(sequence, weight, funcs, granule=GRANULE):
    """Every pair of FUNCS whose spread exceeds the bound, as (f_i, f_j, spread, bound)."""
    bad = []
    for f_i, f_j in combinations(sorted(funcs), 2):
        spread = pair_spread(sequence, weight, f_i, f_j)
        limit = bound(weight[f_i], weight[f_j], granule)
        if spread > limit:
            bad.append((f_i, f_j, spread, limit))
    return bad


def worst_ratio(sequence, weight, funcs, granule=GRANULE):
    """Largest spread over bound among the pairs, for the report."""
    worst = Fraction(0)
    for f_i, f_j in combinations(sorted(funcs), 2):
        spread = pair_spread(sequence, weight, f_i, f_j)
        worst = max(worst, spread / bound(weight[f_i], weight[f_j], granule))
    return worst


def sure_backlog(deliveries, taken, funcs, slots, margin):
    """Per function of FUNCS, whether it was surely backlogged when each delivery of one
    host link was dequeued. DELIVERIES is the link's sequence of (end cycle, func, bytes,
    fid), and TAKEN maps a fid to the cycle the ingress took its last beat. Delivery k was
    dequeued no earlier than the end of delivery k - SLOTS, because the host's output holds
    SLOTS frames. A function is therefore backlogged at k if one of its frames delivered
    after k was taken more than MARGIN cycles before that end."""
    count = len(deliveries)
    later = {f: [None] * count for f in funcs}
    best = {f: None for f in funcs}
    for k in range(count - 1, -1, -1):
        for f in funcs:
            later[f][k] = best[f]
        _, func, _, fid = deliveries[k]
        if func in best:
            when = taken[fid]
            best[func] = when if best[func] is None else min(best[func], when)
    out = {}
    for f in funcs:
        flags = []
        for k in range(count):
            first = later[f][k]
            flags.append(k >= slots and first is not None
                         and first + margin <= deliveries[k - slots][0])
        out[f] = flags
    return out


def backlogged_windows(deliveries, flags, f_i, f_j):
    """Runs of consecutive deliveries, as (first, last) indices, in which both functions
    were surely backlogged."""
    runs = []
    start = None
    for k in range(len(deliveries)):
        both = flags[f_i][k] and flags[f_j][k]
        if both and start is None:
            start = k
        elif not both and start is not None:
            runs.append((start, k - 1))
            start = None
    if start is not None:
        runs.append((start, len(deliveries) - 1))
    return runs


def window_check(deliveries, flags, weight, funcs, granule=GRANULE):
    """Every pair of FUNCS over every window in which both were backlogged. Returns the
    violations as (f_i, f_j, spread, bound, first index), the worst spread over bound, and
    the number of deliveries checked per pair."""
    bad = []
    worst = Fraction(0)
    checked = {}
    for f_i, f_j in combinations(sorted(funcs), 2):
        limit = bound(weight[f_i], weight[f_j], granule)
        checked[(f_i, f_j)] = 0
        for first, last in backlogged_windows(deliveries, flags, f_i, f_j):
            part = [(f, n) for _, f, n, _ in deliveries[first:last + 1]]
            checked[(f_i, f_j)] += len(part)
            spread = pair_spread(part, weight, f_i, f_j)
            worst = max(worst, spread / limit)
            if spread > limit:
                bad.append((f_i, f_j, spread, limit, first))
    return bad, worst, checked


def turns_allowed(w_i, w_j, granule=GRANULE):
    """Turns of function i that may stay decided ahead, after the one in service, when j
    joins: the k-th is kept while (2,048k - 1) w_j <= G w_i."""
    k = 0
    while (FIXED_CHARGE * (k + 1) - 1) * w_j <= granule * w_i:
        k += 1
    return k
