"""Receive host scheduler: WFQ among a host's functions with exact virtual time."""

from collections import deque
from fractions import Fraction

FIXED_CHARGE = 2048  # bytes charged to a tag per decision


class HostWfq:
    """One host link. Frames are pushed per queue, and decide() returns the frames one
    decision sends."""

    def __init__(self, build, host, weight, class_strict=None, class_weight=None):
        self.b = build
        self.host = host
        self.funcs = build.funcs_of(host)
        self.weight = weight
        self.class_strict = class_strict or [False] * build.classes
        self.class_weight = class_weight or [1] * build.classes
        self.queues = {(f, c): deque() for f in self.funcs for c in range(build.classes)}
        self.desc = {f: None for f in self.funcs}  # None means unlimited
        self.enabled = {f: True for f in self.funcs}
        self.tag = {f: Fraction(0) for f in self.funcs}
        self.credit = {f: 0 for f in self.funcs}
        self.deficit = {(f, c): 0 for f in self.funcs for c in range(build.classes)}
        self.rr_class = {f: 0 for f in self.funcs}
        self.vtime = Fraction(0)
        self.pointer = 0
        self.decisions = 0

    def push(self, func, tclass, fid, length):
        if not self._backlogged(func):
            self.tag[func] = max(self.tag[func], self.vtime)
        self.queues[(func, tclass)].append((fid, length))

    def _backlogged(self, f):
        return any(self.queues[(f, c)] for c in range(self.b.classes))

    def eligible(self, f):
        return self.enabled[f] and self._backlogged(f) and self.desc[f] != 0

    def _select(self):
        best = None
        best_key = None
        n = len(self.funcs)
        for k in range(n):
            local = (self.pointer + k) % n
            f = self.funcs[local]
            if not self.eligible(f):
                continue
            key = max(self.tag[f] - self.vtime, Fraction(0))
            if best is None or key < best_key:
                best, best_key = local, key
        return best

    def decide(self):
        local = self._select()
        if local is None:
            return None
        f = self.funcs[local]
        self.pointer = (local + 1) % len(self.funcs)
        self.vtime = max(self.vtime, self.tag[f])
        self.tag[f] += Fraction(FIXED_CHARGE, self.weight[f])
        self.credit[f] += FIXED_CHARGE
        self.decisions += 1
        sent = self._serve(f)
        if self.credit[f] > 0 and (not self._backlogged(f) or self.desc[f] == 0):
            self.credit[f] = 0
        return sent

    def _take(self, f, c, sent):
        fid, length = self.queues[(f, c)].popleft()
        self.credit[f] -= length
        if self.desc[f] is not None:
            self.desc[f] -= 1
        sent.append((f, c, fid, length))

    def _serve(self, f):
        sent = []
        classes = range(self.b.classes)
        for c in sorted((c for c in classes if self.class_strict[c]), reverse=True):
            while self.credit[f] > 0 and self.queues[(f, c)] and self.desc[f] != 0:
                self._take(f, c, sent)
        weighted = [c for c in classes if not self.class_strict[c]]
        while self.credit[f] > 0 and self.desc[f] != 0:
            backlogged = [c for c in weighted if self.queues[(f, c)]]
            if not backlogged:
                break
            start = self.rr_class[f] % len(weighted)
            for step in range(len(weighted)):
                c = weighted[(start + step) % len(weighted)]
                if self.queues[(f, c)]:
                    self.rr_class[f] = (start + step) % len(weighted)
                    break
                self.deficit[(f, c)] = 0
            key = (f, c)
            q = self.queues[key]
            quantum = FIXED_CHARGE * self.class_weight[c]
            if self.deficit[key] <= 0:
                self.deficit[key] += quantum
            if self.deficit[key] <= 0:
                if len(backlogged) > 1:
                    self.rr_class[f] += 1
                    continue
                self.deficit[key] = quantum
            allowance = min(self.credit[f], self.deficit[key])
            while q and allowance > 0 and self.desc[f] != 0:
                length = q[0][1]
                allowance -= length
                self.deficit[key] -= length
                self._take(f, c, sent)
            if not q:
                self.deficit[key] = 0
                self.rr_class[f] += 1
            elif self.deficit[key] <= 0:
                self.rr_class[f] += 1
        return sent

    def run(self, limit=None):
        """Decide until nothing is eligible. Returns the frames in send order."""
        order = []
        while limit is None or self.decisions < limit:
            sent = self.decide()
            if sent is None:
                break
            order.extend(sent)
        return order


class TurnsAhead:
    """One host link whose decisions run ahead of service, for one class per function.
    decide() adds a turn, serve() sends the next frame of the oldest turn. With WITHDRAW,
    a function that becomes backlogged starts at the service virtual time and takes back
    every turn above its start tag that has sent no frame, refunding its charge and
    quantum."""

    def __init__(self, weight, withdraw=True):
        self.weight = dict(weight)
        self.withdraw = withdraw
        self.queue = {f: deque() for f in weight}
        self.tag = {f: Fraction(0) for f in weight}
        self.credit = {f: 0 for f in weight}
        self.vtime = Fraction(0)  # start tag of the latest decision
        self.turns = deque()  # decided and not finished, oldest first
        self.order = list(weight)
        self.pointer = 0
        self.sent = []  # (func, bytes, fid)
        self.withdrawn = 0

    # SERVICE VIRTUAL TIME
    def service_vtime(self):
        return self.turns[0]["start"] if self.turns else self.vtime

    def idle_sweep(self):
        """Raise the tag of every function with nothing queued."""
        floor = self.service_vtime() if self.withdraw else self.vtime
        for f, q in self.queue.items():
            if not q:
                self.tag[f] = max(self.tag[f], floor)

    def push(self, func, fid, length):
        if not self.queue[func]:
            self._join(func)
        self.queue[func].append((fid, length))

    def _join(self, func):
        if not self.withdraw:
            self.tag[func] = max(self.tag[func], self.vtime)
            return
        start = max(self.tag[func], self.service_vtime())
        self.tag[func] = start
        named = [t for t in self.turns if t["start"] > start and not t["frames"]]
        for turn in reversed(named):
            f = turn["func"]
            self.tag[f] = turn["tag_before"]
            self.credit[f] -= 2048
            self.turns.remove(turn)
            self.withdrawn += 1
        if named:
            self.vtime = max((t["start"] for t in self.turns), default=self.service_vtime())

    # DECISIONS
    def decide(self):
        best = None
        best_key = None
        count = len(self.order)
        for k in range(count):
            f = self.order[(self.pointer + k) % count]
            if not self.queue[f]:
                continue
            key = max(self.tag[f] - self.vtime, Fraction(0))
            if best is None or key < best_key:
                best, best_key = f, key
        if best is None:
            return None
        self.pointer = (self.order.index(best) + 1) % count
        start = max(self.vtime, self.tag[best])
        self.turns.append({"func": best, "start": start, "tag_before": self.tag[best],
                           "frames": 0})
        self.vtime = start
        self.tag[best] = start + Fraction(2048, self.weight[best])
        self.credit[best] += 2048
        return best

    # SERVICE
    def serve(self):
        """Send the next frame of the oldest turn, ending turns that can send nothing.
        Returns the frame, or None when no turn has one."""
        while self.turns:
            turn = self.turns[0]
            f = turn["func"]
            if self.credit[f] > 0 and self.queue[f]:
                fid, length = self.queue[f].popleft()
                self.credit[f] -= length
                turn["frames"] += 1
                self.sent.append((f, length, fid))
                if not self.queue[f] and self.credit[f] > 0:
                    self.credit[f] = 0
                return (f, length, fid)
            self.turns.popleft()
        return None
