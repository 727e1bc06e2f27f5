"""Reference WFQ of one host link with exact fractions, and the fairness bound."""

from collections import deque
from fractions import Fraction
from itertools import combinations

QUANTUM = 2048
MAX_FRAME = 9216
G = QUANTUM + MAX_FRAME


def pair_bound(w_i, w_j):
    """Bound of self-clocked fair queuing, L_i/w_i + L_j/w_j, with L = G for every function."""
    return Fraction(G, w_i) + Fraction(G, w_j)


def turn_bytes(credit, lengths):
    """Bytes a turn sends from frames LENGTHS, in order, until its credit is spent."""
    sent = 0
    for length in lengths:
        if credit <= 0:
            break
        credit -= length
        sent += length
    return sent


def pair_spread(sequence, weight, f_i, f_j):
    """Largest |S_i/w_i - S_j/w_j| over every interval of SEQUENCE (func, bytes)."""
    d = Fraction(0)
    low = high = d
    for func, length in sequence:
        if func == f_i:
            d += Fraction(length, weight[f_i])
        elif func == f_j:
            d -= Fraction(length, weight[f_j])
        else:
            continue
        low = min(low, d)
        high = max(high, d)
    return high - low


def fairness_violations(sequence, weight, funcs):
    bad = []
    for f_i, f_j in combinations(sorted(funcs), 2):
        spread = pair_spread(sequence, weight, f_i, f_j)
        limit = pair_bound(weight[f_i], weight[f_j])
        if spread > limit:
            bad.append((f_i, f_j, float(spread), float(limit)))
    return bad


def worst_ratio(sequence, weight, funcs):
    """Largest spread over bound among the pairs, and that pair."""
    worst = (0.0, None)
    for f_i, f_j in combinations(sorted(funcs), 2):
        spread = pair_spread(sequence, weight, f_i, f_j)
        worst = max(worst, (float(spread / pair_bound(weight[f_i], weight[f_j])), (f_i, f_j)))
    return worst


class ReferenceWfq:
    """Finish-tag WFQ with a fixed 2,048-byte charge per decision and a byte credit.

    Every function in FRAMES is backlogged for the whole run with the frame lengths
    its generator yields. Tags are exact fractions, so this is the ideal scheduler
    that the hardware's quotient, remainder and residue approximate.
    """

    def __init__(self, weight, frames):
        self.weight = dict(weight)
        self.frames = {f: frames[f] for f in frames}
        self.head = {f: deque() for f in frames}
        self.tag = {f: Fraction(0) for f in frames}
        self.credit = {f: 0 for f in frames}
        self.vtime = Fraction(0)
        self.service = {f: 0 for f in frames}
        self.total = 0
        self.ptr = 0
        self.order = sorted(frames)

    def _next_frame(self, f):
        if not self.head[f]:
            self.head[f].append(next(self.frames[f]))
        return self.head[f][0]

    def finish(self, f):
        return self.tag[f] + Fraction(QUANTUM, self.weight[f])

    def decide(self):
        low = min(self.finish(f) for f in self.order)
        n = len(self.order)
        for step in range(n):
            f = self.order[(self.ptr + step) % n]
            if self.finish(f) == low:
                break
        self.ptr = (self.order.index(f) + 1) % n
        self.vtime = self.tag[f]
        self.tag[f] += Fraction(QUANTUM, self.weight[f])
        self.credit[f] += QUANTUM
        while self.credit[f] > 0:
            length = self._next_frame(f)
            self.head[f].popleft()
            self.credit[f] -= length
            self.service[f] += length
            self.total += length

    def run_to(self, total):
        while self.total < total:
            self.decide()
        return self.service


def dwrr_classes(class_weights, frames, count, bursts=None):
    """Classes of the first COUNT frames of one function alone on its host link, with every
    weighted class backlogged from FRAMES (class -> iterator of lengths). Each decision adds
    one quantum to the byte credit C. A visited class with a positive deficit D is granted
    min(C, D), and its frames come off both. The pointer moves when D is no longer positive
    and stays when C runs out first.

    A class of BURSTS (class -> iterator of frame lists) holds one burst at a time instead.
    When a visit runs it empty with allowance left, its deficit restarts from zero, the
    pointer moves on, and the next burst arrives before the next visit."""
    bursts = bursts or {}
    classes = sorted(set(frames) | set(bursts))
    head = {c: deque(next(bursts[c])) if c in bursts else deque() for c in classes}
    deficit = {c: 0 for c in classes}
    credit = 0
    ptr = 0
    order = []
    while len(order) < count:
        credit += QUANTUM
        while credit > 0 and len(order) < count:
            c = classes[ptr]
            if deficit[c] <= 0:
                deficit[c] += QUANTUM * class_weights[c]
            if deficit[c] <= 0:
                ptr = (ptr + 1) % len(classes)
                continue
            allowance = min(credit, deficit[c])
            while allowance > 0 and len(order) < count:
                if not head[c]:
                    if c in bursts:
                        break
                    head[c].append(next(frames[c]))
                length = head[c].popleft()
                allowance -= length
                credit -= length
                deficit[c] -= length
                order.append((c, length))
            ran_empty = c in bursts and not head[c] and allowance > 0
            if ran_empty:
                deficit[c] = 0
            if ran_empty or deficit[c] <= 0:
                ptr = (ptr + 1) % len(classes)
            if c in bursts and not head[c]:
                head[c].extend(next(bursts[c]))
    return order
