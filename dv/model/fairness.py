"""Fairness bound of the receive host scheduler, evaluated on a send sequence."""

from fractions import Fraction
from itertools import combinations

FIXED_CHARGE = 2048
MAX_FRAME = 9216
GRANULE = FIXED_CHARGE + MAX_FRAME  # G


def bound(w_i, w_j, granule=GRANULE):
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
