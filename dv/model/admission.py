"""Receive admission and buffer accounting, one copy at a time."""

from collections import deque
from dataclasses import dataclass, field
from fractions import Fraction

MIN = "min"
SHARED = "shared"
HEADROOM = "headroom"

QUEUE_EVENTS = ("drop_lossy", "drop_lossless", "wdog_drop", "mark")

ALPHA_ONE = 6  # code of alpha = 1


def alpha_of(code):
    return Fraction(2) ** (code - ALPHA_ONE)


@dataclass
class RxConfig:
    """Active receive configuration, one entry per function, class, port or host."""

    build: object
    enable: list = None
    flr: set = field(default_factory=set)
    wdog_drop: set = field(default_factory=set)  # queues in watchdog drop mode
    link_drop: set = field(default_factory=set)  # hosts whose link is in drop mode
    weight: list = None
    min: list = None
    alpha: list = None  # codes 0 to 9
    shared_size: int = 0
    host_quota: list = None
    lossless: list = None  # [port][class]
    headroom: list = None  # [port][class], cells
    xoff_thr: list = None
    xon_thr: list = None
    ecn_enable: list = None
    ecn_thr: list = None  # queue depth in cells
    class_strict: list = None
    class_weight: list = None
    rep_lossy: int = None  # replication entries from which lossy frames drop
    rep_xoff: int = None  # replication entries from which lossless XOFF rises
    rep_cells: int = None  # cells the replication queue may hold
    wdog_tick: int = 0x10000  # cycles, also the wait bound of the replication queue head

    def __post_init__(self):
        b = self.build
        if self.rep_lossy is None:
            self.rep_lossy = b.rep_entries // 4
        if self.rep_xoff is None:
            self.rep_xoff = b.rep_entries // 2
        if self.rep_cells is None:
            self.rep_cells = b.rx_cells // 8
        if self.enable is None:
            self.enable = [True] * b.functions
        if self.weight is None:
            self.weight = [1] * b.functions
        if self.min is None:
            self.min = [0] * b.functions
        if self.alpha is None:
            self.alpha = [ALPHA_ONE] * b.functions
        if self.host_quota is None:
            self.host_quota = [0] * b.hosts
        if self.lossless is None:
            self.lossless = [[False] * b.classes for _ in range(b.ports)]
        if self.headroom is None:
            self.headroom = [[0] * b.classes for _ in range(b.ports)]
        if self.xoff_thr is None:
            self.xoff_thr = [[0] * b.classes for _ in range(b.ports)]
        if self.xon_thr is None:
            self.xon_thr = [[0] * b.classes for _ in range(b.ports)]
        if self.ecn_enable is None:
            self.ecn_enable = [False] * b.classes
        if self.ecn_thr is None:
            self.ecn_thr = [0] * b.classes
        if self.class_strict is None:
            self.class_strict = [False] * b.classes
        if self.class_weight is None:
            self.class_weight = [1] * b.classes

    def reserved_cells(self):
        """Cells the accounts can hand out at most, counted per copy."""
        hr = sum(self.headroom[p][c] for p in range(self.build.ports)
                 for c in range(self.build.classes) if self.lossless[p][c])
        return self.shared_size + sum(self.min) + hr


@dataclass
class Frame:
    fid: int
    port: int
    bitmap: int
    tclass: int
    length: int
    data: bytes = b""

    def funcs(self):
        out = []
        bits = self.bitmap
        f = 0
        while bits:
            if bits & 1:
                out.append(f)
            bits >>= 1
            f += 1
        return out


@dataclass
class Copy:
    fid: int
    func: int
    tclass: int
    port: int
    length: int
    ncells: int
    pool: str = None
    ecn: bool = False
    hr_frame: bool = False
    admitted: bool = False
    reason: str = ""  # why a copy was dropped
    replicated: bool = False
    whole: int = 0  # copies of a replicated frame dropped whole, on its lowest copy
    lossless: bool = False
    state: str = ""  # accounts seen by the decision


class RxAdmission:
    """Accounts of the receive buffer. admit() decides one frame's copies in bitmap order.

    The copies of a replicated frame that finds the replication queue empty are decided
    before the next frame, which is what the design does when no unicast frame competes
    for the slots. Copies behind a waiting head are decided by step(), which the testbench
    calls once per cycle."""

    def __init__(self, cfg, free_cells=None, free_pds=None):
        b = cfg.build
        self.cfg = cfg
        self.b = b
        self.free_cells = b.rx_cells if free_cells is None else free_cells
        self.free_pds = b.rx_cells if free_pds is None else free_pds
        self.min_used = [0] * b.functions
        self.shared_used = [0] * b.functions
        self.hr_used = [0] * b.functions  # per copy
        self.depth = [0] * b.queues
        self.class_used = [0] * b.classes
        self.port_used = [0] * b.ports
        self.host_used = [0] * b.hosts
        self.shared_total = 0
        self.reclaim = 0  # cells released from the accounts that are not yet free
        self.hr_early = 0  # cells of frames whose headroom charge went back early
        self.port_hr = [[0] * b.classes for _ in range(b.ports)]  # once per frame
        self.hr_pds = [[0] * b.classes for _ in range(b.ports)]  # PDs of unicast headroom copies
        self.rep_hr_pds = [[0] * b.classes for _ in range(b.ports)]  # and of replicated ones
        self.rep_hr_cells = [[0] * b.classes for _ in range(b.ports)]  # replicated charges
        self.rep_charged = set()  # frames holding a replicated headroom charge
        self.frames = {}  # fid -> [live copies, headroom charge, cells reserved]
        self.rep_waits = 0  # replicated copies that the design would hold back
        self.rep_end = None  # (refused copies, headroom charged) of the last entry decided
        self.entry_ends = []  # (fid, refused copies, headroom charged) of every entry decided
        self.rep_full_waits = 0  # of which lossless copies that no pool takes
        self.rep_queue = deque()  # [copies, next copy to decide, frame record]
        self.rep_held = 0  # cells of the frames in the replication queue
        self.waiting_copy = None  # head copy that went back to the head
        self.wait_start = None  # cycle it first went back
        self.bound_until = None  # lossless copies that no pool takes are refused until then
        self.stats = {k: [0] * b.functions for k in
                      ("admit", "bytes", "drop_lossy", "drop_lossless", "mark", "wdog_drop")}
        # per-queue admission events of the statistics window; a replicated frame dropped
        # whole has no queue and counts only in the global counters
        self.qstats = {k: [0] * b.queues for k in QUEUE_EVENTS}

    # DECISION
    def hr_reserve(self):
        """PDs kept for the unused headroom of every lossless port and priority."""
        cfg = self.cfg
        return sum(max(0, cfg.headroom[p][c] - self.hr_pds[p][c])
                   for p in range(self.b.ports) for c in range(self.b.classes)
                   if cfg.lossless[p][c])

    def ride_limit(self):
        """Share of one port and priority for replicated copies in the HEADROOM pool, in PDs
        and in cells of replicated headroom charges."""
        return self.cfg.rep_cells // (self.b.ports * self.b.classes)

    def min_excess(self):
        """MIN use above a MIN that a commit lowered, which counts against SHARED."""
        return sum(max(0, used - m) for used, m in zip(self.min_used, self.cfg.min))

    def hr_unused(self):
        """Headroom of the lossless pairs that no unicast frame has charged."""
        cfg = self.cfg
        return sum(max(0, cfg.headroom[p][c] - self.port_hr[p][c])
                   for p in range(self.b.ports) for c in range(self.b.classes)
                   if cfg.lossless[p][c])

    def stall_unused(self):
        """The stall reserve, one maximum frame per host, less the cells of frames whose
        headroom charge a stopped link returned early."""
        return max(0, self.b.hosts * self.b.cells(self.b.max_frame) - self.hr_early)

    def _pool(self, f, c, p, n, frame_hr, replicated=False):
        cfg = self.cfg
        h = self.b.host_of(f)
        # MIN and SHARED copies of single-copy frames leave the reserve alone.
        # Replicated copies passed the reserve before they were decided.
        outside = replicated or self.free_pds > self.hr_reserve()
        # cells on their way back to the free lists, and cells that left the headroom
        # early, count as shared until they arrive
        used = self.shared_total + self.reclaim + self.min_excess()
        free = cfg.shared_size - used
        # unicast MIN and SHARED copies leave the unused headroom and stall reserve free
        keep = replicated or self.free_cells >= n + self.hr_unused() + self.stall_unused()
        if self.min_used[f] + n <= cfg.min[f] and outside and keep:
            return MIN
        if (self.shared_used[f] + n <= alpha_of(cfg.alpha[f]) * free
                and used + n <= cfg.shared_size
                and self.host_used[h] + n <= cfg.host_quota[h] and outside and keep):
            return SHARED
        if cfg.lossless[p][c]:
            # replicated frames take a share of their own and never the headroom
            if replicated:
                share = self.ride_limit()
                if self.rep_hr_pds[p][c] < share and (
                        frame_hr or self.rep_hr_cells[p][c] + n <= share):
                    return HEADROOM
                return None
            if self.port_hr[p][c] + n <= cfg.headroom[p][c]:
                return HEADROOM
        return None

    def admit(self, frame, data_error=False, now=None):
        """Decide every copy of FRAME that can be decided now. Returns the copies, admitted
        or not, in bitmap order.

        A replicated frame joins the replication queue. Its copies are decided at once
        when the queue was empty, up to a lossless copy that no pool takes, which waits at
        the head with every copy behind it (reason "wait" and "queued"). step() decides
        those later. NOW is the cycle, for the wait bound, and None leaves it out.

        DATA_ERROR is for a replicated frame that ends with a data error, whose copies are
        then never decided. A single-copy frame is decided first and dropped with
        drop_frame()."""
        b = self.b
        funcs = frame.funcs()
        if (not funcs or frame.tclass >= b.classes or frame.port >= b.ports
                or any(f >= b.functions for f in funcs)
                or not b.min_frame <= frame.length <= b.max_frame):
            return []
        n = b.cells(frame.length)
        lossless = bool(self.cfg.lossless[frame.port][frame.tclass])
        if len(funcs) > 1:
            return self._accept(frame, funcs, n, lossless, data_error, now)
        cp = Copy(frame.fid, funcs[0], frame.tclass, frame.port, frame.length, n,
                  lossless=lossless)
        record = [0, None, 0, 0]
        self._decide(cp, record, now)
        if record[0]:
            self.frames[frame.fid] = record
        return [cp]

    def _accept(self, frame, funcs, n, lossless, data_error, now):
        """Acceptance of a replicated frame into the replication queue."""
        cfg = self.cfg
        c = frame.tclass
        p = frame.port
        self.rep_end = None
        held = self.rep_entries()[1]
        if (held >= self.b.rep_entries or self.rep_held + n > cfg.rep_cells
                or self.free_cells < n or (not lossless and held >= cfg.rep_lossy)):
            copies = []
            for f in funcs:
                cp = Copy(frame.fid, f, c, p, frame.length, n, lossless=lossless,
                          replicated=True, reason="rep_full")
                self._count_drop(cp)
                copies.append(cp)
            copies[0].whole = len(funcs)
            return copies
        if data_error:
            return [Copy(frame.fid, f, c, p, frame.length, n, lossless=lossless,
                         replicated=True, reason="error") for f in funcs]
        copies = [Copy(frame.fid, f, c, p, frame.length, n, lossless=lossless,
                       replicated=True, reason="queued") for f in funcs]
        # a function in FLR loses its copy at acceptance, with no event
        for cp in copies:
            if cp.func in cfg.flr:
                cp.reason = "cleared"
        # live copies, headroom charge, cells held, copies still to decide
        record = [0, None, n, len(funcs)]
        self.frames[frame.fid] = record
        self.free_cells -= n
        self.rep_queue.append([copies, 0, record])
        self.rep_held += n
        if len(self.rep_queue) == 1:
            self.step(now, limit=None)
        return copies

    def step(self, now=None, limit=1):
        """Decide up to LIMIT copies at the head of the replication queue (every one that
        can be when LIMIT is None). Returns the copies decided, admitted or refused."""
        decided = []
        while self.rep_queue and (limit is None or len(decided) < limit):
            entry = self.rep_queue[0]
            copies, index, record = entry
            cp = copies[index]
            if cp.reason == "cleared":
                pass
            elif self._decide(cp, record, now) == "wait":
                break
            else:
                decided.append(cp)
            if cp is self.waiting_copy:
                self.waiting_copy = None
                self.wait_start = None
            record[3] -= 1
            entry[1] += 1
            if entry[1] == len(copies):
                self.rep_queue.popleft()
                self.rep_held -= record[2]
                # refused copies end in one report, which frees the cells when nothing
                # was admitted. Admitted copies may have been read already, so the others
                # are counted.
                refused = sum(1 for c in copies if not c.admitted)
                self.rep_end = (refused, record[1] is not None)
                self.entry_ends.append((cp.fid,) + self.rep_end)
                if record[0] == 0:
                    self._end(cp.fid)
        return decided

    def rep_entries(self, window=3):
        """Entries that the acceptance limits count, as (fewest, most). An entry counts until
        its last copy leaves the head. A waiting copy has left it, and so have up to WINDOW
        issued copies behind it, which the specification leaves open. Cleared copies may be
        passed over without a slot, so the fewest takes them as gone."""
        held = len(self.rep_queue)
        if self.waiting_copy is None or not self.rep_queue:
            return held, held
        copies, index, _ = self.rep_queue[0]
        most = held - 1 if index == len(copies) - 1 else held
        fewest = held
        issued = 0
        for k, (copies, index, _) in enumerate(self.rep_queue):
            rest = copies[index + 1:] if k == 0 else copies[index:]
            for cp in rest:
                if cp.reason == "cleared":
                    continue
                issued += 1
                if issued > window:
                    return fewest, most
            fewest -= 1
        return fewest, most

    def waiting(self):
        """Copies of replicated frames not decided yet."""
        return sum(len(copies) - index for copies, index, _ in self.rep_queue)

    def flr_sweep(self, func):
        """The FLR sweep clears FUNC from every entry behind the head. The copies of the entry
        at the head, which has a copy waiting to be decided again, are leaving the queue, so
        they are not cleared and are refused when they are decided with FUNC in FLR. Returns
        the copies cleared, which are never decided and are not events."""
        cleared = []
        for k, (copies, index, _) in enumerate(self.rep_queue):
            if k == 0 and self.waiting_copy is not None:
                continue
            for cp in copies[index:]:
                if cp.func == func and cp.reason == "queued":
                    cp.reason = "cleared"
                    cleared.append(cp)
        return cleared

    def wait_bound(self):
        return max(self.cfg.wdog_tick, self.b.queues)

    def _refuse_waiting(self, cp, now):
        """Wait bound of a lossless replicated copy that no pool takes. Returns True when the
        copy is refused instead of waiting."""
        if now is None:
            return False
        bound = self.wait_bound()
        if self.bound_until is not None and now < self.bound_until:
            self.bound_until = now + bound
            return True
        if self.wait_start is not None and now - self.wait_start >= bound:
            self.bound_until = now + bound
            return True
        return False

    def _decide(self, cp, record, now=None):
        """Steps 1 to 5 for one copy. Returns "wait" when a lossless replicated copy waits."""
        b = self.b
        cfg = self.cfg
        f, c, p, n = cp.func, cp.tclass, cp.port, cp.ncells
        replicated = cp.replicated
        q = b.queue(f, c)
        cp.reason = ""
        if replicated:
            # a commit can change the class between acceptance and decision
            cp.lossless = bool(cfg.lossless[p][c])
        if not cfg.enable[f] or f in cfg.flr:
            cp.reason = "disabled"
            self.stats["drop_lossy"][f] += 1
            self.qstats["drop_lossy"][q] += 1
            return None
        if q in cfg.wdog_drop or b.host_of(f) in cfg.link_drop:
            cp.reason = "wdog"
            self.stats["drop_lossy"][f] += 1
            self.stats["wdog_drop"][f] += 1
            self.qstats["drop_lossy"][q] += 1
            self.qstats["wdog_drop"][q] += 1
            return None
        need_cells = 0 if replicated else n
        if replicated and self.free_pds <= self.hr_reserve():
            # The design waits here for a PD outside the reserve. The model decides
            # at once with the accounts of now, so it is no longer exact.
            self.rep_waits += 1
        if self.free_pds < 1 or self.free_cells < need_cells:
            cp.reason = "resources"
            self._count_drop(cp)
            return None
        cp.state = (f"min_used={self.min_used[f]} shared_used={self.shared_used[f]} "
                    f"shared_total={self.shared_total} host_used={self.host_used[b.host_of(f)]} "
                    f"depth={self.depth[q]} headroom_used={self.port_hr[p][c]} n={n}")
        pool = self._pool(f, c, p, n, record[1] is not None, replicated)
        if pool is None and replicated and cp.lossless:
            if not self._refuse_waiting(cp, now):
                # back to the head of the queue until a pool takes it
                if self.waiting_copy is not cp:
                    self.waiting_copy = cp
                    self.wait_start = now
                    self.rep_waits += 1
                    self.rep_full_waits += 1
                cp.reason = "wait"
                return "wait"
        if pool is None:
            cp.reason = "limit"
            self._count_drop(cp)
            return None
        cp.pool = pool
        cp.admitted = True
        self._charge(cp, +1)
        if pool == HEADROOM:
            pds = self.rep_hr_pds if replicated else self.hr_pds
            pds[p][c] += 1
            if record[1] is None:
                record[1] = (p, c, n)
                if replicated:
                    self.rep_hr_cells[p][c] += n
                    self.rep_charged.add(cp.fid)
                else:
                    self.port_hr[p][c] += n
        if record[1] is not None:
            cp.hr_frame = True
        self.free_pds -= 1
        self.free_cells -= need_cells
        record[2] += need_cells
        record[0] += 1
        if not cp.lossless and cfg.ecn_enable[c] and self.depth[q] > cfg.ecn_thr[c]:
            cp.ecn = True
            self.stats["mark"][f] += 1
            self.qstats["mark"][q] += 1
        self.stats["admit"][f] += 1
        self.stats["bytes"][f] += cp.length
        return None

    def _count_drop(self, cp):
        key = "drop_lossless" if cp.lossless else "drop_lossy"
        self.stats[key][cp.func] += 1
        if cp.reason != "rep_full":
            self.qstats[key][self.b.queue(cp.func, cp.tclass)] += 1

    def link_discarded(self, cp, sign=1):
        """An admitted copy discarded by drop mode of its host link is a watchdog drop of its
        queue in the statistics, and in no global counter. It stays counted as admitted.
        SIGN -1 takes the count back."""
        self.qstats["wdog_drop"][self.b.queue(cp.func, cp.tclass)] += sign

    def totals(self, watchdog=False):
        """Global event counts as the counter registers show them. CNT_WDOG_DROP is left
        out unless WATCHDOG is set."""
        skip = {"bytes"} if watchdog else {"bytes", "wdog_drop"}
        return {k: sum(v) for k, v in self.stats.items() if k not in skip}

    def _charge(self, cp, sign):
        f = cp.func
        n = cp.ncells * sign
        if cp.pool == MIN:
            self.min_used[f] += n
        elif cp.pool == SHARED:
            self.shared_used[f] += n
            self.shared_total += n
        else:
            self.hr_used[f] += n
        self.depth[self.b.queue(f, cp.tclass)] += n
        self.class_used[cp.tclass] += n
        self.port_used[cp.port] += n
        self.host_used[self.b.host_of(f)] += n

    # RELEASE
    def release(self, cp):
        """The copy's last cell has been read, or the copy was discarded."""
        assert cp.admitted, "release of a copy that was never admitted"
        self._charge(cp, -1)
        self.free_pds += 1
        if cp.pool == HEADROOM:
            pds = self.rep_hr_pds if cp.replicated else self.hr_pds
            pds[cp.port][cp.tclass] -= 1
        record = self.frames[cp.fid]
        record[0] -= 1
        if record[0] == 0 and record[3] == 0:
            self._end(cp.fid)

    def _end(self, fid):
        """The frame's last copy is decided and its last admitted copy released."""
        record = self.frames.pop(fid)
        if record[1] is not None:
            p, c, n = record[1]
            if fid in self.rep_charged:
                self.rep_charged.discard(fid)
                self.rep_hr_cells[p][c] -= n
            else:
                self.port_hr[p][c] -= n
        self.free_cells += record[2]

    def drop_frame(self, copies):
        """The frame ended with a data error after its copies were decided. The copies stay
        counted as admitted."""
        for cp in copies:
            if cp.admitted:
                self.release(cp)
                cp.admitted = False
                cp.reason = "error"

    # INVARIANTS
    def idle(self):
        """Every account is back at zero."""
        return (not any(self.min_used) and not any(self.shared_used) and not any(self.hr_used)
                and not any(self.depth) and not any(self.class_used) and not any(self.port_used)
                and not any(self.host_used) and self.shared_total == 0
                and not any(any(row) for row in self.port_hr) and not self.frames
                and not any(any(row) for row in self.rep_hr_cells)
                and not self.rep_queue)

    def func_cells(self, f):
        return self.min_used[f] + self.shared_used[f] + self.hr_used[f]
