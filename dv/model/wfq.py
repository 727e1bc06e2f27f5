"""Receive host scheduler: WFQ among a host's functions with exact virtual time."""

from collections import deque
from fractions import Fraction

FIXED_CHARGE = 2048  # bytes charged to a tag per decision


class HostWfq:
    """One host link. Frames are pushed per queue, and decide() returns the frames one
    decision sends. The selection key is the finish tag of each function's next turn."""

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
            key = max(self.tag[f] + self.charge(f) - self.vtime, Fraction(0))
            if best is None or key < best_key:
                best, best_key = local, key
        return best

    def charge(self, f):
        return Fraction(FIXED_CHARGE, self.weight[f])

    def decide(self):
        local = self._select()
        if local is None:
            return None
        f = self.funcs[local]
        self.pointer = (local + 1) % len(self.funcs)
        self.vtime = max(self.vtime, self.tag[f])
        self.tag[f] += self.charge(f)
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
    decide() adds a turn and serve() sends the next frame of the oldest turn.

    The selection key is the finish tag of each function's next turn. A function that
    becomes backlogged joins at start tag max(T, Vs), where Vs is the start tag of the
    oldest unfinished turn, and every decided turn whose finish tag is above the joiner's is
    named. A named turn that has sent a frame is kept and goes on as if never named. The
    others are withdrawn and refunded, unless an FLR of their function marked them, in which
    case nothing is given back. A turn that ends with no frame keeps its charge.

    Options give the rules that the bound needs besides these. With SERVICE "finish", Vs is
    the finish tag of the oldest unfinished turn, as the virtual time of self-clocked fair
    queuing is, instead of its start tag. With EMPTY_REFUND, a turn that ends with no frame
    because its function had nothing queued gives its charge back. With KEY "start",
    selection is on start tags and a joiner names the turns whose start tag is above its
    own, or equal with a larger finish tag, which is the rule the finish tags replace. With
    WITHDRAW false nothing is named and joiners start at V."""

    def __init__(self, weight, withdraw=True, key="finish", service="start",
                 empty_refund=False):
        self.weight = dict(weight)
        self.withdraw = withdraw
        self.key = key
        self.service = service
        self.empty_refund = empty_refund
        self.last_finish = Fraction(0)
        self.queue = {f: deque() for f in weight}
        self.tag = {f: Fraction(0) for f in weight}
        self.credit = {f: 0 for f in weight}
        self.vtime = Fraction(0)  # start tag of the latest decision
        self.turns = deque()  # decided and not finished, oldest first
        self.order = list(weight)
        self.pointer = 0
        self.sent = []  # (func, bytes, fid)
        self.withdrawn = 0
        self.kept = 0
        self.hold_dones = False
        self.pending = []  # named turns whose dones have not come back

    def charge(self, f):
        return Fraction(2048, self.weight[f])

    # SERVICE VIRTUAL TIME
    def service_vtime(self):
        if self.service == "finish":
            return self.turns[0]["finish"] if self.turns else self.last_finish
        return self.turns[0]["start"] if self.turns else self.vtime

    def idle_sweep(self):
        """Raise the tag of every function with nothing queued."""
        floor = self.service_vtime() if self.withdraw else self.vtime
        for f, q in self.queue.items():
            if not q:
                self.tag[f] = max(self.tag[f], floor)

    # JOINS
    def push(self, func, fid, length):
        if not self.queue[func]:
            self._join(func)
        self.queue[func].append((fid, length))

    def _after(self, turn, start, finish):
        if self.key == "finish":
            return turn["finish"] > finish
        return turn["start"] > start or (turn["start"] == start and turn["finish"] > finish)

    def _join(self, func):
        if not self.withdraw:
            self.tag[func] = max(self.tag[func], self.vtime)
            return
        start = max(self.tag[func], self.service_vtime())
        self.tag[func] = start
        finish = start + self.charge(func)
        named = [t for t in self.turns if t["func"] != func and self._after(t, start, finish)]
        if not named:
            return
        for turn in named:
            if turn["frames"]:
                self.kept += 1
                continue
            self.turns.remove(turn)
            self.pending.append(turn)
        self.vtime = start
        if not self.hold_dones:
            self.release_dones()

    def release_dones(self):
        """The dones of the withdrawn turns come back: each is refunded, newest first, and a
        turn that an FLR marked gives nothing back."""
        for turn in reversed(self.pending):
            self.withdrawn += 1
            if turn["flr"]:
                continue
            self.tag[turn["func"]] = turn["tag_before"]
        self.pending = []

    # FUNCTION-LEVEL RESET
    def flr(self, func):
        """FUNC is reset and its FLR completes: its frames are gone, every turn record of it
        is marked, and its tag is at V with no credit."""
        self.queue[func].clear()
        for turn in list(self.turns) + self.pending:
            if turn["func"] == func:
                turn["flr"] = True
        self.tag[func] = self.vtime
        self.credit[func] = 0

    # DECISIONS
    def decide(self):
        waiting = {t["func"] for t in self.pending}
        best = None
        best_key = None
        count = len(self.order)
        for k in range(count):
            f = self.order[(self.pointer + k) % count]
            if not self.queue[f] or f in waiting:
                continue
            if self.key == "finish" and self.withdraw:
                key = max(self.tag[f] + self.charge(f) - self.vtime, Fraction(0))
            else:
                key = max(self.tag[f] - self.vtime, Fraction(0))
            if best is None or key < best_key:
                best, best_key = f, key
        if best is None:
            return None
        self.pointer = (self.order.index(best) + 1) % count
        start = self.tag[best] if self.key == "finish" and self.withdraw else max(
            self.vtime, self.tag[best])
        finish = start + self.charge(best)
        self.turns.append({"func": best, "start": start, "finish": finish,
                           "tag_before": self.tag[best], "frames": 0, "flr": False,
                           "granted": False})
        self.vtime = start
        self.last_finish = finish
        self.tag[best] = finish
        return best

    # SERVICE
    def serve(self):
        """Send the next frame of the oldest turn, ending turns that can send nothing.
        A turn adds its 2,048 bytes to the credit when its service begins, so each
        decision grants at most that much whatever is decided behind it. Returns the
        frame, or None when no turn has one."""
        while self.turns:
            turn = self.turns[0]
            f = turn["func"]
            if not turn["granted"]:
                turn["granted"] = True
                self.credit[f] += 2048
            if self.credit[f] > 0 and self.queue[f]:
                fid, length = self.queue[f].popleft()
                self.credit[f] -= length
                turn["frames"] += 1
                self.sent.append((f, length, fid))
                if not self.queue[f] and self.credit[f] > 0:
                    self.credit[f] = 0
                return (f, length, fid)
            self.turns.popleft()
            if self.empty_refund and not turn["frames"] and not self.queue[f]:
                self.tag[f] -= turn["finish"] - turn["start"]
                self.credit[f] -= 2048
        return None
