"""PFC hysteresis and stall watchdog, checked against a model of the interface specification."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

# BUILD FIGURES OF THE TESTBENCH
PORTS = 2
CLASSES = 4
QUEUES = 136
HOSTS = 2
POOL_MIN, POOL_SHARED, POOL_HEADROOM = 0, 1, 2
XOFF_LATENCY = 4  # cycles, the specification's limit
INIT_LIMIT = 4096
CHARGED_MANY = 3  # the count of charged frames sticks here until the queue is empty
OUTPUT_FRAMES = 16  # frames a host output holds (egress_frames)


FUNCS_PER_HOST = 17


def queue_class(q):
    return q % CLASSES


def queue_host(q):
    return min(q // CLASSES // FUNCS_PER_HOST, HOSTS - 1)


class PfcModel:
    """Occupancy and XOFF state per port and priority, from the PFC rules."""

    def __init__(self):
        self.lossless = [[False] * CLASSES for _ in range(PORTS)]
        self.xoff_thr = [[0xFFFF] * CLASSES for _ in range(PORTS)]
        self.xon_thr = [[0xFFFF] * CLASSES for _ in range(PORTS)]
        self.used = [[0] * CLASSES for _ in range(PORTS)]
        self.hr = [[0] * CLASSES for _ in range(PORTS)]
        self.rep = [[0] * CLASSES for _ in range(PORTS)]
        self.rep_hr = [[0] * CLASSES for _ in range(PORTS)]  # replicated headroom charges
        self.hyst = [[False] * CLASSES for _ in range(PORTS)]

    def update(self):
        for p in range(PORTS):
            for c in range(CLASSES):
                held = self.hr[p][c] > 0 or self.rep_hr[p][c] > 0
                rise = self.used[p][c] >= self.xoff_thr[p][c] or held
                fall = self.used[p][c] <= self.xon_thr[p][c] and not held
                if not self.lossless[p][c]:
                    self.hyst[p][c] = False
                elif rise:
                    self.hyst[p][c] = True
                elif fall:
                    self.hyst[p][c] = False

    def xoff(self, p, c):
        return self.lossless[p][c] and (self.hyst[p][c] or bool(self.rep[p][c]))


class QueueWatch:
    """Watchdog state of one queue in the model."""

    def __init__(self):
        self.deq = False
        self.empty = False
        self.xoff_gap = [False] * PORTS
        self.charged = 0  # frames with SHARED, headroom or a headroom mark, as counted
        self.stalled_run = 0
        self.drop = False
        self.drop_ticks = 0


class Tb:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.pfc = PfcModel()
        self.k = 0  # rising edges since reset was released
        self.tick = QUEUES
        self.limit = 0
        self.recovery = 16
        self.frames = [0] * QUEUES
        self.charged = [deque() for _ in range(QUEUES)]  # per frame, from the head
        self.watch = [QueueWatch() for _ in range(QUEUES)]
        self.ops = {"adm": [], "rel": [], "hr": [], "rep": [], "enq": [], "stall": []}
        self.deq_queue = None
        self.flush_ready_rate = 0.5
        self.flush_delay = (3, 12)
        self.flush_active = None  # (qid, done cycle)
        self.flush_valid_prev = 0
        self.flush_ready_driven = 0
        self.charges = {q: [] for q in range(QUEUES)}  # released when the queue is flushed
        self.expect = []  # (qid, kind, earliest, latest)
        self.events = []  # (cycle, qid, kind) seen at the DUT
        self.drop_seen = [0] * QUEUES
        self.flushes = []
        self.errors = []
        self.xoff_model_log = {}  # (p, c) -> [(cycle, value)]
        self.xoff_dut_log = {}
        self.model_started = False
        self.flr = 0  # functions in FLR, one bit each
        self.out_stall = [False] * HOSTS
        self.held = [None] * HOSTS  # (port, class, cells, replicated) of the frame being read
        self.held_left = [None] * HOSTS  # its cells not yet read, all of them when None
        self.held_head = [0] * HOSTS  # its head cell, which names a replicated frame
        self.hr_entries = [0] * HOSTS  # output entries whose frame holds a headroom charge
        self.moved = [False] * HOSTS  # its headroom went back early
        self.moved_hr = [None] * HOSTS
        self.moved_head = [None] * HOSTS
        self.owed = []  # (return, head, host) of ended frames, own return still to drop
        self.out_drop_seen = [0] * HOSTS
        self.link_high = [None] * HOSTS  # last cycle each link was seen in drop mode
        self.out_events = []  # (cycle, host, "enter" or "leave")
        self.hr_out = []  # (cycle of the edge that takes it, port, class, cells, replicated)
        self.slot_in = [0] * HOSTS  # slot returns of the read engine, driven this cycle
        self.slots_out = [[] for _ in range(HOSTS)]  # cycles of the slot returns passed on

    # SETUP
    async def start(self, tick, limit, recovery):
        dut = self.dut
        self.tick, self.limit, self.recovery = tick, limit, recovery
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        for name in ["adm_valid", "adm_release", "adm_hr", "adm_port", "adm_class", "adm_pool",
                     "adm_cells", "rel_valid", "rel_port", "rel_class", "rel_pool", "rel_cells",
                     "hr_valid", "hr_port", "hr_class", "hr_cells", "rep_xoff", "q_nonempty",
                     "deq_valid", "deq_qid", "deq_discard", "flush_ready", "flush_done_valid",
                     "flush_done_qid", "commit_req", "flr", "hr_rep", "out_stall", "held_valid",
                     "held_port", "held_class", "held_cells", "held_rep", "slot_free_in",
                     "held_left", "held_head", "hr_entries", "rep_charge_valid", "rep_charge_port",
                     "rep_charge_class", "rep_charge_cells", "deq_charged", "enq_valid",
                     "enq_qid", "enq_charged", "rel_stall_out", "stall_valid", "stall_port",
                     "stall_class", "stall_cells"]:
            getattr(dut, name).value = 0
        dut.deq_ready.value = 1
        self.drive_settings()
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.k = 0
        for _ in range(INIT_LIMIT):
            await self.step()
            if int(self.dut.init_done.value):
                break
        else:
            raise AssertionError("accounts never finished their initialization sweep")

    async def restart(self, hold=4):
        """Assert reset in the middle of a cycle, check the outputs, then start the model over."""
        dut = self.dut
        await RisingEdge(dut.clk)
        await Timer(3, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        for _ in range(hold):
            assert int(dut.xoff_req.value) == 0, "xoff_req high in reset"
            assert int(dut.wd_drop.value) == 0, "drop mode held in reset"
            assert int(dut.flush_valid.value) == 0, "flush requested in reset"
            assert int(dut.wd_drop_count.value) == 0
            await RisingEdge(dut.clk)
            await ReadOnly()
        await FallingEdge(dut.clk)
        self.pfc.used = [[0] * CLASSES for _ in range(PORTS)]
        self.pfc.hr = [[0] * CLASSES for _ in range(PORTS)]
        self.pfc.rep_hr = [[0] * CLASSES for _ in range(PORTS)]
        self.pfc.hyst = [[False] * CLASSES for _ in range(PORTS)]
        self.frames = [0] * QUEUES
        self.charged = [deque() for _ in range(QUEUES)]
        self.watch = [QueueWatch() for _ in range(QUEUES)]
        self.ops = {"adm": [], "rel": [], "hr": [], "rep": [], "enq": [], "stall": []}
        self.charges = {q: [] for q in range(QUEUES)}
        self.flush_active = None
        self.flush_valid_prev = 0
        self.drop_seen = [0] * QUEUES
        self.expect, self.events, self.flushes = [], [], []
        self.xoff_model_log, self.xoff_dut_log = {}, {}
        self.model_started = False
        self.moved = [False] * HOSTS
        self.owed = []
        self.out_drop_seen = [0] * HOSTS
        dut.rst_n.value = 1
        self.k = 0

    def drive_settings(self):
        dut = self.dut
        lossless = 0
        xoff = 0
        xon = 0
        for p in range(PORTS):
            for c in range(CLASSES):
                i = p * CLASSES + c
                lossless |= int(self.pfc.lossless[p][c]) << i
                xoff |= self.pfc.xoff_thr[p][c] << (16 * i)
                xon |= self.pfc.xon_thr[p][c] << (16 * i)
        dut.lossless.value = lossless
        dut.xoff_thr.value = xoff
        dut.xon_thr.value = xon
        dut.wdog_tick.value = self.tick
        dut.wdog_limit.value = self.limit
        dut.wdog_recovery.value = self.recovery

    def set_lossless(self, p, c, on=True):
        self.pfc.lossless[p][c] = on
        self.drive_settings()

    def set_thresholds(self, p, c, xoff, xon):
        self.pfc.xoff_thr[p][c] = xoff
        self.pfc.xon_thr[p][c] = xon
        self.drive_settings()

    def set_limit(self, limit):
        self.limit = limit
        self.drive_settings()

    # OPERATIONS
    def charge(self, p, c, cells, pool=POOL_MIN, hr=False, owner=None):
        self.ops["adm"].append((p, c, cells, pool, hr, False))
        if owner is not None:
            self.charges[owner].append((p, c, cells, pool, hr))

    def release(self, p, c, cells, pool=POOL_MIN, stall_out=False):
        """STALL_OUT marks a copy whose lossless occupancy a stopped link took out early."""
        self.ops["rel"].append((p, c, cells, pool, stall_out))

    def stall_release(self, p, c, cells):
        """The lossless occupancy of a stopped link's frame, taken out ahead of its release."""
        self.ops["stall"].append((p, c, cells))

    def charge_rep(self, p, c, cells):
        """A replicated headroom charge, as admission gives it to a frame."""
        self.ops["rep"].append((p, c, cells))

    def release_hr(self, p, c, cells, rep=False):
        self.ops["hr"].append((p, c, cells, rep))

    def add_frames(self, q, n=1, charged=False):
        """Frames that are in Q at once. A charged frame (SHARED or headroom cells, or the
        headroom mark) is also enqueued on the DUT's enqueue port, one a cycle."""
        self.frames[q] += n
        self.charged[q].extend([charged] * n)
        if charged:
            self.ops["enq"].extend([q] * n)

    def dequeue(self, q):
        """Dequeue one frame of Q in the next cycle, if it holds one."""
        assert self.deq_queue is None
        if self.frames[q]:
            self.deq_queue = q

    # ONE CYCLE
    async def step(self):
        """Drive this cycle's inputs, take the edge, then sample and check."""
        dut = self.dut
        adm = self.ops["adm"].pop(0) if self.ops["adm"] else None
        rel = self.ops["rel"].pop(0) if self.ops["rel"] else None
        hr = self.ops["hr"].pop(0) if self.ops["hr"] else None
        rep_charge = self.ops["rep"].pop(0) if self.ops["rep"] else None
        enq = self.ops["enq"].pop(0) if self.ops["enq"] else None
        stall = self.ops["stall"].pop(0) if self.ops["stall"] else None
        dut.stall_valid.value = int(stall is not None)
        if stall:
            p, c, cells = stall
            dut.stall_port.value, dut.stall_class.value, dut.stall_cells.value = p, c, cells
        dut.enq_valid.value = int(enq is not None)
        dut.enq_qid.value = enq if enq is not None else 0
        dut.enq_charged.value = int(enq is not None)
        dut.rep_charge_valid.value = int(rep_charge is not None)
        if rep_charge:
            p, c, cells = rep_charge
            dut.rep_charge_port.value, dut.rep_charge_class.value = p, c
            dut.rep_charge_cells.value = cells
        dut.adm_valid.value = int(adm is not None)
        if adm:
            p, c, cells, pool, with_hr, _ = adm
            dut.adm_port.value, dut.adm_class.value, dut.adm_cells.value = p, c, cells
            dut.adm_pool.value, dut.adm_hr.value = pool, int(with_hr)
        dut.rel_valid.value = int(rel is not None)
        if rel:
            p, c, cells, pool, stall_out = rel
            dut.rel_port.value, dut.rel_class.value, dut.rel_cells.value = p, c, cells
            dut.rel_pool.value = pool
        dut.rel_stall_out.value = int(bool(rel) and rel[4])
        dut.hr_valid.value = int(hr is not None)
        if hr:
            p, c, cells, rep_hr = hr
            dut.hr_port.value, dut.hr_class.value, dut.hr_cells.value = p, c, cells
            dut.hr_rep.value = int(rep_hr)
        self.drive_outputs()

        deq = self.deq_queue
        self.deq_queue = None
        deq_charged = False
        if deq is not None:
            assert self.frames[deq] > 0, "testbench dequeued an empty queue"
            self.frames[deq] -= 1
            if self.charged[deq]:
                deq_charged = self.charged[deq].popleft()
        dut.deq_valid.value = int(deq is not None)
        dut.deq_qid.value = deq if deq is not None else 0
        dut.deq_charged.value = int(deq_charged)

        done = None
        if self.flush_active and self.flush_active[1] == self.k + 1:
            done = self.flush_active[0]
            self.flush_active = None
        dut.flush_done_valid.value = int(done is not None)
        dut.flush_done_qid.value = done if done is not None else 0
        if done is not None:
            self.frames[done] = 0
            self.charged[done].clear()
            for p, c, cells, pool, with_hr in self.charges[done]:
                if with_hr:
                    self.release_hr(p, c, cells)
                else:
                    self.release(p, c, cells, pool)
            self.charges[done] = []
        self.flush_ready_driven = int(self.flush_active is None
                                      and self.rng.random() < self.flush_ready_rate)
        dut.flush_ready.value = self.flush_ready_driven
        rep = 0
        for p in range(PORTS):
            for c in range(CLASSES):
                rep |= self.pfc.rep[p][c] << (p * CLASSES + c)
        dut.rep_xoff.value = rep
        nonempty = 0
        for q in range(QUEUES):
            if self.frames[q]:
                nonempty |= 1 << q
        dut.q_nonempty.value = nonempty
        dut.flr.value = self.flr

        await Timer(1, unit="ns")
        slots = int(dut.slot_free_out.value)
        for h in range(HOSTS):
            if slots >> h & 1:
                self.slots_out[h].append(self.k + 1)
        if int(dut.hr_out_valid.value):
            self.hr_out.append((self.k + 1, int(dut.hr_out_port.value),
                                int(dut.hr_out_class.value), int(dut.hr_out_cells.value),
                                bool(int(dut.hr_out_rep.value))))
        await RisingEdge(dut.clk)
        self.k += 1
        await ReadOnly()

        # Model of the accounts as of this edge
        if adm:
            p, c, cells, pool, with_hr, _ = adm
            if pool != POOL_HEADROOM:
                self.pfc.used[p][c] += cells
            if with_hr:
                self.pfc.hr[p][c] += cells
        if rel:
            p, c, cells, pool, stall_out = rel
            if pool != POOL_HEADROOM and not stall_out:
                self.pfc.used[p][c] -= cells
        if stall:
            p, c, cells = stall
            self.pfc.used[p][c] -= cells
        if rep_charge:
            p, c, cells = rep_charge
            self.pfc.rep_hr[p][c] += cells
        if hr:
            p, c, cells, rep_hr = hr
            owed = [e for e in self.owed if e[0] == (p, c, cells, rep_hr)]
            if owed:
                self.owed.remove(owed[0])  # the return of a frame whose headroom went early
            elif rep_hr:
                self.pfc.rep_hr[p][c] -= cells
            else:
                self.pfc.hr[p][c] -= cells
        self.output_model()
        self.pfc.update()

        self.sample(deq, enq, deq_charged)
        await FallingEdge(dut.clk)

    def sample(self, deq, enq=None, deq_charged=False):
        dut = self.dut
        k = self.k
        xoff = int(dut.xoff_req.value)
        for p in range(PORTS):
            for c in range(CLASSES):
                key = (p, c)
                model = self.pfc.xoff(p, c)
                log = self.xoff_model_log.setdefault(key, [(0, False)])
                if log[-1][1] != model:
                    log.append((k, model))
                got = bool(xoff >> (p * CLASSES + c) & 1)
                dlog = self.xoff_dut_log.setdefault(key, [(0, False)])
                if dlog[-1][1] != got:
                    dlog.append((k, got))

        if not int(dut.init_done.value) and not self.model_started:
            return
        self.model_started = True

        # Flush handshake at this edge
        if self.flush_valid_prev and self.flush_ready_driven:
            qid = self.flush_qid_prev
            high = self.link_high[queue_host(qid)]
            if not self.drop_seen[qid] and (high is None or k - high > 1):
                self.errors.append(f"cycle {k}: flush of queue {qid}, which is not in drop mode "
                                   "and whose link is not")
            self.flushes.append((k, qid))
            self.flush_active = (qid, k + self.rng.randint(*self.flush_delay))
        self.flush_valid_prev = int(dut.flush_valid.value)
        self.flush_qid_prev = int(dut.flush_qid.value)

        drop = int(dut.wd_drop.value)
        for q in range(QUEUES):
            now = drop >> q & 1
            if now != self.drop_seen[q]:
                self.events.append((k, q, "enter" if now else "leave"))
                self.drop_seen[q] = now
        if int(dut.wd_enter.value):
            last = int(dut.wd_last_qid.value)
            if not self.drop_seen[last]:
                self.errors.append(f"cycle {k}: last queue {last} is not in drop mode")
        count = int(dut.wd_drop_count.value)
        if count != sum(self.drop_seen):
            self.errors.append(f"cycle {k}: drop count {count}, {sum(self.drop_seen)} queues")

        self.watch_model(deq, enq, deq_charged)

    # HOST OUTPUTS
    def drive_outputs(self):
        dut = self.dut
        stall = held = port = tclass = cells = rep = left = head = 0
        for h in range(HOSTS):
            stall |= int(self.out_stall[h]) << h
            head |= self.held_head[h] << (15 * h)
            if self.held[h]:
                p, c, n, r = self.held[h]
                held |= 1 << h
                port |= p << h
                tclass |= c << (3 * h)
                cells |= n << (7 * h)
                rep |= int(r) << h
                left |= (n if self.held_left[h] is None else self.held_left[h]) << (7 * h)
        dut.out_stall.value = stall
        dut.held_valid.value = held
        dut.held_port.value = port
        dut.held_class.value = tclass
        dut.held_cells.value = cells
        dut.held_rep.value = rep
        dut.held_left.value = left
        dut.held_head.value = head
        # A frame being read with a charge sits in entry 0, as it does in the read engine.
        entries = [v | int(bool(self.held[h])) for h, v in enumerate(self.hr_entries)]
        dut.hr_entries.value = sum(v << (OUTPUT_FRAMES * h) for h, v in enumerate(entries))
        dut.slot_free_in.value = sum(v << h for h, v in enumerate(self.slot_in))
        self.slot_in = [0] * HOSTS

    def output_model(self):
        """An output in drop mode returns the headroom of the frame being read at once, and
        the first matching return after that frame's last cell is dropped. A replicated
        frame's charge goes back from one output only, and no output returns it again while
        its return is owed. A link that owes a unicast return makes no other early return
        until it is dropped, and at most HOSTS frames whose charge went early are held at
        once, lower hosts first. Entry and exit are taken from the DUT here. The tests check
        their timing against the tick rules."""
        drop = int(self.dut.out_drop.value)
        for h in range(HOSTS):
            if self.moved[h] and not self.held[h]:
                self.moved[h] = False
                self.owed.append((self.moved_hr[h], self.moved_head[h], h))
        for h in range(HOSTS):
            now = drop >> h & 1
            if now != self.out_drop_seen[h]:
                self.out_events.append((self.k, h, "enter" if now else "leave"))
                self.out_drop_seen[h] = now
            if now:
                self.link_high[h] = self.k
            rep_taken = any(self.moved[k] and self.moved_hr[k][3]
                            and self.moved_head[k] == self.held_head[h] for k in range(HOSTS))
            rep_taken |= any(e[0][3] and e[1] == self.held_head[h] for e in self.owed)
            uni_owed = any(e[2] == h and not e[0][3] for e in self.owed)
            slots = sum(self.moved) + len(self.owed)
            if now and self.held[h] and not self.moved[h] and not uni_owed \
                    and not (self.held[h][3] and rep_taken) and slots < HOSTS:
                self.moved[h] = True
                self.moved_hr[h] = self.held[h]
                self.moved_head[h] = self.held_head[h]
                p, c, n, r = self.held[h]
                if r:
                    self.pfc.rep_hr[p][c] -= n
                else:
                    self.pfc.hr[p][c] -= n

    # WATCHDOG MODEL
    # Queue q's ticks end q cycles after every multiple of the tick counted from
    # the release of reset. The first, partial tick is not judged.
    def watch_model(self, deq, enq=None, deq_charged=False):
        k = self.k
        t = max(self.tick, QUEUES)
        xoff_now = [[self.pfc.xoff(p, c) for c in range(CLASSES)] for p in range(PORTS)]
        for q in range(QUEUES):
            w = self.watch[q]
            if deq == q:
                w.deq = True
            up = enq == q
            down = deq == q and deq_charged
            if up and not down:
                w.charged = min(w.charged + 1, CHARGED_MANY)
            elif down and not up and 0 < w.charged < CHARGED_MANY:
                w.charged -= 1
            if not self.frames[q]:
                w.empty = True
                if not up:
                    w.charged = 0
            for p in range(PORTS):
                if not xoff_now[p][queue_class(q)]:
                    w.xoff_gap[p] = True
        for q in range(QUEUES):
            if (k - 1 - q) % t != 0:
                continue
            w = self.watch[q]
            if k - 1 - q < t:
                w.deq = False
                w.empty = False
                w.xoff_gap = [False] * PORTS
                continue
            c = queue_class(q)
            lossless = any(self.pfc.lossless[p][c] for p in range(PORTS))
            held = any(not w.xoff_gap[p] for p in range(PORTS))
            stalled = bool(self.frames[q]) and (not w.deq or (held and not w.empty
                                                                and w.charged > 0))
            if w.drop:
                w.drop_ticks += 1
                if w.drop_ticks >= max(self.recovery, 1) and not self.frames[q]:
                    w.drop = False
                    w.drop_ticks = 0
                    self.expect.append((q, "leave", k, k + t))
            elif self.out_drop_seen[queue_host(q)]:
                # judged with its host while the link is in drop mode
                w.stalled_run = 0
            elif self.limit and lossless and stalled:
                w.stalled_run += 1
                if w.stalled_run >= self.limit:
                    w.drop = True
                    w.stalled_run = 0
                    self.expect.append((q, "enter", k, k + t))
            else:
                w.stalled_run = 0
            w.deq = False
            w.empty = False
            w.xoff_gap = [False] * PORTS

    async def run(self, cycles, each=None):
        for _ in range(cycles):
            if each:
                each(self)
            await self.step()

    # CHECKS
    def check_watchdog(self, end=None):
        """Every expected entry and exit happened in its window, and nothing else."""
        end = self.k if end is None else end
        seen = list(self.events)
        for q, kind, earliest, latest in self.expect:
            if latest > end:
                continue
            hits = [e for e in seen if e[1] == q and e[2] == kind and earliest <= e[0] <= latest]
            assert hits, (f"queue {q}: {kind} expected in cycles {earliest} to {latest}, "
                          f"seen {[e for e in self.events if e[1] == q]}")
            seen.remove(hits[0])
        pending = [(q, kind) for q, kind, earliest, latest in self.expect if latest > end]
        extra = [e for e in seen if (e[1], e[2]) not in pending]
        assert not extra, f"unexpected drop mode changes {extra[:5]}"
        assert not self.errors, self.errors[:5]

    def xoff_latencies(self, key):
        """Cycles from each model change of XOFF to the DUT's, checked one to one."""
        model = self.xoff_model_log.get(key, [(0, False)])[1:]
        dut = self.xoff_dut_log.get(key, [(0, False)])[1:]
        assert len(model) == len(dut), f"xoff {key}: model changes {model[:8]}, DUT {dut[:8]}"
        lat = []
        for (mk, mv), (dk, dv) in zip(model, dut):
            assert mv == dv
            assert 0 <= dk - mk <= XOFF_LATENCY, f"xoff {key}: model {mk}, DUT {dk}"
            lat.append(dk - mk)
        return lat


# TESTS
async def settle(tb, cycles=16):
    await tb.run(cycles)


@cocotb.test()
async def test_xoff_hysteresis(dut):
    """Random charges and releases against the thresholds, with latency measured."""
    tb = Tb(dut, seed=21)
    rng = tb.rng
    for p in range(PORTS):
        for c in range(CLASSES):
            tb.pfc.lossless[p][c] = (p, c) != (1, 2)
            xoff = rng.choice([40, 100, 0xFFFF])
            tb.pfc.xoff_thr[p][c] = xoff
            tb.pfc.xon_thr[p][c] = rng.choice([max(xoff - 30, 0), xoff, xoff + 5])
    await tb.start(tick=QUEUES, limit=0, recovery=1)
    held = {}  # (p, c, pool) -> cells
    kinds = {"charge": [], "release": []}
    for _ in range(2000):
        p, c = rng.randrange(PORTS), rng.randrange(CLASSES)
        roll = rng.random()
        before = [row[:] for row in tb.pfc.hyst]
        used = tb.pfc.used[p][c]
        hr_held = held.get((p, c, POOL_HEADROOM), 0)
        kind = None
        if roll < 0.08 and not hr_held:
            cells = rng.randint(1, 72)
            tb.charge(p, c, cells, POOL_HEADROOM, hr=True)
            held[(p, c, POOL_HEADROOM)] = cells
            kind = "charge"
        elif roll < 0.3 and hr_held:
            tb.release_hr(p, c, hr_held)
            held[(p, c, POOL_HEADROOM)] = 0
            kind = "release"
        elif roll < 0.95:
            # A walk that stays around the thresholds
            charge = used < 20 or (used < 130 and rng.random() < 0.5)
            pool = rng.choice([POOL_MIN, POOL_SHARED])
            if charge:
                cells = rng.randint(1, 40)
                tb.charge(p, c, cells, pool)
                held[(p, c, pool)] = held.get((p, c, pool), 0) + cells
                kind = "charge"
            elif held.get((p, c, pool), 0):
                cells = rng.randint(1, min(held[(p, c, pool)], 40))
                held[(p, c, pool)] -= cells
                tb.release(p, c, cells, pool)
                kind = "release"
        else:
            tb.pfc.rep[p][c] ^= 1
        await tb.step()
        if kind and tb.pfc.hyst != before:
            kinds[kind].append(tb.k)
        await tb.run(rng.randint(6, 12))
    await settle(tb)
    lat = []
    for p in range(PORTS):
        for c in range(CLASSES):
            lat += tb.xoff_latencies((p, c))
        assert not tb.xoff_dut_log.get((1, 2), [(0, False)])[1:], "xoff on a lossy pair"
    changes = sum(len(v) - 1 for v in tb.xoff_model_log.values())
    assert changes > 100, f"only {changes} XOFF changes were exercised"
    dut._log.info("xoff_req changes: %d, latency after the edge that takes the operation: "
                  "min %d max %d cycles (charges %d, releases %d crossing)", changes, min(lat),
                  max(lat), len(kinds["charge"]), len(kinds["release"]))


@cocotb.test()
async def test_xoff_latency_by_source(dut):
    """A charge and a release that cross, measured one at a time."""
    tb = Tb(dut, seed=22)
    tb.pfc.lossless[0][3] = True
    tb.pfc.xoff_thr[0][3] = 50
    tb.pfc.xon_thr[0][3] = 20
    await tb.start(tick=QUEUES, limit=0, recovery=1)
    results = {}
    for name, ops in [("charge to XOFF", lambda: tb.charge(0, 3, 50)),
                      ("release to XON", lambda: tb.release(0, 3, 30)),
                      ("headroom charge", lambda: tb.charge(0, 3, 5, POOL_HEADROOM, hr=True)),
                      ("headroom release", lambda: tb.release_hr(0, 3, 5))]:
        before = len(tb.xoff_dut_log.get((0, 3), [(0, False)]))
        ops()
        start = tb.k + 1
        await tb.run(10)
        log = tb.xoff_dut_log[(0, 3)]
        assert len(log) == before + 1, f"{name}: xoff_req did not change once ({log})"
        results[name] = log[-1][0] - start
        assert results[name] <= XOFF_LATENCY, f"{name}: {results[name]} cycles"
    tb.xoff_latencies((0, 3))
    dut._log.info("xoff_req latency in cycles after the operation's edge: %s", results)


@cocotb.test()
async def test_stall_occupancy(dut):
    """Four lossless SHARED jumbo frames raise XOFF on occupancy, three are discarded and the
    fourth is stopped on its link. Its occupancy taken out early drops XOFF, and its own
    marked release later leaves the count alone while other releases still count."""
    tb = Tb(dut, seed=23)
    tb.pfc.lossless[0][3] = True
    tb.pfc.xoff_thr[0][3] = 200
    tb.pfc.xon_thr[0][3] = 50
    await tb.start(tick=QUEUES, limit=0, recovery=1)
    for _ in range(4):
        tb.charge(0, 3, 72, POOL_SHARED)
    await tb.run(10)
    assert int(dut.xoff_req.value) >> 3 & 1, "XOFF did not rise on 288 cells"
    for _ in range(3):
        tb.release(0, 3, 72, POOL_SHARED)
    await tb.run(20)
    assert int(dut.xoff_req.value) >> 3 & 1, "XOFF fell with 72 cells above XON"
    tb.stall_release(0, 3, 72)
    start = tb.k + 1
    await tb.run(10)
    log = tb.xoff_dut_log[(0, 3)]
    assert not log[-1][1] and log[-1][0] - start <= XOFF_LATENCY, \
        f"XOFF did not fall within {XOFF_LATENCY} cycles of the early release ({log})"
    tb.charge(0, 3, 40, POOL_MIN)
    tb.release(0, 3, 72, POOL_SHARED, stall_out=True)
    await tb.run(10)
    tb.release(0, 3, 40, POOL_MIN)
    await tb.run(10)
    for _ in range(3):
        tb.charge(0, 3, 72, POOL_SHARED)
    await tb.run(10)
    assert int(dut.xoff_req.value) >> 3 & 1, "XOFF did not rise on 216 cells after the stall"
    for _ in range(3):
        tb.release(0, 3, 72, POOL_SHARED)
    await tb.run(10)
    tb.xoff_latencies((0, 3))
    assert not tb.errors, tb.errors[:5]


@cocotb.test()
async def test_wdog_stalled_queue(dut):
    """A stalled lossless queue enters drop mode, is flushed and recovers; others do not."""
    tb = Tb(dut, seed=31)
    tick = 300
    for c in (1, 2):
        tb.pfc.lossless[0][c] = True
    await tb.start(tick=tick, limit=3, recovery=2)
    stalled = 5 * CLASSES + 1   # function 5, class 1
    served = 9 * CLASSES + 2    # drained every 50 cycles
    lossy = 7 * CLASSES + 3     # lossy class, never judged
    tb.add_frames(stalled, 4)
    tb.add_frames(served, 1000)
    tb.add_frames(lossy, 4)

    def traffic(tb):
        if tb.k % 50 == 17:
            tb.dequeue(served)

    await tb.run(tick * 9, traffic)
    tb.check_watchdog()
    enters = [e for e in tb.events if e[2] == "enter"]
    leaves = [e for e in tb.events if e[2] == "leave"]
    assert [e[1] for e in enters] == [stalled], enters
    assert [e[1] for e in leaves] == [stalled], leaves
    assert any(q == stalled for _, q in tb.flushes), "the stalled queue was never flushed"
    assert leaves[0][0] - enters[0][0] == 2 * tick, "recovery took other than two ticks"


@cocotb.test()
async def test_wdog_trickle_under_xoff(dut):
    """A queue that drains one frame a tick while XOFF is held by headroom fires, and XON
    follows its flush. The same trickle without XOFF never fires."""
    tb = Tb(dut, seed=32)
    tick = 400
    limit = 4
    for c in (1, 2):
        tb.pfc.lossless[0][c] = True
    await tb.start(tick=tick, limit=limit, recovery=3)
    trickle = 12 * CLASSES + 1
    free = 13 * CLASSES + 2
    # A jumbo frame at the back of the trickling queue holds headroom on port 0, class 1.
    tb.charge(0, 1, 72, POOL_HEADROOM, hr=True, owner=trickle)
    tb.add_frames(trickle, 199)
    tb.add_frames(trickle, 1, charged=True)
    tb.add_frames(free, 200)

    def trickle_traffic(tb):
        phase = (tb.k - 1) % tick
        if phase == 200:
            tb.dequeue(trickle)
        if phase == 210:
            tb.dequeue(free)

    await tb.run(tick * (limit + 3), trickle_traffic)
    tb.check_watchdog()
    enters = [e for e in tb.events if e[2] == "enter"]
    assert [e[1] for e in enters] == [trickle], enters
    flush = [k for k, q in tb.flushes if q == trickle]
    assert flush, "trickling queue not flushed"
    xon = [k for k, v in tb.xoff_dut_log[(0, 1)] if not v and k > enters[0][0]]
    assert xon, "XON did not follow the flush"
    dut._log.info("trickle: drop mode at cycle %d, flush at %d, XON at %d", enters[0][0],
                  flush[0], xon[0])
    tb.xoff_latencies((0, 1))


@cocotb.test()
async def test_wdog_occupancy_only(dut):
    """XOFF held by occupancy alone, on the second port: a trickle fires, and a queue that
    empties once every tick does not."""
    tb = Tb(dut, seed=33)
    tick = 300
    limit = 2
    tb.pfc.lossless[0][2] = True
    tb.pfc.lossless[1][2] = True
    tb.pfc.xoff_thr[1][2] = 100
    tb.pfc.xon_thr[1][2] = 50
    await tb.start(tick=tick, limit=limit, recovery=2)
    trickle = 20 * CLASSES + 2
    gaps = 21 * CLASSES + 2
    tb.charge(1, 2, 120, POOL_SHARED)
    tb.add_frames(trickle, 100, charged=True)
    tb.add_frames(gaps, 1)

    def traffic(tb):
        phase = (tb.k - 1) % tick
        if phase == 150:
            tb.dequeue(trickle)
        if phase == 100:
            tb.dequeue(gaps)
        if phase == 103:
            tb.add_frames(gaps, 1)

    await tb.run(tick * (limit + 4), traffic)
    tb.check_watchdog()
    enters = [e for e in tb.events if e[2] == "enter"]
    assert [e[1] for e in enters] == [trickle], enters
    assert all(v for _, v in tb.xoff_dut_log[(1, 2)][1:]) and not tb.xoff_dut_log.get(
        (0, 2), [(0, False)])[1:], "XOFF should be held on port 1 only"


@cocotb.test()
async def test_wdog_cotenant_min(dut):
    """XOFF of pair (0, 3) is held for many ticks by a stalled tenant's headroom frame. A
    co-tenant's queue of class 3 holds MIN frames only and is served every 50 cycles, and a
    second one is served the same way once the SHARED frame at its head has left. Neither
    may enter drop mode. A queue whose copy of a replicated frame holds the pair's
    replicated charge at its back, served one frame per tick, must still enter drop mode
    within one tick of the limit."""
    tb = Tb(dut, seed=37)
    tick, limit = 256, 2
    tb.pfc.lossless[0][3] = True
    await tb.start(tick=tick, limit=limit, recovery=255)
    stalled = 2 * CLASSES + 3    # host 0, never served
    cotenant = 17 * CLASSES + 3  # host 1, MIN frames only
    shared = 18 * CLASSES + 3    # host 1, one SHARED frame at its head
    slow = 30 * CLASSES + 3      # host 1, behind a replicated charge of its own copy
    tb.charge(0, 3, 64, POOL_HEADROOM, hr=True)
    tb.add_frames(stalled, 1, charged=True)
    tb.add_frames(cotenant, 1000)
    tb.add_frames(shared, 1, charged=True)
    tb.add_frames(shared, 1000)
    tb.add_frames(slow, 40)
    tb.charge_rep(0, 3, 72)
    tb.add_frames(slow, 1, charged=True)
    start = tb.k + 1

    def traffic(tb):
        if tb.k % 50 == 7:
            tb.dequeue(cotenant)
        elif tb.k % 50 == 23:
            tb.dequeue(shared)
        elif (tb.k - 1) % tick == 100:
            tb.dequeue(slow)

    await tb.run(tick * 12, traffic)
    assert all(v for _, v in tb.xoff_dut_log[(0, 3)][1:]), "XOFF of pair (0, 3) fell"
    tb.check_watchdog()
    caught = [e for e in tb.events if e[1] in (cotenant, shared)]
    assert not caught, f"a co-tenant's queue entered drop mode: {caught}"
    begin = max(tb.xoff_dut_log[(0, 3)][1][0], start + 3)  # XOFF up, charged frames in
    for q in (stalled, slow):
        enter = [e[0] for e in tb.events if e[1] == q and e[2] == "enter"]
        assert enter, f"queue {q} never entered drop mode"
        assert enter[0] - begin <= (limit + 1) * tick, (
            f"queue {q} entered drop mode {enter[0] - begin} cycles after its stall began")


@cocotb.test()
async def test_wdog_limit_zero(dut):
    """A limit of zero turns the watchdog off, and setting a limit turns it on."""
    tb = Tb(dut, seed=34)
    tick = QUEUES  # the shortest tick
    tb.pfc.lossless[1][0] = True
    await tb.start(tick=50, limit=0, recovery=1)
    q = 3 * CLASSES
    tb.add_frames(q, 2)
    await tb.run(tick * 40)
    assert not tb.events, f"drop mode with the watchdog off: {tb.events[:3]}"
    tb.set_limit(2)
    await tb.run(tick * 4)
    tb.check_watchdog()
    assert [e[1] for e in tb.events if e[2] == "enter"] == [q], tb.events


@cocotb.test()
async def test_wdog_fires_within_one_tick(dut):
    """For several limits, a stall that starts at a random point of the tick fires within
    one tick of the limit, on many queues at once."""
    tb = Tb(dut, seed=35)
    tick = 257
    for c in range(CLASSES):
        tb.pfc.lossless[c % PORTS][c] = True
    await tb.start(tick=tick, limit=1, recovery=1)
    rng = tb.rng
    report = []
    for limit in (1, 2, 3, 5, 8):
        tb.set_limit(limit)
        await tb.run(rng.randrange(tick))
        queues = rng.sample(range(QUEUES), 12)
        start = tb.k + 1
        for q in queues:
            tb.add_frames(q, rng.randint(1, 5))
        await tb.run(tick * (limit + 2))
        tb.check_watchdog()
        for q in queues:
            enter = [e[0] for e in tb.events if e[1] == q and e[2] == "enter" and e[0] >= start]
            assert enter, f"limit {limit}: queue {q} never fired"
            delay = enter[0] - start
            assert (limit - 1) * tick <= delay <= (limit + 1) * tick, (
                f"limit {limit}: queue {q} fired {delay} cycles after its stall began")
            report.append(delay / tick - limit)
        # let every queue recover and drain before the next limit
        await tb.run(tick * 3)
        for q in queues:
            tb.frames[q] = 0
            tb.charged[q].clear()
        await tb.run(tick * 2)
    tb.check_watchdog()
    dut._log.info("entry after the stall began, in ticks beyond the limit: min %.2f max %.2f",
                  min(report), max(report))


@cocotb.test()
async def test_reset_in_drop_mode(dut):
    """Reset with a queue in drop mode and XOFF raised clears both, and a queue that is
    non-empty from the first cycle after reset is judged on the usual ticks."""
    tb = Tb(dut, seed=36)
    tick = 200
    tb.pfc.lossless[0][1] = True
    await tb.start(tick=tick, limit=1, recovery=50)
    q = 4 * CLASSES + 1
    tb.charge(0, 1, 10, POOL_HEADROOM, hr=True)
    tb.add_frames(q, 3)
    tb.flush_ready_rate = 0.0  # the flush never starts, so the queue stays in drop mode
    await tb.run(tick * 3)
    tb.check_watchdog()
    assert tb.drop_seen[q] and int(dut.xoff_req.value), "setup: no drop mode or no XOFF"
    await tb.restart()
    tb.flush_ready_rate = 0.5
    tb.add_frames(q, 1)  # present in the first cycle after reset
    await tb.step()
    while not int(dut.init_done.value):
        await tb.step()
    await tb.run(tick * 3)
    tb.check_watchdog()
    enters = [e for e in tb.events if e[2] == "enter"]
    assert [e[1] for e in enters] == [q], enters


@cocotb.test()
async def test_wdog_flr(dut):
    """Queues of a function in FLR are not judged. One in drop mode returns to lossless
    operation once its flush has emptied it, without waiting for its visit, and after the
    FLR the function's queues need the full limit of stalled ticks again."""
    tb = Tb(dut, seed=36)
    tick = 400
    limit = 2
    tb.pfc.lossless[0][1] = True
    tb.pfc.lossless[0][2] = True
    await tb.start(tick=tick, limit=limit, recovery=200)
    func = 5
    held = func * CLASSES + 1  # enters drop mode before the FLR
    later = func * CLASSES + 2  # stalled only from the FLR on
    tb.add_frames(held, 3)
    await tb.run(tick * (limit + 2))
    assert tb.drop_seen[held], "the stalled queue never entered drop mode"
    tb.add_frames(later, 3)

    start = tb.k
    tb.flr = 1 << func
    await tb.run(QUEUES + tb.flush_delay[1] + 40)
    leaves = [e for e in tb.events if e[1] == held and e[2] == "leave"]
    assert leaves, f"queue {held} still in drop mode {tb.k - start} cycles into the FLR"
    tb.add_frames(held, 2)  # frames of the next tenant wait, unserved
    await tb.run(tick * (limit + 3))
    enters = [e for e in tb.events if e[2] == "enter" and e[0] > start]
    assert not enters, f"queues of a function in FLR were judged: {enters}"

    fall = tb.k
    tb.flr = 0
    await tb.run(tick * (limit + 3))
    enters = [e for e in tb.events if e[2] == "enter" and e[0] > fall]
    assert sorted(e[1] for e in enters) == [held, later], enters
    for k, q, _ in enters:
        assert k - fall >= limit * tick, f"queue {q} entered drop mode {k - fall} cycles after FLR"
        assert k - fall <= (limit + 1) * tick + 8, f"queue {q} entered {k - fall} cycles after FLR"
    assert not tb.errors, tb.errors[:5]


# HOST OUTPUTS
def out_entries(tb, host, after=0):
    return [k for k, h, kind in tb.out_events if h == host and kind == "enter" and k > after]


def check_entry(tb, host, stall_start, limit, tick):
    """Drop mode comes after LIMIT full stalled ticks, the first of which starts at the first
    tick boundary at or after the stall began."""
    enters = out_entries(tb, host, stall_start)
    assert enters, f"output {host} never entered drop mode"
    delay = enters[0] - stall_start
    assert limit * tick <= delay <= (limit + 1) * tick + 1, (
        f"output {host} entered drop mode {delay} cycles after its stall began, "
        f"limit {limit} ticks of {tick}")
    return enters[0]


@cocotb.test()
async def test_wdog_stopped_output(dut):
    """Two stopped host outputs, each reading a frame with a headroom charge and with every
    queue empty: a unicast frame on port 0, class 1 and a replicated frame on port 1, class 2.
    Each output enters drop mode within one tick of the limit, both charges go back and XON
    follows on both pairs. When the hosts read again and the frames end, drop mode ends and
    both frames' own returns are dropped."""
    tb = Tb(dut, seed=41)
    tick, limit = 300, 3
    tb.pfc.lossless[0][1] = True
    tb.pfc.lossless[1][2] = True
    await tb.start(tick=tick, limit=limit, recovery=2)
    tb.charge(0, 1, 72, POOL_HEADROOM, hr=True)
    tb.charge_rep(1, 2, 40)
    await tb.run(40 + tb.rng.randrange(tick))
    assert int(dut.xoff_req.value) >> 1 & 1, "setup: no XOFF on port 0, class 1"
    assert int(dut.xoff_req.value) >> 6 & 1, "setup: no XOFF on port 1, class 2"

    start = tb.k + 1
    tb.out_stall = [True, True]
    tb.held = [(0, 1, 72, False), (1, 2, 40, True)]
    await tb.run(tick * (limit + 2))
    entry = [check_entry(tb, h, start, limit, tick) for h in range(HOSTS)]
    xon = [k for k, v in tb.xoff_dut_log[(0, 1)] if not v and k > entry[0]]
    assert xon and xon[0] - entry[0] <= XOFF_LATENCY, (
        f"XON {xon[:1]} after drop mode of output 0 at {entry[0]}")
    xon_rep = [k for k, v in tb.xoff_dut_log[(1, 2)] if not v and k > entry[1]]
    assert xon_rep and xon_rep[0] - entry[1] <= XOFF_LATENCY + 1, (
        f"XON {xon_rep[:1]} after drop mode of output 1 at {entry[1]}")
    early = [e[1:] for e in tb.hr_out if e[0] > start]
    assert sorted(early) == [(0, 1, 72, False), (1, 2, 40, True)], f"early returns {early}"
    tb.check_watchdog()
    assert not any(tb.out_events[i][2] == "leave" for i in range(len(tb.out_events))), \
        "drop mode ended while the hosts were stopped"

    # Slots of frames discarded in drop mode are kept from the queue manager.
    mark = tb.k
    for _ in range(3):
        tb.slot_in[0] = 1
        await tb.run(2)
    assert not [k for k in tb.slots_out[0] if k > mark], "a slot went back in drop mode"

    # The hosts read again. The frames being read keep the ticks stalled until their last
    # cells, and drop mode ends at the first tick end after that.
    tb.out_stall = [False, False]
    await tb.run(20)
    assert not [e for e in tb.out_events if e[2] == "leave"], "left while the frames were read"
    tb.held = [None, None]
    cleared = tb.k + 1
    await tb.run(tick + 5)
    leaves = [k for k, h, kind in tb.out_events if kind == "leave"]
    assert len(leaves) == 2 and all(cleared < k <= cleared + tick + 2 for k in leaves), (
        f"drop mode ended at {leaves}, frames ended at {cleared}")
    back = [k for k in tb.slots_out[0] if k > mark]
    assert len(back) == 3 and back == list(range(back[0], back[0] + 3)), (
        f"slots after drop mode {back}, three expected in a row")
    mark = tb.k
    tb.release_hr(0, 1, 72)
    tb.release_hr(1, 2, 40, rep=True)
    await tb.run(10)
    late = [e[1:] for e in tb.hr_out if e[0] > mark]
    assert late == [], f"returns passed on at the frames' ends: {late}"

    # The accounts are whole again: new charges and their returns raise and lower XOFF.
    mark = tb.k
    tb.charge(0, 1, 5, POOL_HEADROOM, hr=True)
    tb.charge_rep(1, 2, 40)
    await tb.run(10)
    tb.release_hr(0, 1, 5)
    tb.release_hr(1, 2, 40, rep=True)
    await tb.run(10)
    late = [e[1:] for e in tb.hr_out if e[0] > mark]
    assert late == [(0, 1, 5, False), (1, 2, 40, True)], f"returns passed on {late}"
    await settle(tb)
    tb.xoff_latencies((0, 1))
    assert not int(dut.xoff_req.value), "XOFF left raised"
    assert not int(dut.rep_wrap.value), "a replicated charge was returned twice"
    dut._log.info("stopped outputs: drop mode %d and %d cycles after the stall began, XON %d "
                  "cycles after drop mode", entry[0] - start, entry[1] - start, xon[0] - entry[0])


@cocotb.test()
async def test_wdog_output_rules(dut):
    """A limit of zero judges no output. A host that takes one beat a tick is never stalled.
    A return of the same size from another frame before the stopped frame ends is passed on,
    and only the stopped frame's own return is dropped."""
    tb = Tb(dut, seed=42)
    tick = 200
    tb.pfc.lossless[0][3] = True
    await tb.start(tick=tick, limit=0, recovery=1)
    tb.charge(0, 3, 30, POOL_HEADROOM, hr=True)  # the stopped frame
    tb.charge(0, 3, 30, POOL_HEADROOM, hr=True)  # another frame, on a host that reads
    await tb.run(20)
    tb.out_stall = [True, True]
    tb.held = [(0, 3, 30, False), None]
    await tb.run(tick * 5)
    assert not tb.out_events, f"output judged with the watchdog off: {tb.out_events}"

    # Host 1 takes one beat every tick minus a few cycles, so no tick of it is stalled.
    def slow(tb):
        tb.out_stall[1] = (tb.k % (tick - 7)) != 0

    limit = 2
    tb.set_limit(limit)
    start = tb.k + 1
    await tb.run(tick * (limit + 3), slow)
    check_entry(tb, 0, start - tick, limit, tick)
    assert not out_entries(tb, 1), "host 1 took a beat every tick and was judged stalled"
    # The other frame's return passes, and the pair still holds that frame's cells.
    mark = tb.k
    tb.release_hr(0, 3, 30)
    await tb.run(10)
    assert [e[1:] for e in tb.hr_out if e[0] > mark] == [(0, 3, 30, False)]
    assert not int(dut.xoff_req.value) >> 3 & 1, "XOFF held after both charges went back"

    tb.out_stall = [False, False]
    await tb.run(30)
    tb.held = [None, None]
    await tb.run(tick + 5)
    mark = tb.k
    tb.release_hr(0, 3, 30)
    await tb.run(10)
    assert not [e for e in tb.hr_out if e[0] > mark], "the stopped frame's return was passed on"
    await settle(tb)
    tb.xoff_latencies((0, 3))
    tb.check_watchdog()


@cocotb.test()
async def test_wdog_shared_replicated(dut):
    """Two stopped links read copies of one replicated frame that holds a replicated
    headroom charge. Only one of them returns the charge early, so the pair's count never
    wraps, XON follows, and the frame's one own return is dropped when its last copy ends.
    A second frame of the same size read by one of the links afterwards is returned early
    in turn."""
    tb = Tb(dut, seed=43)
    tick, limit = 200, 2
    tb.pfc.lossless[0][3] = True
    await tb.start(tick=tick, limit=limit, recovery=1)
    tb.charge_rep(0, 3, 40)
    await tb.run(30)
    assert int(dut.xoff_req.value) >> 3 & 1, "setup: no XOFF on port 0, class 3"
    start = tb.k + 1
    tb.out_stall = [True, True]
    tb.held = [(0, 3, 40, True), (0, 3, 40, True)]
    tb.held_head = [1234, 1234]
    await tb.run(tick * (limit + 2))
    entry = [check_entry(tb, h, start, limit, tick) for h in range(HOSTS)]
    early = [e[1:] for e in tb.hr_out if e[0] > start]
    assert early == [(0, 3, 40, True)], f"early returns {early}"
    xon = [k for k, v in tb.xoff_dut_log[(0, 3)] if not v and k > start]
    assert xon and xon[0] - max(entry) <= XOFF_LATENCY + 1, (
        f"XON {xon[:1]} after drop mode at {entry}")
    assert not int(dut.rep_wrap.value), "the replicated charge was returned twice"

    # Host 0 ends its copy first. The frame's return comes only when host 1 ends the last
    # copy, and it is dropped.
    tb.out_stall = [False, True]
    tb.held = [None, (0, 3, 40, True)]
    await tb.run(50)
    assert len([e for e in tb.hr_out if e[0] > start]) == 1, "host 1 returned the charge again"
    tb.out_stall = [False, False]
    tb.held = [None, None]
    await tb.run(tick + 5)
    mark = tb.k
    tb.release_hr(0, 3, 40, rep=True)
    await tb.run(10)
    assert [e[1:] for e in tb.hr_out if e[0] > mark] == [], "the frame's own return passed"

    # A new frame on a stopped link returns its charge early, and its own return is dropped.
    tb.charge_rep(0, 3, 40)
    await tb.run(10)
    mark = tb.k
    tb.out_stall = [False, True]
    tb.held = [None, (0, 3, 40, True)]
    tb.held_head = [0, 2001]
    await tb.run(tick * (limit + 2))
    assert [e[1:] for e in tb.hr_out if e[0] > mark] == [(0, 3, 40, True)]
    tb.out_stall = [False, False]
    tb.held = [None, None]
    await tb.run(tick + 5)
    mark = tb.k
    tb.release_hr(0, 3, 40, rep=True)
    await tb.run(10)
    assert [e[1:] for e in tb.hr_out if e[0] > mark] == [], "the second frame's return passed"
    await settle(tb)
    assert int(dut.rep_cells.value) == 0, "replicated charges left in the pair's count"
    assert not int(dut.rep_wrap.value), "a replicated charge was returned twice"
    tb.xoff_latencies((0, 3))
    tb.check_watchdog()


@cocotb.test()
async def test_wdog_owed_then_stop_again(dut):
    """Hosts 1 and 0 stop inside copies of one replicated frame R of pair (0, 3), and host 0
    returns R's charge early. Host 0 then reads its copy to the end and its link leaves drop
    mode, while host 1 stays stopped, so R's own return stays owed. Host 0 stops again inside
    a unicast headroom frame U of the same pair. U's headroom must go back early in turn, so
    XON follows the second entry within the PFC latency. When host 1 ends R's last copy and
    host 0 ends U, both own returns are dropped and the accounts are whole."""
    tb = Tb(dut, seed=49)
    tick, limit = 200, 2
    tb.pfc.lossless[0][3] = True
    await tb.start(tick=tick, limit=limit, recovery=1)
    peak = {"cells": 0}

    def watch(tb):
        peak["cells"] = max(peak["cells"], int(dut.hr_early_cells.value))

    tb.charge_rep(0, 3, 40)
    await tb.run(30)
    start = tb.k + 1
    tb.out_stall = [True, True]
    tb.held = [(0, 3, 40, True), (0, 3, 40, True)]
    tb.held_head = [1234, 1234]
    await tb.run(tick * (limit + 2), watch)
    for h in range(HOSTS):
        check_entry(tb, h, start, limit, tick)
    assert [e[1:] for e in tb.hr_out if e[0] > start] == [(0, 3, 40, True)]

    # Host 0 ends its copy of R and leaves drop mode. Host 1 stays stopped inside R.
    tb.out_stall = [False, True]
    tb.held = [None, (0, 3, 40, True)]
    mark = tb.k
    await tb.run(tick * 2, watch)
    assert [e for e in tb.out_events if e[0] > mark and e[1] == 0 and e[2] == "leave"], (
        "setup: host 0's link stayed in drop mode")
    assert int(dut.out_drop.value) >> 1 & 1, "setup: host 1's link left drop mode"

    # U takes headroom, and host 0 stops inside it.
    tb.charge(0, 3, 72, POOL_HEADROOM, hr=True)
    await tb.run(10, watch)
    assert int(dut.xoff_req.value) >> 3 & 1, "setup: no XOFF for U's headroom"
    second = tb.k + 1
    tb.out_stall = [True, True]
    tb.held = [(0, 3, 72, False), (0, 3, 40, True)]
    tb.held_head = [1500, 1234]
    await tb.run(tick * (limit + 2), watch)
    entry = check_entry(tb, 0, second, limit, tick)
    early = [e[1:] for e in tb.hr_out if e[0] > second]
    assert early == [(0, 3, 72, False)], f"early returns after the second stop {early}"
    xon = [k for k, v in tb.xoff_dut_log[(0, 3)] if not v and k > entry]
    assert xon and xon[0] - entry <= XOFF_LATENCY + 1, (
        f"XOFF of pair (0, 3) held while host 0 owes R's return: XON {xon[:1]}, "
        f"drop mode at {entry}")
    assert peak["cells"] == 40 + 72, f"hr_early_cells peaked at {peak['cells']}"

    # Both hosts read again and end their frames. The own returns are dropped.
    tb.out_stall = [False, False]
    tb.held = [None, None]
    await tb.run(tick + 5, watch)
    mark = tb.k
    tb.release_hr(0, 3, 40, rep=True)
    tb.release_hr(0, 3, 72)
    await tb.run(10, watch)
    assert [e[1:] for e in tb.hr_out if e[0] > mark] == [], "an own return passed"
    await settle(tb)
    assert int(dut.hr_early_cells.value) == 0, "cells left in hr_early_cells"
    assert int(dut.rep_cells.value) == 0, "replicated charges left in the pair's count"
    assert not int(dut.rep_wrap.value), "a replicated charge was returned twice"
    assert not int(dut.xoff_req.value), "XOFF left raised"
    tb.xoff_latencies((0, 3))
    tb.check_watchdog()


@cocotb.test()
async def test_wdog_replicated_last_copy(dut):
    """A stopped link reads the last copy of a replicated frame that holds the replicated
    headroom charge of pair (0, 3), while a co-tenant's queue of class 3 drains a frame every
    few cycles. Once the link is in drop mode, XOFF of the pair must fall within the PFC
    latency, so the partner sends the co-tenant's frames again, and the co-tenant's queue
    never enters drop mode."""
    tb = Tb(dut, seed=45)
    tick, limit = 200, 2
    tb.pfc.lossless[0][3] = True
    await tb.start(tick=tick, limit=limit, recovery=1)
    cotenant = 5 * CLASSES + 3
    tb.charge_rep(0, 3, 72)
    tb.add_frames(cotenant, 10000)
    await tb.run(30)

    def drain(tb):
        if tb.k % 5 == 0:
            tb.dequeue(cotenant)

    start = tb.k + 1
    tb.out_stall = [True, False]
    tb.held = [(0, 3, 72, True), None]
    tb.held_head = [777, 0]
    await tb.run(tick * (limit + 2), drain)
    entry = check_entry(tb, 0, start, limit, tick)
    xon = [k for k, v in tb.xoff_dut_log[(0, 3)] if not v and k > start]
    assert xon and xon[0] - entry <= XOFF_LATENCY + 1, (
        f"XOFF of pair (0, 3) held by the stopped link's last copy: XON {xon[:1]}, "
        f"drop mode at {entry}")
    await tb.run(tick * 4, drain)
    assert not tb.drop_seen[cotenant], "the co-tenant's queue entered drop mode"
    assert not int(dut.xoff_req.value) >> 3 & 1, "XOFF of pair (0, 3) raised again"
    tb.out_stall = [False, False]
    tb.held = [None, None]
    await tb.run(tick + 5, drain)
    mark = tb.k
    tb.release_hr(0, 3, 72, rep=True)
    await tb.run(10, drain)
    assert [e[1:] for e in tb.hr_out if e[0] > mark] == [], "the frame's own return passed"
    assert not int(dut.rep_wrap.value), "the replicated charge was returned twice"
    tb.frames[cotenant] = 0
    tb.charged[cotenant].clear()
    await settle(tb)
    tb.check_watchdog()
    dut._log.info("last replicated copy on a stopped link: drop mode %d cycles after the "
                  "stall, XON %d cycles later", entry - start, xon[0] - entry)


@cocotb.test()
async def test_wdog_early_cells(dut):
    """Host 0 stops inside a unicast headroom frame of 72 cells with 50 left to read, and
    host 1 inside the last copy of a replicated frame of 30 cells. From the cycle each early
    return leaves the pools, hr_early_cells must count the frame's cells that are not free,
    a unicast cell being free three cycles after its read, a replicated frame's cells until
    its own return is dropped. No cell may be in a pool and in the count at once, and no cell
    may be out of both before it is free."""
    tb = Tb(dut, seed=46)
    tick, limit = 200, 2
    tb.pfc.lossless[0][1] = True
    tb.pfc.lossless[1][2] = True
    await tb.start(tick=tick, limit=limit, recovery=1)
    tb.charge(0, 1, 72, POOL_HEADROOM, hr=True)
    tb.charge_rep(1, 2, 30)
    await tb.run(20)
    tb.out_stall = [True, True]
    tb.held = [(0, 1, 72, False), (1, 2, 30, True)]
    tb.held_left = [50, 30]
    tb.held_head = [100, 200]
    left_log = []  # host 0's cells left to read, by cycle
    rep_done = {"at": None}  # cycle the replicated frame's own return was dropped
    failures = []

    def check(tb):
        left_log.append(tb.held_left[0] if tb.held[0] else 0)
        pool = int(dut.port_hr_used.value) >> (16 * 1) & 0xFFFF
        rep_pool = int(dut.rep_cells.value) >> (16 * (CLASSES + 2)) & 0xFFFF
        early = int(dut.hr_early_cells.value)
        # Host 0's cells not free: those left to read three cycles ago or later.
        unfree0 = left_log[-3] if len(left_log) >= 3 else 72
        unfree1 = 30 if rep_done["at"] is None else 0
        if pool and rep_pool:
            want = 0
        elif pool:
            want = unfree1
        elif rep_pool:
            want = unfree0
        else:
            want = unfree0 + unfree1
        if early != want and len(failures) < 5:
            failures.append(f"cycle {tb.k}: hr_early_cells {early}, pools hold "
                            f"{pool} + {rep_pool}, cells not free {unfree0} + {unfree1}")

    await tb.run(tick * (limit + 2), check)
    assert not failures, "\n".join(failures)
    assert int(dut.hr_early_cells.value) == 50 + 30, (
        f"hr_early_cells {int(dut.hr_early_cells.value)} with 50 + 30 cells held")

    # Host 0 reads a cell every other cycle to its end, and host 1 ends its copy.
    tb.out_stall = [False, False]
    tb.held[1] = None

    def read(tb):
        if tb.held[0] and tb.k % 2 == 0:
            tb.held_left[0] -= 1
            if tb.held_left[0] == 0:
                tb.held[0] = None
                tb.held_left[0] = None
        check(tb)

    await tb.run(120, read)
    assert tb.held[0] is None, "setup: host 0 did not finish"
    assert not failures, "\n".join(failures)
    assert int(dut.hr_early_cells.value) == 30, "the replicated frame left the count early"

    # The frames' own returns come back and are dropped. The replicated frame's cells then
    # belong to the walker's reclaim count.
    tb.release_hr(0, 1, 72)
    tb.release_hr(1, 2, 30, rep=True)
    await tb.run(3, check)
    rep_done["at"] = tb.k
    await tb.run(20, check)
    assert not failures, "\n".join(failures)
    assert int(dut.hr_early_cells.value) == 0, "cells left in hr_early_cells"
    assert not [e for e in tb.hr_out if e[0] > rep_done["at"] - 3], "an own return passed"
    await tb.run(tick * 2)
    tb.check_watchdog()


@cocotb.test()
async def test_wdog_trickling_output(dut):
    """A host that takes one beat every tick minus ten cycles while it reads a 72-cell
    headroom frame. The link ticks are stalled by the frame, so the output enters drop mode
    within one tick of the limit and XON follows. It stays in drop mode until the frame
    ends, and the frame's own return is dropped."""
    tb = Tb(dut, seed=44)
    tick, limit = 250, 3
    tb.pfc.lossless[0][3] = True
    await tb.start(tick=tick, limit=limit, recovery=1)
    tb.charge(0, 3, 72, POOL_HEADROOM, hr=True)
    await tb.run(20 + tb.rng.randrange(tick))

    def trickle(tb):
        tb.out_stall[0] = (tb.k % (tick - 10)) != 0

    start = tb.k + 1
    tb.held = [(0, 3, 72, False), None]
    await tb.run(tick * (limit + 3), trickle)
    entry = check_entry(tb, 0, start, limit, tick)
    xon = [k for k, v in tb.xoff_dut_log[(0, 3)] if not v and k > entry]
    assert xon and xon[0] - entry <= XOFF_LATENCY, f"XON {xon[:1]} after drop mode at {entry}"
    assert not [e for e in tb.out_events if e[2] == "leave"], "left drop mode while trickling"
    tb.held = [None, None]
    await tb.run(tick + 5, trickle)
    assert [e for e in tb.out_events if e[2] == "leave"], "drop mode kept after the frame"
    mark = tb.k
    tb.release_hr(0, 3, 72)
    await tb.run(10)
    assert not [e for e in tb.hr_out if e[0] > mark], "the frame's own return was passed on"
    await settle(tb)
    tb.xoff_latencies((0, 3))
    tb.check_watchdog()
    dut._log.info("trickling output: drop mode %d cycles after the frame began, XON %d later",
                  entry - start, xon[0] - entry)


@cocotb.test()
async def test_wdog_host_judged_as_one(dut):
    """Design review row 84. Host 0 stops with a frame offered while three of its queues on
    port 0, class 1 hold headroom frames. A queue can reach drop mode by the queue rules up to
    a tick before the link, but once the link is in drop mode the flush scan empties every
    queue of the host and none is judged on its own. A frame enqueued for a fourth queue of
    the host after the link entered drop mode, as a copy decided just before it, is flushed
    at once. XOFF of the pair is high only within (L + 2) T + F cycles of the stop and stays
    low after that while the host is stopped. The host reads again, the link leaves drop
    mode, and a second stop makes one more episode within the same bound."""
    tb = Tb(dut, seed=46)
    tick, limit = 300, 2
    pair = (0, 1)
    tb.pfc.lossless[0][1] = True
    tb.flush_ready_rate = 1.0
    await tb.start(tick=tick, limit=limit, recovery=4)
    queues = [f * CLASSES + 1 for f in (2, 5, 9)]
    late = 11 * CLASSES + 1
    assert all(queue_host(q) == 0 for q in queues + [late])
    episodes = []
    for stop in range(2):
        await tb.run(20 + tb.rng.randrange(tick))
        start = tb.k + 1
        for q in queues:
            for _ in range(3):
                tb.charge(0, 1, 8, POOL_HEADROOM, hr=True, owner=q)
            tb.add_frames(q, 3, charged=True)
        tb.out_stall[0] = True
        await tb.run(12)
        assert tb.pfc.xoff(*pair), "setup: no XOFF on port 0, class 1"
        entry = None
        mark = len(tb.out_events)
        while entry is None and tb.k < start + (limit + 2) * tick:
            await tb.step()
            if tb.out_drop_seen[0]:
                entry = tb.k
        assert entry is not None, "the stopped link never entered drop mode"
        tb.charge(0, 1, 8, POOL_HEADROOM, hr=True, owner=late)
        tb.add_frames(late, 1, charged=True)
        # F: the cells of the host's queues (no link frames here) and one scan for each
        flush = 4 * 3 * 8 + len(queues + [late]) * QUEUES + 4 * tb.flush_delay[1]
        bound = (limit + 2) * tick + flush
        await tb.run(start + bound + 2 * tick - tb.k)
        assert not any(tb.frames[q] for q in queues + [late]), (
            f"queues of the stopped host still hold frames {[tb.frames[q] for q in queues]}")
        assert not tb.pfc.xoff(*pair), "XOFF still high after the host's queues were flushed"
        changes = [k for k, v in tb.xoff_dut_log[pair] if k >= start]
        assert changes and changes[-1] - start <= bound, (
            f"XOFF changed at {changes} after stop {stop} at {start}, bound {bound}")
        judged = [e for e in tb.events if e[0] > entry + 1 and e[2] == "enter"]
        assert not judged, f"queues judged on their own in link drop mode: {judged}"
        episodes.append((start, entry - start, changes[-1] - start))
        # the host reads again and the link leaves drop mode at a tick end
        tb.out_stall[0] = False
        await tb.run(tick + 5)
        assert [e for e in tb.out_events[mark:] if e[1] == 0 and e[2] == "leave"], (
            "the link stayed in drop mode after the host read again")
        await tb.run(4 * tick)  # queues in drop mode leave it
    await settle(tb)
    assert not tb.errors, tb.errors[:5]
    dut._log.info("host judged as one: (stop, link entry, last XOFF change) %s", episodes)


@cocotb.test()
async def test_wdog_link_flush_ends_first(dut):
    """A host link leaves drop mode only after the flushes its drop mode started. Queue Q of
    host 0 (a lossy class, so only the link can flush it) holds frames when host 0 stops. The
    link enters drop mode, the scan offers Q and the flush runs 700 cycles. The host reads
    again at once, so the next tick is not stalled, but the link stays in drop mode until the
    flush has ended and the scan has passed every queue once with no hit. A frame enqueued
    for Q after the link left is never flushed, and every flush is taken while its queue or
    its link is in drop mode."""
    tb = Tb(dut, seed=47)
    tick, limit = 300, 4
    tb.pfc.lossless[0][1] = True
    tb.flush_ready_rate = 1.0
    tb.flush_delay = (700, 700)
    await tb.start(tick=tick, limit=limit, recovery=2)
    q = 2 * CLASSES + 2
    assert queue_host(q) == 0
    tb.add_frames(q, 4, charged=False)
    await tb.run(20 + tb.rng.randrange(tick))
    tb.out_stall[0] = True
    start = tb.k + 1
    entry = None
    while entry is None and tb.k < start + (limit + 2) * tick:
        await tb.step()
        if tb.out_drop_seen[0]:
            entry = tb.k
    assert entry is not None, "the stopped link never entered drop mode"
    await tb.run(QUEUES + 4)
    taken = [k for k, x in tb.flushes if x == q and k >= entry]
    assert taken, "the link's drop mode did not flush the queue"
    tb.out_stall[0] = False
    while tb.out_drop_seen[0] and tb.k < entry + 4 * tick + 700:
        await tb.step()
    leave = tb.k
    assert not tb.out_drop_seen[0], "the link stayed in drop mode after the host read again"
    running = tb.flush_active
    tb.add_frames(q, 1, charged=False)
    await tb.run(max(taken[0] + 720 - tb.k, 0) + 2 * QUEUES)
    later = [k for k, x in tb.flushes if x == q and k > leave]
    assert running is None and tb.frames[q] == 1 and not later, (
        f"link left at {leave} with flush {running} taken at {taken[0]}, queue {q} holds "
        f"{tb.frames[q]} frames, flushes after the leave {later}")
    tb.dequeue(q)
    await settle(tb)
    assert not tb.errors, tb.errors[:5]
    dut._log.info("link flush: entry %d, flush taken %d, link left %d", entry, taken[0], leave)


@cocotb.test()
async def test_wdog_early_bound_restop(dut):
    """Host 0 stops three times, each time inside a 72-cell replicated frame of port 1,
    class 2 whose last copy is held elsewhere and never ends. Each stop puts the link in
    drop mode and each recovery takes it out. The charges of the first two frames go back
    early, which takes both early slots, so the third frame keeps its charge and
    hr_early_cells never passes the stall reserve of 144 cells."""
    tb = Tb(dut, seed=48)
    tick, limit = 200, 2
    tb.pfc.lossless[1][2] = True
    await tb.start(tick=tick, limit=limit, recovery=1)
    peak = {"cells": 0}

    def watch(tb):
        peak["cells"] = max(peak["cells"], int(dut.hr_early_cells.value))

    for stop, head in enumerate((300, 400, 500)):
        tb.charge_rep(1, 2, 72)
        await tb.run(20, watch)
        tb.out_stall[0] = True
        tb.held[0] = (1, 2, 72, True)
        tb.held_left[0] = 72
        tb.held_head[0] = head
        mark = tb.k
        await tb.run(tick * (limit + 2), watch)
        assert out_entries(tb, 0, mark), f"stop {stop}: the link never entered drop mode"
        tb.out_stall[0] = False
        tb.held[0] = None
        tb.held_left[0] = None
        await tb.run(tick + 10, watch)
        assert [e for e in tb.out_events if e[0] > mark and e[2] == "leave"], (
            f"stop {stop}: the link stayed in drop mode")
    early = [e[1:] for e in tb.hr_out if e[1:3] == (1, 2)]
    assert early == [(1, 2, 72, True)] * 2, f"early returns {early}"
    assert peak["cells"] == 144, f"hr_early_cells reached {peak['cells']}, reserve 144"
    assert not tb.errors, tb.errors[:5]


@cocotb.test()
async def test_wdog_slow_link_behind_lossy(dut):
    """Host 0 reads a lossy frame of 72 cells (entry 0, no charge) at one beat every 200
    cycles, with four headroom frames of pair (0, 3) waiting behind it in its output
    (entries 1 to 4). Every tick holds those frames throughout, so the link enters drop
    mode within one tick of the limit. The read engine then discards them, their returns
    pass and XON follows. No early return is made, because the frame being read holds no
    charge, and the link leaves drop mode at the first tick end after the discards. XOFF of
    the pair is high for at most D = (L + 2) T + F cycles from the start of the slow
    reading. Host 1 meanwhile keeps headroom frames in its output in every cycle, but each
    leaves within 150 cycles, so none is held through a tick and host 1 is never judged."""
    tb = Tb(dut, seed=49)
    tick, limit, beat = 250, 2, 200
    pair = (0, 3)
    frames = [3, 12, 7, 11]  # cells of the headroom frames, 300 to 1,500 bytes
    lossy = 72
    tb.pfc.lossless[0][3] = True
    await tb.start(tick=tick, limit=limit, recovery=1)
    for cells in frames:
        tb.charge(0, 3, cells, POOL_HEADROOM, hr=True)
    await tb.run(20 + tb.rng.randrange(tick))
    assert tb.pfc.xoff(*pair), "setup: no XOFF on port 0, class 3"

    start = tb.k + 1
    tb.held = [None, None]
    tb.hr_entries[0] = 0b11110
    discards = []  # cycles of the discards of host 0's waiting frames
    churn = {}  # host 1: entry -> cycle it leaves

    def slow(tb):
        tb.out_stall[0] = tb.k % beat != 0
        tb.out_stall[1] = tb.k % 50 != 0
        # discards of link drop mode, one every four cycles
        if tb.out_drop_seen[0] and tb.hr_entries[0] and tb.k % 4 == 0:
            entry = (tb.hr_entries[0] & -tb.hr_entries[0]).bit_length() - 1
            tb.hr_entries[0] &= ~(1 << entry)
            tb.release_hr(0, 3, frames[entry - 1])
            discards.append(tb.k)
        # host 1: a headroom frame enters every 100 cycles and leaves 150 cycles later
        for entry, leave in list(churn.items()):
            if tb.k >= leave:
                tb.hr_entries[1] &= ~(1 << entry)
                del churn[entry]
        if tb.k % 100 == 0:
            entry = tb.k // 100 % OUTPUT_FRAMES
            tb.hr_entries[1] |= 1 << entry
            churn[entry] = tb.k + 150

    await tb.run(tick * (limit + 4), slow)
    entry = check_entry(tb, 0, start, limit, tick)
    assert len(discards) == len(frames), f"discards {discards} after drop mode at {entry}"
    passed = [e[1:] for e in tb.hr_out if e[0] > start]
    assert passed == [(0, 3, cells, False) for cells in frames], (
        f"returns {passed}, only the discards' own returns expected")
    leaves = [k for k, h, kind in tb.out_events if h == 0 and kind == "leave"]
    assert leaves and leaves[0] <= discards[-1] + tick + 2, (
        f"drop mode of host 0 ended at {leaves[:1]}, last discard at {discards[-1]}")
    assert not out_entries(tb, 1), "host 1 read each headroom frame within a tick and was judged"
    assert not tb.pfc.xoff(*pair), "XOFF held after the discards"
    # F: no queue of host 0 holds frames, its link had taken the lossy frame and the four,
    # and the four wait behind the frame being read
    F = lossy + sum(frames) + len(frames) * (OUTPUT_FRAMES + HOSTS + 4)
    D = (limit + 2) * tick + F
    changes = [k for k, v in tb.xoff_dut_log[pair] if k >= start]
    assert changes and changes[-1] - start <= D, (
        f"XOFF of {pair} last changed {changes[-1:]} cycles, {changes[-1] - start if changes else None} "
        f"after the slow reading began, D {D}")
    tb.hr_entries = [0, 0]
    await settle(tb)
    tb.xoff_latencies(pair)
    tb.check_watchdog()
    dut._log.info("slow link behind a lossy frame: drop mode %d cycles after the slow reading "
                  "began, XON %d cycles after it, D %d", entry - start, changes[-1] - start, D)


@cocotb.test()
async def test_wdog_link_refusals(dut):
    """A lossless frame stays in host 0's output through every tick, as a frame behind
    fifteen jumbo frames does at full rate. While the host takes every beat it is offered,
    or refuses it in one cycle less than half of each tick, the link is never judged. Refused
    in every other cycle, exactly half of each tick, the link enters drop mode within one
    tick of the limit, and it leaves at the first tick end after the frame has gone."""
    tb = Tb(dut, seed=50)
    tick, limit = 300, 2
    tb.pfc.lossless[0][1] = True
    await tb.start(tick=tick, limit=limit, recovery=1)
    await tb.run(tick - tb.k % tick)
    tb.hr_entries[0] = 1 << 5

    def refuse(skip):
        def each(tb):
            # tb.k % tick is the position in its tick of the cycle driven next
            at = tb.k % tick
            tb.out_stall[0] = at % 2 == 0 and at >= skip
        return each

    await tb.run(tick * (limit + 3))
    assert not out_entries(tb, 0), "a host that took every beat was judged stalled"
    await tb.run(tick * (limit + 3), refuse(1))
    assert not out_entries(tb, 0), (
        f"a host that refused {tick // 2 - 1} of {tick} cycles in each tick was judged stalled")
    start = tb.k
    await tb.run(tick * (limit + 2), refuse(0))
    check_entry(tb, 0, start, limit, tick)

    tb.hr_entries[0] = 0
    tb.out_stall[0] = False
    gone = tb.k + 1
    await tb.run(tick + 5)
    leaves = [k for k, h, kind in tb.out_events if h == 0 and kind == "leave"]
    assert leaves and gone < leaves[0] <= gone + tick + 2, (
        f"drop mode ended at {leaves[:1]}, the frame left at {gone}")
    assert not out_entries(tb, 1), "host 1, idle, was judged stalled"
    tb.check_watchdog()
