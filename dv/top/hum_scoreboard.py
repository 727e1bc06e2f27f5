"""Receive scoreboard: per-queue order, data and sideband against the model."""

from collections import deque
from dataclasses import dataclass

HEADER = 8  # fid and length at the start of every payload


@dataclass
class Expect:
    fid: int
    copy: object  # model Copy
    data: bytes
    optional: bool  # may be dropped in a test whose drops the model cannot time
    replicated: bool = False  # a copy of a frame with more than one copy


class ScoreboardError(AssertionError):
    pass


class RxScoreboard:
    """EXACT mode expects every admitted copy of the model. LOOSE mode takes the delivered
    copies as a subsequence of the offered ones, for tests whose drops depend on timing."""

    def __init__(self, build, model, log, exact=True):
        self.b = build
        self.model = model
        self.log = log
        self.exact = exact
        self.expect = {}  # queue -> deque of Expect
        self.delivered = []  # (cycle, host, func, class, length, fid, ecn)
        self.per_func_bytes = [0] * build.functions
        self.per_func_frames = [0] * build.functions
        self.per_host = [0] * build.hosts
        self.errors = []
        self.seen = set()  # (fid, func)
        self.refused = {}  # (fid, func) -> model Copy
        self.loose_queues = set()  # queues whose copies may be dropped or flushed
        self.dropped = []  # optional copies that never arrived
        self.last = {}  # queue -> the last few (cycle, fid) delivered
        self.offered = {}  # fid -> (port, class, first functions) of frames sent
        self.by_queue = {}  # queue -> every copy offered to it, for the statistics window
        self.undecided_queues = set()  # queues whose admission outcomes the model cannot time
        self.waiting = {}  # (fid, func) -> (frame, copy) of replicated copies not decided yet
        self.timed = set()  # waiting copies whose outcome depends on when they are decided

    def offer(self, frame, copies, optional=False):
        """Record the model's decision for FRAME. OPTIONAL copies may be dropped."""
        replicated = len(copies) > 1
        self.offered[frame.fid] = (frame.port, frame.tclass, [cp.func for cp in copies][:4])
        for cp in copies:
            q = self.b.queue(cp.func, cp.tclass)
            cp.undecided = optional or not self.exact or q in self.undecided_queues
            cp.seen = False
            cp.seen_ecn = False
            self.by_queue.setdefault(q, []).append(cp)
            loose = optional or not self.exact
            if cp.reason in ("wait", "queued") and not loose:
                self.waiting[(frame.fid, cp.func)] = (frame, cp)
                continue
            if not (cp.admitted or loose):
                self.refused[(frame.fid, cp.func)] = cp
                continue
            loose = loose or q in self.loose_queues
            self.expect.setdefault(q, deque()).append(
                Expect(frame.fid, cp, frame.data, optional=loose, replicated=replicated))

    def decided(self, cp):
        """The model decided a copy that waited in the replication queue. An admitted one is
        enqueued now, behind every copy of its queue already enqueued."""
        found = self.waiting.pop((cp.fid, cp.func), None)
        if found is None:
            return
        frame = found[0]
        q = self.b.queue(cp.func, cp.tclass)
        if (cp.fid, cp.func) in self.timed:
            cp.undecided = True
            self.expect.setdefault(q, deque()).append(
                Expect(frame.fid, cp, frame.data, optional=True, replicated=True))
            return
        if not cp.admitted:
            self.refused[(cp.fid, cp.func)] = cp
            return
        self.expect.setdefault(q, deque()).append(
            Expect(frame.fid, cp, frame.data, optional=q in self.loose_queues, replicated=True))

    def make_timed(self):
        """Copies still waiting will be decided while hosts read, in cycles the model cannot
        tell, so each may be admitted or refused. Returns their model copies."""
        self.timed.update(self.waiting)
        return [cp for _, cp in self.waiting.values()]

    def fail(self, text):
        self.errors.append(text)
        self.log.error(text)
        if len(self.errors) < 2:
            raise ScoreboardError(text)

    def receive(self, cycle, host, data, sideband):
        func, tclass, length, ecn = sideband
        data = bytes(data)
        if len(data) < HEADER:
            self.fail(f"host {host}: {len(data)}-byte frame at cycle {cycle}, too short to name")
            return None
        fid = int.from_bytes(data[0:4], "little")
        if self.b.host_of(func) != host:
            self.fail(f"host {host}: frame {fid} for function {func} of host {self.b.host_of(func)}")
        if func >= self.b.functions or tclass >= self.b.classes:
            self.fail(f"host {host}: sideband function {func} class {tclass} out of range")
            return None
        key = (fid, func)
        if key in self.seen:
            self.fail(f"host {host}: frame {fid} delivered twice to function {func}")
            return None
        self.seen.add(key)
        q = self.b.queue(func, tclass)
        pending = self.expect.get(q)
        if not pending:
            self.fail(f"host {host}: frame {fid} on queue ({func},{tclass}) was not expected"
                      + (f", sent as {self.offered[fid]}" if fid in self.offered
                         else ", and it was never sent")
                      + self._why(fid, func) + self._before(q))
            return None
        index = next((k for k, e in enumerate(pending) if e.fid == fid), None)
        if index is None:
            self.fail(f"host {host}: frame {fid} on queue ({func},{tclass}) not among the expected"
                      + self._why(fid, func) + self._before(q))
            return None
        # a single-copy frame may overtake copies of replicated frames sent before it
        target = pending[index]
        kept = []
        skipped = []
        for _ in range(index):
            e = pending.popleft()
            if e.replicated and not target.replicated:
                kept.append(e)
            else:
                skipped.append(e)
        entry = pending.popleft()
        for e in reversed(kept):
            pending.appendleft(e)
        required = [e.fid for e in skipped if not e.optional]
        if required:
            self.fail(f"queue ({func},{tclass}): frame {fid} overtook {required}")
        for e in skipped:
            self.log.debug("queue (%d,%d): frame %d dropped", func, tclass, e.fid)
            self._forget(e)
        cp = entry.copy
        cp.seen = True
        cp.seen_ecn = bool(ecn)
        if data != entry.data:
            diff = next((i for i in range(min(len(data), len(entry.data)))
                         if data[i] != entry.data[i]), min(len(data), len(entry.data)))
            self.fail(f"host {host}: frame {fid} to function {func}: data differs at byte {diff} "
                      f"({len(data)} bytes, expected {len(entry.data)})")
        if length != len(entry.data):
            self.fail(f"host {host}: frame {fid}: sideband length {length}, sent {len(entry.data)}")
        if ecn and cp.lossless:
            self.fail(f"host {host}: frame {fid} to function {func}: lossless copy ECN-marked")
        # a copy decided at a time the model cannot tell may see another queue depth
        if self.exact and not cp.undecided and bool(ecn) != cp.ecn:
            self.fail(f"host {host}: frame {fid} to function {func}: ECN {ecn}, model {int(cp.ecn)}")
        self.delivered.append((cycle, host, func, tclass, len(data), fid, ecn))
        self.last.setdefault(q, deque(maxlen=4)).append((cycle, fid))
        self.per_func_bytes[func] += len(data)
        self.per_func_frames[func] += 1
        self.per_host[host] += 1
        if cp.admitted:
            self.model.release(cp)
        return entry

    def _forget(self, e):
        """An optional copy that never arrived was refused or flushed by the design, so the
        model gives back what it charged for it."""
        if e.copy.admitted:
            self.model.release(e.copy)
            e.copy.admitted = False
        self.dropped.append(e)

    def make_optional(self, queues):
        """Copies still expected on QUEUES, and those offered later, may be missing."""
        for q in queues:
            self.loose_queues.add(q)
            for e in self.expect.get(q, ()):
                e.optional = True

    def make_undecided(self, queues):
        """The admission outcomes of QUEUES, past and later, are not known to the model."""
        for q in queues:
            self.undecided_queues.add(q)
            for cp in self.by_queue.get(q, ()):
                cp.undecided = True

    def forget_optional(self):
        """Give up on every optional copy still expected. Returns how many there were."""
        count = 0
        for pending in self.expect.values():
            for e in [e for e in pending if e.optional]:
                pending.remove(e)
                self._forget(e)
                count += 1
        return count

    def _before(self, q):
        seen = self.last.get(q)
        return f" (last delivered there: {list(seen)})" if seen else " (nothing delivered there)"

    def _why(self, fid, func):
        cp = self.refused.get((fid, func))
        if cp is None:
            return ""
        return f" (model refused it: {cp.reason}, {cp.state})"

    def outstanding(self):
        """Required copies not delivered yet."""
        return [(q, e.fid) for q, d in self.expect.items() for e in d if not e.optional]

    def check_done(self):
        left = self.outstanding()
        if left:
            sample = ", ".join(f"frame {fid} on queue {q}" for q, fid in left[:6])
            self.fail(f"{len(left)} admitted copies never delivered: {sample}")
        if self.errors:
            raise ScoreboardError(f"{len(self.errors)} scoreboard errors, first: {self.errors[0]}")

    def sequence(self, host):
        """Delivery order on one host as (func, bytes, fid)."""
        return [(f, n, fid) for _, h, f, _, n, fid, _ in self.delivered if h == host]
