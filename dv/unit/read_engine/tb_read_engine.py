"""Read engine and host egress against models of the queue manager and cell buffer."""

import os
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

SMALL = os.environ.get("HUM_RE_SMALL", "0") == "1"

# Build figures from the architecture
HOSTS = 2 if SMALL else 4
FUNCS_PER_HOST = 17 if SMALL else 65
FUNCTIONS = HOSTS * FUNCS_PER_HOST
CLASSES = 4 if SMALL else 8
CELLS = 4096 if SMALL else 32768
EGRESS_FRAMES = 8
CELL_BYTES = 128
DATA_W = 1024
KEEP_W = 128
QUEUE_W = 12
CELL_W = 15
RD_LAT = 3
COPY_LAT = 2
RETIRE_LAG = 200  # cycles from a frame's last beat until its context entry retires
POOLS = 3
POOL_SHARED = 1
POOL_HEADROOM = 2
WALKER_QUEUE = 4  # chains the reclaim walker queues ahead of the one it walks
RECLAIM_MAX = (8 + 8) * 72  # chain slots and pending copy ends of the release unit, one jumbo each
# A retire waits at most one cycle for discard releases, after each of the other
# hosts' retires that the round-robin puts ahead of it.
RETIRE_WAIT_BOUND = 2 * HOSTS - 1


def cells_of(length):
    return (length + CELL_BYTES - 1) // CELL_BYTES


def keep_of(length, last):
    tail = length % CELL_BYTES
    if not last or tail == 0:
        return (1 << KEEP_W) - 1
    return (1 << tail) - 1


class Frame:
    def __init__(self, uid, length, cells, tclass, port, pool, hr_frame, ecn, copies):
        self.uid = uid
        self.length = length
        self.cells = cells
        self.tclass = tclass
        self.port = port
        self.pool = pool
        self.hr_frame = hr_frame
        self.ecn = ecn
        self.copies = copies
        self.count = copies  # copy counter in the cell buffer model
        self.hr_seen = False  # an end of the frame carried its headroom flag
        self.freed = False  # chain returned by the copy count
        self.refused = 0  # copies refused at admission, ended in one report
        self.ends_known = 0  # read engine copy ends explained by reads and flushes
        self.ends_seen = 0  # read engine copy ends on the copy port
        self.rep_lossless = False  # every copy is of a lossless pair
        self.queries = 0  # copy count questions about the frame
        self.hr_cycle = None  # cycle of the first end that carried the headroom flag


class Pd:
    def __init__(self, frame, host, func, discard):
        self.frame = frame
        self.host = host
        self.func = func
        self.qid = func * CLASSES + frame.tclass
        self.discard = discard
        self.read_end = False  # last cell read
        self.started = False  # a cell read
        self.start_cycle = None  # cycle of the first cell read
        self.push_cycle = None  # cycle the context took it
        self.left = False  # last beat left the host link
        self.left_cycle = None
        self.hr_frame = None  # headroom mark of this copy when it differs from the frame's
        self.stalled = False  # its lossless occupancy left with its link's drop mode

    def hr(self):
        return self.frame.hr_frame if self.hr_frame is None else self.hr_frame

    def rel_key(self):
        f = self.frame
        return (self.func, f.tclass, f.port, f.pool, len(f.cells))


def held(frame):
    """A unicast discard from MIN or with headroom keeps its charges until its chain
    is freed."""
    return frame.copies <= 1 and (frame.pool != POOL_SHARED or frame.hr_frame)


class CellBuffer:
    """Cell storage, links, copy counters and the free list."""

    def __init__(self, rng):
        self.rng = rng
        cells = list(range(CELLS))
        rng.shuffle(cells)
        self.free = deque(cells)
        self.data = {}
        self.link = {}
        self.owner = {}  # allocated cell -> frame
        self.errors = []

    def alloc(self, n):
        chain = [self.free.popleft() for _ in range(n)]
        for i, ptr in enumerate(chain):
            self.data[ptr] = self.rng.getrandbits(DATA_W)
            self.link[ptr] = chain[i + 1] if i + 1 < n else None
        return chain

    def release(self, ptr, why):
        if ptr not in self.owner:
            self.errors.append(f"{why}: cell {ptr} freed while not allocated")
            return
        del self.owner[ptr]
        self.free.append(ptr)

    def release_chain(self, frame, why):
        for ptr in frame.cells:
            self.release(ptr, why)


class Bench:
    def __init__(self, dut, rng, frames, lengths, copy_prob, discard_prob, hosts,
                 deq_prob, ready_prob, walk_ready_prob, rd_ready_prob, side_ready_prob):
        self.dut = dut
        self.rng = rng
        self.frames_left = frames
        self.lengths = lengths
        self.copy_prob = copy_prob
        self.discard_prob = discard_prob
        self.hosts = hosts
        self.deq_prob = deq_prob
        self.ready_prob = ready_prob
        self.walk_ready_prob = walk_ready_prob
        self.rd_ready_prob = rd_ready_prob
        self.side_ready_prob = side_ready_prob
        self.cb = CellBuffer(rng)
        self.uid = 0
        self.pending = []  # PDs the queue manager model holds
        self.credit = [EGRESS_FRAMES] * HOSTS
        self.presented = None
        self.expect_host = [deque() for _ in range(HOSTS)]
        self.held_seen = 0  # cycles in which a context reported a started headroom frame
        self.beat_index = [0] * HOSTS
        self.walk_rsp = None
        self.rd_rsp = {}
        self.copy_rsp = deque()  # (cycle, last, headroom)
        self.refused_prob = 0.0
        self.hr_prob = 0.3
        self.adm_ends = deque()  # frames whose refused copies are still to be reported
        self.adm_end_offered = None
        self.expect_rel = Counter()
        self.expect_hr = Counter()
        self.got_rel = Counter()
        self.got_hr = Counter()
        # Releases that may have happened by now: a copy is due once its last beat
        # has left the host link or once it was discarded. Headroom is due once the
        # frame's cells are free.
        self.due_rel = Counter()
        self.due_hr = Counter()
        self.cycle = 0
        self.delivered = 0
        self.rd_count = 0
        self.beats = [0] * HOSTS
        self.errors = self.cb.errors
        self.flr = set()  # functions whose waiting frames are discarded
        # Hosts in link drop mode, and the functions really in FLR when a test sets
        # them apart. Discards of other functions are link discards, each reported with
        # its queue and length.
        self.link_hosts = set()
        self.flr_real = None
        self.expect_link = Counter()
        self.got_link = Counter()
        self.held_left_seen = 0
        # Cells read on each host since its last read of a last cell, and their frame
        self.host_read = [0] * HOSTS
        self.host_frame = [None] * HOSTS
        self.dropped = 0
        self.dropped_replicated = 0
        # PCIe credit the grant engine took for frames discarded in a context
        self.expect_refund = [0] * HOSTS
        self.got_refund = [0] * HOSTS
        self.spread = False  # copies of one frame go to distinct hosts
        self.only_func = None  # every new copy goes to this function
        self.unicast_pd = {}  # frame -> its one PD
        self.local_func = None  # every copy goes to this function of its host
        self.host_func = {}  # host -> the function that every copy to it goes to
        self.flushes = deque()  # flushed PDs, offered in cycles no frame wants
        # SHARED unicast discards of each (host, release key) whose accounts came back
        # ahead of their chains, which wait in the release unit for the reclaim walker.
        self.early = Counter()
        # Held chains the walker has taken and not yet reported freed, oldest first.
        self.held_walk = deque()
        self.done_pending = 0  # freed held chains not yet reported
        self.held_done_cycles = []  # cycles the walker reported a held chain freed
        # Replicated frames whose last copy end was a discard that keeps its charge, with
        # their chains at the walker and not yet reported freed, oldest first
        self.last_held = deque()
        # Lossless occupancy taken out for frames of links in drop mode, and the marked
        # releases of those frames
        self.stalls = []  # (cycle, host, PD)
        self.last_left = [None] * HOSTS  # (cycle, PD) of each host's last frame to leave
        self.link_now = set()  # hosts in drop mode in this cycle and the one before
        self.link_prev = set()
        self.due_stall_rel = Counter()
        self.got_stall_rel = Counter()
        self.rep_held = [None] * HOSTS  # first cycle a host held an unmarked copy's charge
        self.last_stop = False  # the walker frees no such chain
        self.last_done_cycles = []
        self.rel_cycles = {}  # release key -> cycles of its releases
        self.flush_wait = 0  # offers a flush has waited behind frames
        self.walker = None  # chains queued in the reclaim walker model, None for random
        self.walker_left = 0  # cells of the chain being walked
        self.walker_held = False  # the chain being walked is held
        self.walker_stop = False  # the walker model frees nothing
        self.watch_retire = False
        self.retire_run = [0] * HOSTS
        self.retire_wait = [0] * HOSTS  # longest wait of an offered retire per host
        self.pool = None  # every frame is charged to this pool
        # In-flight answers: the function asked about moves around the started frames
        # unless a test holds it, and the answer of each host is checked against them.
        self.query_rng = random.Random(rng.random())
        self.query = 0
        self.query_held = False
        self.prev_query = 0
        self.gone = {}  # (host, function) -> cycle its last started frame left the link
        self.hit_rise = [None] * HOSTS  # first cycle each host answered yes

    # FRAME SOURCE
    def new_frame(self):
        length = self.rng.choice(self.lengths)
        if isinstance(length, tuple):
            length = self.rng.randint(*length)
        n = cells_of(length)
        if len(self.cb.free) < n:
            return False
        copies = 1
        refused = 0
        if self.rng.random() < self.copy_prob:
            copies = self.rng.randint(2, min(4, len(self.hosts)) if self.spread else 4)
            if self.rng.random() < self.refused_prob:
                refused = self.rng.randint(1, copies)
        frame = Frame(self.uid, length, self.cb.alloc(n), self.rng.randrange(CLASSES),
                      self.rng.randrange(2 if not SMALL else 1),
                      self.rng.randrange(POOLS) if self.pool is None else self.pool,
                      self.rng.random() < self.hr_prob, self.rng.random() < 0.2, copies)
        self.uid += 1
        for ptr in frame.cells:
            self.cb.owner[ptr] = frame
        frame.data = [self.cb.data[ptr] for ptr in frame.cells]
        frame.refused = refused
        if refused:
            self.adm_ends.append(frame)
        spread = self.rng.sample(self.hosts, copies - refused) if self.spread else None
        for i in range(copies - refused):
            host = spread[i] if spread else self.rng.choice(self.hosts)
            func = host * FUNCS_PER_HOST + self.rng.randrange(FUNCS_PER_HOST)
            while func in self.flr:
                func = host * FUNCS_PER_HOST + self.rng.randrange(FUNCS_PER_HOST)
            if self.only_func is not None:
                func = self.only_func
            if self.local_func is not None:
                func = host * FUNCS_PER_HOST + self.local_func
            if host in self.host_func:
                func = self.host_func[host]
            # A flushed PD names any output, and the read engine must ignore it.
            discard = self.rng.random() < self.discard_prob
            pd = Pd(frame, self.rng.randrange(HOSTS) if discard else host, func, discard)
            self.pending.append(pd)
            if copies == 1:
                self.unicast_pd[frame] = pd
            self.expect_rel[(func, frame.tclass, frame.port, frame.pool, n)] += 1
            if frame.hr_frame and copies == 1:
                self.expect_hr[(frame.port, frame.tclass, n)] += 1
        if frame.hr_frame and copies > 1:
            self.expect_hr[(frame.port, frame.tclass, n)] += 1
        self.frames_left -= 1
        return True

    def add_flushes(self, count, length, func, pool=0, hr_frame=False, copies=1):
        """Frames of one queue that a flush returns, offered behind the frames granted to
        the hosts. Every copy of a replicated frame is flushed from that queue."""
        for _ in range(count):
            frame = self.add_frame(length, pool, hr_frame, copies)
            for _ in range(copies):
                pd = Pd(frame, self.rng.randrange(HOSTS), func, True)
                if copies == 1:
                    self.unicast_pd[frame] = pd
                self.expect_rel[pd.rel_key()] += 1
                self.flushes.append(pd)
            if hr_frame:
                self.expect_hr[(frame.port, frame.tclass, len(frame.cells))] += 1

    def add_frame(self, length, pool, hr_frame, copies, tclass=None):
        frame = Frame(self.uid, length, self.cb.alloc(cells_of(length)),
                      self.rng.randrange(CLASSES) if tclass is None else tclass, 0, pool,
                      hr_frame, False, copies)
        self.uid += 1
        for ptr in frame.cells:
            self.cb.owner[ptr] = frame
        frame.data = [self.cb.data[ptr] for ptr in frame.cells]
        return frame

    def choose_pd(self, flush_ok):
        """The queue manager reads a flushed PD only while the read engine has room."""
        while self.frames_left > 0 and len(self.pending) < 16:
            if not self.new_frame():
                break
        for i, pd in enumerate(self.pending[:8]):
            if pd.func in self.flr:
                pd.discard = True  # the queue manager flushes the function's queues
            if (pd.discard and flush_ok) or (not pd.discard and self.credit[pd.host] > 0):
                return self.pending.pop(i)
        if self.flushes and flush_ok:
            return self.flushes.popleft()
        return None

    def offer_flush(self, flush_ok):
        """A flush takes a dequeue cycle that no frame wants, or one after waiting 15."""
        if not self.flushes or not flush_ok:
            self.flush_wait = 0
            return None
        if self.flush_wait == 15:
            self.flush_wait = 0
            return self.flushes.popleft()
        self.flush_wait += 1
        return None

    # DRIVE ONE CYCLE
    def drive(self):
        dut = self.dut
        if self.presented is None and self.rng.random() < self.deq_prob:
            flush_ok = int(dut.flush_room.value)
            self.presented = self.offer_flush(flush_ok) or self.choose_pd(flush_ok)
        pd = self.presented
        dut.deq_valid.value = int(pd is not None)
        if pd is not None:
            f = pd.frame
            dut.deq_out.value = pd.host
            dut.deq_qid.value = pd.qid
            dut.deq_head.value = f.cells[0]
            dut.deq_len.value = f.length
            dut.deq_port.value = f.port
            dut.deq_pool.value = f.pool
            dut.deq_hr_frame.value = int(pd.hr())
            dut.deq_lossless.value = int(f.rep_lossless)
            dut.deq_ecn.value = int(f.ecn)
            dut.deq_copies.value = f.copies
            dut.deq_discard.value = int(pd.discard)

        mask = 0
        for func in (self.flr if self.flr_real is None else self.flr_real):
            mask |= 1 << func
        dut.flr.value = mask
        dut.link_drop.value = sum(1 << h for h in self.link_hosts)
        self.link_prev, self.link_now = self.link_now, set(self.link_hosts)

        if not self.query_held and self.cycle % 16 == 0:
            started = [pd.func for q in self.expect_host for pd in q if pd.started]
            if started and self.query_rng.random() < 0.8:
                self.query = self.query_rng.choice(started)
            else:
                self.query = self.query_rng.randrange(FUNCTIONS)
        dut.inflight_func.value = self.query

        if self.walk_rsp is not None:
            ptr, tag = self.walk_rsp
            nxt = self.cb.link.get(ptr)
            dut.walk_rsp_valid.value = 1
            dut.walk_rsp_next.value = nxt if nxt is not None else self.rng.randrange(CELLS)
            dut.walk_rsp_tag.value = tag
            self.walk_rsp = None
        else:
            dut.walk_rsp_valid.value = 0

        rsp = self.rd_rsp.pop(self.cycle, None)
        dut.rd_rsp_valid.value = int(rsp is not None)
        if rsp is not None:
            dut.rd_rsp_data.value = rsp[0]
            dut.rd_rsp_tag.value = rsp[1]

        if self.copy_rsp and self.copy_rsp[0][0] == self.cycle:
            _, last, hr = self.copy_rsp.popleft()
            dut.copy_rsp_valid.value = 1
            dut.copy_rsp_last.value = int(last)
            dut.copy_rsp_hr.value = int(hr)
        else:
            dut.copy_rsp_valid.value = 0
            dut.copy_rsp_last.value = 0
            dut.copy_rsp_hr.value = 0

        # Admission reports refused copies at any time after the frame is stored.
        if self.adm_end_offered is None and self.adm_ends and self.rng.random() < 0.3:
            self.adm_end_offered = self.adm_ends.popleft()
        f = self.adm_end_offered
        dut.adm_end_valid.value = int(f is not None)
        if f is not None:
            dut.adm_end_head.value = f.cells[0]
            dut.adm_end_ncells.value = len(f.cells)
            dut.adm_end_copies.value = f.copies
            dut.adm_end_count.value = f.refused
            dut.adm_end_hr.value = int(f.hr_frame)
            dut.adm_end_port.value = f.port
            dut.adm_end_tclass.value = f.tclass

        dut.walk_ready.value = int(self.rng.random() < self.walk_ready_prob)
        dut.rd_ready.value = int(self.rng.random() < self.rd_ready_prob)
        dut.copy_ready.value = int(self.rng.random() < self.side_ready_prob)
        if self.walker is None:
            dut.rcl_ready.value = int(self.rng.random() < self.side_ready_prob)
        else:
            dut.rcl_ready.value = int(len(self.walker) < WALKER_QUEUE)
        if (self.walker is None and self.held_walk and not self.done_pending
                and self.rng.random() < self.side_ready_prob):
            self.done_pending = 1
        dut.rcl_held_done.value = int(self.done_pending > 0)
        # the walker takes a chain of a last end no earlier than the cycle after its count
        last_done = (self.last_held and self.last_held[0][0] < self.cycle and not self.last_stop
                     and self.rng.random() < self.side_ready_prob)
        dut.rcl_last_held_done.value = int(bool(last_done))
        if last_done:
            self.last_held.popleft()
            self.last_done_cycles.append(self.cycle)
        ready = 0
        for h in range(HOSTS):
            if self.rng.random() < self.ready_prob[h]:
                ready |= 1 << h
        dut.m_tready.value = ready

    # SAMPLE ONE CYCLE
    def sample(self):
        dut = self.dut
        v = lambda s: int(s.value)  # noqa: E731
        self.check_inflight(v(dut.inflight_hit))
        self.check_held(dut)
        # A take in the cycle before lets the last cell be read in this one.
        if v(dut.stall_valid):
            self.stall_seen((v(dut.stall_port), v(dut.stall_tclass), v(dut.stall_ncells)))

        if v(dut.deq_valid) and v(dut.deq_ready):
            pd = self.presented
            if not pd.discard:
                pd.push_cycle = self.cycle
                self.credit[pd.host] -= 1
                self.expect_host[pd.host].append(pd)
            else:
                if not held(pd.frame):
                    self.copy_gone(pd)
                pd.frame.ends_known += 1
            self.presented = None

        slots = v(dut.slot_free)
        for h in range(HOSTS):
            if slots >> h & 1:
                self.credit[h] += 1
                if self.credit[h] > EGRESS_FRAMES:
                    self.errors.append(f"host {h}: slot returned twice")

        if v(dut.walk_valid) and v(dut.walk_ready):
            ptr = v(dut.walk_ptr)
            tag = v(dut.walk_tag)
            if ptr not in self.cb.owner:
                self.errors.append(f"walk of free cell {ptr}")
            elif self.cb.link.get(ptr) is None:
                self.errors.append(f"walk past the end of a chain at cell {ptr}")
            self.walk_rsp = (ptr, tag)

        if v(dut.rd_valid) and v(dut.rd_ready):
            ptr = v(dut.rd_ptr)
            tag = v(dut.rd_tag)
            self.rd_count += 1
            frame = self.cb.owner.get(ptr)
            if frame is None:
                self.errors.append(f"read of free cell {ptr}")
                data = 0
            else:
                data = self.cb.data[ptr]
                self.read_started(tag, frame, v(dut.rd_last))
                self.host_read[tag] = 0 if v(dut.rd_last) else self.host_read[tag] + 1
                self.host_frame[tag] = frame
                if v(dut.rd_free) != int(frame.copies == 1):
                    self.errors.append(f"cell {ptr}: free flag with {frame.copies} copies")
                if v(dut.rd_last) != int(ptr == frame.cells[-1]):
                    self.errors.append(f"cell {ptr}: wrong last flag")
                if v(dut.rd_free):
                    self.cb.release(ptr, "read")
                    if v(dut.rd_last) and frame.hr_frame:
                        self.due_hr[(frame.port, frame.tclass, len(frame.cells))] += 1
                elif v(dut.rd_last):
                    self.read_ended(tag, frame)
            self.rd_rsp[self.cycle + RD_LAT] = (data, tag)

        if v(dut.adm_end_valid) and v(dut.adm_end_ready):
            self.adm_end_offered = None

        if v(dut.copy_valid) and v(dut.copy_ready):
            head = v(dut.copy_head)
            frame = self.cb.owner.get(head)
            last = False
            held_end = False
            if frame is None or frame.cells[0] != head:
                self.errors.append(f"copy end for {head}, not an allocated head")
            elif v(dut.copy_count) == 0:
                # A question counts nothing and only reads the headroom flag.
                frame.queries += 1
                if (v(dut.copy_ncells), v(dut.copy_copies), v(dut.copy_hr), v(dut.copy_held)) \
                        != (len(frame.cells), frame.copies, 0, 0):
                    self.errors.append(f"question for {head} with wrong fields")
                if not frame.rep_lossless or frame.copies < 2 or frame.count < 1:
                    self.errors.append(f"question for {head}, frame {frame.uid} is not a "
                                       "lossless replicated frame with a copy out")
            else:
                if v(dut.copy_ncells) != len(frame.cells) or v(dut.copy_copies) != frame.copies:
                    self.errors.append(f"copy end for {head} with wrong ncells or copies")
                mixed = frame.copies > 1 and frame.rep_lossless
                if v(dut.copy_hr) != int(frame.hr_frame) and not mixed:
                    self.errors.append(f"copy end for {head} with headroom flag {v(dut.copy_hr)}")
                frame.count -= v(dut.copy_count)
                if v(dut.copy_hr) and not frame.hr_seen:
                    frame.hr_cycle = self.cycle
                frame.hr_seen = frame.hr_seen or bool(v(dut.copy_hr))
                if not (v(dut.adm_end_valid) and v(dut.adm_end_ready)):
                    frame.ends_seen += 1
                    if frame.ends_seen > frame.ends_known:
                        self.replicated_drop(frame)
                last = frame.count == 0
                if frame.count < 0:
                    self.errors.append(f"frame {frame.uid}: copy counted past zero")
                if v(dut.copy_held) and frame.pool == POOL_SHARED:
                    self.errors.append(f"copy end for {head} keeps a SHARED charge")
                held_end = last and v(dut.copy_held)
                if last:
                    self.cb.release_chain(frame, "copy count")
                    frame.freed = True
                    if frame.hr_frame:
                        self.due_hr[(frame.port, frame.tclass, len(frame.cells))] += 1
            when = self.cycle + COPY_LAT
            if self.copy_rsp:
                when = max(when, self.copy_rsp[-1][0] + 1)
            if frame is not None and held_end:
                self.last_held.append((when, frame))
            self.copy_rsp.append((when, last, frame is not None and frame.hr_seen))

        # Every chain still owed to the walker has left its accounts, so the reclaim
        # count covers the chain handed over and never exceeds the release unit's slots.
        reclaim = v(dut.reclaim_cells)
        if reclaim > RECLAIM_MAX:
            self.errors.append(f"cycle {self.cycle}: reclaim count {reclaim} past "
                               f"{RECLAIM_MAX} cells")
        if (v(dut.rcl_valid) and v(dut.rcl_ready) and not v(dut.rcl_held)
                and reclaim < v(dut.rcl_ncells)):
            self.errors.append(f"cycle {self.cycle}: reclaim count {reclaim} below the "
                               f"{v(dut.rcl_ncells)} cells of the chain handed to the walker")
        if v(dut.rcl_valid) and v(dut.rcl_ready):
            head = v(dut.rcl_head)
            frame = self.cb.owner.get(head)
            if frame is None or frame.cells[0] != head or frame.copies != 1:
                self.errors.append(f"reclaim of {head}, not a unicast head")
            else:
                if v(dut.rcl_ncells) != len(frame.cells):
                    self.errors.append(f"reclaim of {head} with wrong ncells")
                if v(dut.rcl_held) != int(held(frame)):
                    self.errors.append(f"reclaim of {head} with held flag {v(dut.rcl_held)}")
                self.cb.release_chain(frame, "reclaim")
                self.check_drop(self.unicast_pd[frame])
                if held(frame):
                    self.held_walk.append(frame)
                if self.walker is not None:
                    self.walker.append((len(frame.cells), held(frame)))

        # The walker reports each held chain once its cells are free, and its charges
        # may then go back.
        if v(dut.rcl_held_done):
            self.done_pending -= 1
            self.held_done_cycles.append(self.cycle)
            if not self.held_walk:
                self.errors.append(f"cycle {self.cycle}: held chain freed with none out")
            else:
                frame = self.held_walk.popleft()
                self.copy_gone(self.unicast_pd[frame])
                if frame.hr_frame:
                    self.due_hr[(frame.port, frame.tclass, len(frame.cells))] += 1

        # The walker returns one cell per cycle.
        if self.walker is not None and not self.walker_stop:
            if self.walker_left == 0 and self.walker:
                self.walker_left, self.walker_held = self.walker.popleft()
            if self.walker_left > 0:
                self.walker_left -= 1
                if self.walker_left == 0 and self.walker_held:
                    self.done_pending += 1

        if self.watch_retire:
            req = v(dut.u_read_engine.retire_req)
            take = v(dut.u_read_engine.retire_take)
            for h in range(HOSTS):
                if req >> h & 1 and not take >> h & 1:
                    self.retire_run[h] += 1
                    self.retire_wait[h] = max(self.retire_wait[h], self.retire_run[h])
                else:
                    self.retire_run[h] = 0

        if v(dut.rel_valid):
            key = (v(dut.rel_func), v(dut.rel_tclass), v(dut.rel_port), v(dut.rel_pool),
                   v(dut.rel_ncells))
            if v(dut.rel_stall_out):
                self.got_stall_rel[key] += 1
                if self.got_stall_rel[key] > self.due_stall_rel[key]:
                    self.errors.append(f"cycle {self.cycle}: release {key} marked as taken "
                                       "out early with no such copy gone")
            self.got_rel[key] += 1
            self.rel_cycles.setdefault(key, []).append(self.cycle)
            if self.got_rel[key] > self.due_rel[key] and not self.early_release(key):
                self.errors.append(f"cycle {self.cycle}: release {key} before its copy left")
        events = v(dut.link_discard_valid)
        for h in range(HOSTS):
            if events >> h & 1:
                qid = v(dut.link_discard_qid) >> (h * QUEUE_W) & ((1 << QUEUE_W) - 1)
                length = v(dut.link_discard_len) >> (h * 14) & 0x3FFF
                self.got_link[(h, qid, length)] += 1
        if v(dut.refund_valid):
            host = v(dut.refund_host)
            if host >= HOSTS:
                self.errors.append(f"PCIe refund for host {host}")
            else:
                self.got_refund[host] += v(dut.refund_cells)
        if v(dut.hr_valid):
            key = (v(dut.hr_port), v(dut.hr_tclass), v(dut.hr_ncells))
            self.got_hr[key] += 1
            if self.got_hr[key] > self.due_hr[key]:
                self.errors.append(f"cycle {self.cycle}: headroom {key} released early")
            # A held last chain is outside reclaim, so an account of the frame must hold
            # its cells until the walker frees them. A HEADROOM copy holds only the
            # replicated headroom charge.
            for _, frame in self.last_held:
                if (frame.pool == POOL_HEADROOM
                        and key == (frame.port, frame.tclass, len(frame.cells))):
                    self.errors.append(f"cycle {self.cycle}: headroom {key} returned while "
                                       f"frame {frame.uid} is held out of reclaim, so its "
                                       "cells are in no pool")
                    break

        taken = v(dut.m_tvalid) & v(dut.m_tready)
        if taken:
            tdata = v(dut.m_tdata)
            tkeep = v(dut.m_tkeep)
            tlast = v(dut.m_tlast)
            func = v(dut.m_func)
            tclass = v(dut.m_class)
            length = v(dut.m_len)
            ecn = v(dut.m_ecn)
            for h in range(HOSTS):
                if (taken >> h) & 1:
                    self.check_beat(h, tdata >> (h * DATA_W) & ((1 << DATA_W) - 1),
                                    tkeep >> (h * KEEP_W) & ((1 << KEEP_W) - 1),
                                    tlast >> h & 1, func >> (h * 9) & 0x1FF,
                                    tclass >> (h * 3) & 7, length >> (h * 14) & 0x3FFF,
                                    ecn >> h & 1)

    def check_inflight(self, hit):
        """A context answers for the function asked about one cycle earlier. It must
        answer yes while a frame of that function whose first cell was read two or more
        cycles ago has not left its link. It may answer yes for a frame of it that was
        pushed and has not been dropped, and for RETIRE_LAG cycles after one left."""
        func = self.prev_query
        for h in range(HOSTS):
            answer = hit >> h & 1
            if answer and self.hit_rise[h] is None and func == self.query:
                self.hit_rise[h] = self.cycle
            held = [pd for pd in self.expect_host[h] if pd.func == func]
            must = any(pd.started and pd.start_cycle <= self.cycle - 2 for pd in held)
            left = self.gone.get((h, func))
            may = held or (left is not None and self.cycle - left <= RETIRE_LAG)
            if must and not answer:
                self.errors.append(f"cycle {self.cycle}: host {h} holds a started frame "
                                   f"of {func} and answers no")
            if answer and not may:
                self.errors.append(f"cycle {self.cycle}: host {h} answers yes for {func} "
                                   f"with no frame of it")
        self.prev_query = self.query

    def check_held(self, dut):
        """A context reports the frame it is reading while some of its cells are read and its
        last is not, if the frame holds a headroom charge, with that charge's pair and size."""
        valid = int(dut.held_valid.value)
        port = int(dut.held_port.value)
        tclass = int(dut.held_tclass.value)
        ncells = int(dut.held_ncells.value)
        rep = int(dut.held_rep.value)
        left = int(dut.held_left.value)
        head = int(dut.held_head.value)
        for h in range(HOSTS):
            reading = [pd for pd in self.expect_host[h] if pd.started and not pd.read_end]
            if len(reading) > 1:
                self.errors.append(f"cycle {self.cycle}: host {h} reads {len(reading)} frames")
            want = [pd for pd in reading if pd.hr()]
            # A lossless replicated copy without the mark holds its frame's charge once
            # the context knows that the frame has one, which directed tests time.
            may = [pd for pd in reading if not pd.hr() and pd.frame.rep_lossless
                   and pd.frame.copies > 1 and pd.frame.hr_seen]
            got = valid >> h & 1
            if got and may:
                want = may
                self.rep_held[h] = self.rep_held[h] or self.cycle
            if got != bool(want):
                self.errors.append(f"cycle {self.cycle}: host {h} held_valid {got}, the model "
                                   f"{'has' if want else 'has no'} started headroom frame")
                continue
            # A frame is being read from its first read to the read of its last cell.
            got_left = left >> (7 * h) & 0x7F
            frame = self.host_frame[h]
            want_left = len(frame.cells) - self.host_read[h] if self.host_read[h] else 0
            if got_left != want_left:
                self.errors.append(f"cycle {self.cycle}: host {h} held_left {got_left}, "
                                   f"{want_left} cells left to read")
            elif want_left:
                got_head = head >> (CELL_W * h) & ((1 << CELL_W) - 1)
                if got_head != frame.cells[0]:
                    self.errors.append(f"cycle {self.cycle}: host {h} held_head {got_head}, "
                                       f"frame {frame.uid} begins at {frame.cells[0]}")
                self.held_left_seen += 1
            if want:
                f = want[0].frame
                seen = (port >> h & 1, tclass >> (3 * h) & 7, ncells >> (7 * h) & 0x7F,
                        rep >> h & 1)
                expect = (f.port, f.tclass, len(f.cells), int(f.copies > 1))
                if seen != expect:
                    self.errors.append(f"cycle {self.cycle}: host {h} held charge {seen}, "
                                       f"frame {f.uid} holds {expect}")
                self.held_seen += 1

    def copy_gone(self, pd):
        """A copy left the link or was discarded, so its charges may be returned."""
        self.due_rel[pd.rel_key()] += 1
        if pd.stalled:
            self.due_stall_rel[pd.rel_key()] += 1

    def stall_seen(self, key):
        """Lossless occupancy of a MIN or SHARED frame held by a link in drop mode, taken
        out once, oldest frame of the link first. The take was a cycle ago, so a frame
        whose last beat left then still counts, and its release is owed the mark."""
        for h in sorted(self.link_prev):
            held_pds = [pd for pd in self.expect_host[h] if pd.started]
            gone = self.last_left[h]
            if gone is not None and gone[0] == self.cycle - 1:
                held_pds.insert(0, gone[1])
            oldest = [pd for pd in held_pds
                      if not pd.stalled and pd.frame.pool != POOL_HEADROOM]
            if not oldest:
                continue
            pd = oldest[0]
            f = pd.frame
            if (f.port, f.tclass, len(f.cells)) == key:
                pd.stalled = True
                if pd.left:
                    self.due_stall_rel[pd.rel_key()] += 1
                self.stalls.append((self.cycle, h, pd))
                return
        self.errors.append(f"cycle {self.cycle}: occupancy {key} taken out, and it is not "
                           "that of the oldest such frame held by a link in drop mode")

    def read_ended(self, host, frame):
        """Last cell of a replicated copy read for a host."""
        for pd in self.expect_host[host]:
            if pd.frame is frame and pd.read_end:
                continue
            if pd.frame is frame:
                pd.read_end = True
                frame.ends_known += 1
                return
        self.errors.append(f"frame {frame.uid}: last cell read for host {host} with no copy")

    def read_started(self, host, frame, last):
        """A cell of FRAME read for HOST. Copies are read in order, so it belongs to the
        oldest copy of the frame there whose last cell is still to be read."""
        for pd in self.expect_host[host]:
            if pd.frame is frame and not pd.read_end:
                if not pd.started:
                    pd.start_cycle = self.cycle
                pd.started = True

                if last and frame.copies == 1:
                    pd.read_end = True
                return
        self.errors.append(f"frame {frame.uid}: cell read for host {host} with no copy")

    def replicated_drop(self, frame):
        """A copy end that no read or flush explains discards a waiting copy of the frame.
        Copies of one frame on one host are alike, so the newest one is taken."""
        for h in range(HOSTS):
            for pd in reversed(self.expect_host[h]):
                if pd.frame is frame and not pd.started and pd.func in self.flr:
                    self.expect_host[h].remove(pd)
                    frame.ends_known += 1
                    self.dropped += 1
                    self.dropped_replicated += 1
                    self.expect_refund[h] += len(frame.cells)
                    self.link_discard(pd)
                    self.copy_gone(pd)
                    return
        self.errors.append(f"frame {frame.uid}: copy end with no read, flush or waiting copy")

    def early_release(self, key):
        """A SHARED context discard releases its accounts as it leaves the release
        unit's event stage, before its chain reaches the walker. The release must then
        match a waiting SHARED unicast frame of a function in FLR that is not yet
        accounted for."""
        host = key[0] // FUNCS_PER_HOST
        waiting = sum(1 for pd in self.expect_host[host]
                      if pd.rel_key() == key and not pd.started and pd.func in self.flr
                      and pd.frame.copies == 1 and not held(pd.frame))
        if waiting <= self.early[(host, key)]:
            return False
        self.early[(host, key)] += 1
        self.due_rel[key] += 1
        return True

    def check_drop(self, pd):
        """A reclaimed PD that was not flushed must be a waiting frame of an FLR."""
        if pd.discard:
            return
        early = (pd.host, pd.rel_key())
        queue = self.expect_host[pd.host]
        if pd not in queue:
            self.errors.append(f"frame {pd.frame.uid}: dropped after delivery")
            return
        if pd.func not in self.flr:
            self.errors.append(f"frame {pd.frame.uid}: dropped without an FLR")
        if pd.started:
            self.errors.append(f"frame {pd.frame.uid}: discarded after its first read")
        queue.remove(pd)
        self.dropped += 1
        self.expect_refund[pd.host] += len(pd.frame.cells)
        self.link_discard(pd)
        if self.early[early]:
            self.early[early] -= 1
        elif not held(pd.frame):
            self.copy_gone(pd)

    def link_discard(self, pd):
        """A context discard of a function not in FLR is reported as a link discard."""
        real = self.flr if self.flr_real is None else self.flr_real
        if pd.func not in real:
            self.expect_link[(pd.host, pd.qid, pd.frame.length)] += 1

    def check_beat(self, h, data, keep, last, func, tclass, length, ecn):
        self.beats[h] += 1
        if not self.expect_host[h]:
            self.errors.append(f"host {h}: beat with no frame expected")
            return
        pd = self.expect_host[h][0]
        f = pd.frame
        i = self.beat_index[h]
        is_last = i == len(f.cells) - 1
        where = f"host {h} frame {f.uid} beat {i}"
        if data != f.data[i]:
            self.errors.append(f"{where}: data")
        if keep != keep_of(f.length, is_last):
            self.errors.append(f"{where}: tkeep {keep:x}")
        if last != int(is_last):
            self.errors.append(f"{where}: tlast {last}")
        if (func, tclass, length, ecn) != (pd.func, f.tclass, f.length, int(f.ecn)):
            self.errors.append(f"{where}: sideband {(func, tclass, length, ecn)}")
        if is_last:
            pd.left = True
            pd.left_cycle = self.cycle
            self.last_left[h] = (self.cycle, pd)
            self.copy_gone(pd)
            self.gone[(h, pd.func)] = self.cycle
            self.expect_host[h].popleft()
            self.beat_index[h] = 0
            self.delivered += 1
        else:
            self.beat_index[h] = i + 1

    def busy(self):
        return (self.frames_left > 0 or self.pending or self.presented is not None
                or self.flushes
                or self.adm_ends or self.adm_end_offered is not None
                or any(self.expect_host) or self.copy_rsp or self.rd_rsp
                or sum(self.got_rel.values()) < sum(self.expect_rel.values())
                or sum(self.got_hr.values()) < sum(self.expect_hr.values()))


async def reset(dut, clock=True):
    """A run that resets again keeps the clock it started."""
    if clock:
        Clock(dut.clk, 10, unit="ns").start()
    for name in ("deq_valid", "walk_ready", "rd_ready", "copy_ready", "rcl_ready",
                 "walk_rsp_valid", "rd_rsp_valid", "copy_rsp_valid", "copy_rsp_last",
                 "copy_rsp_hr", "adm_end_valid", "m_tready", "flr", "link_drop",
                 "inflight_func", "rcl_held_done", "rcl_last_held_done", "deq_lossless"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def run_bench(bench, limit, window=None):
    """Run until every frame is delivered and released. Returns cycles used."""
    start_reads = start_beats = None
    while bench.busy():
        bench.drive()
        await Timer(1, unit="ns")
        bench.sample()
        if bench.errors:
            break
        bench.cycle += 1
        if window and bench.cycle == window[0]:
            start_reads, start_beats = bench.rd_count, list(bench.beats)
        if window and bench.cycle == window[1]:
            bench.rate_reads = (bench.rd_count - start_reads) / (window[1] - window[0])
            bench.rate_beats = [(b - s) / (window[1] - window[0])
                                for b, s in zip(bench.beats, start_beats)]
        assert bench.cycle < limit, f"no progress: {bench.delivered} delivered"
        await FallingEdge(bench.dut.clk)
    assert not bench.errors, "\n".join(bench.errors[:10])

    # Let the last releases drain, then check the totals.
    for _ in range(20):
        bench.drive()
        await Timer(1, unit="ns")
        bench.sample()
        bench.cycle += 1
        await FallingEdge(bench.dut.clk)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert bench.got_rel == bench.expect_rel, "account releases differ from the model"
    assert bench.got_hr == bench.expect_hr, "headroom releases differ from the model"
    assert len(bench.cb.free) == CELLS, f"{CELLS - len(bench.cb.free)} cells not returned"
    assert bench.credit == [EGRESS_FRAMES] * HOSTS, f"slot credits {bench.credit}"
    assert bench.got_refund == bench.expect_refund, \
        f"PCIe refunds {bench.got_refund}, cells of discarded frames {bench.expect_refund}"
    assert bench.got_link == bench.expect_link, \
        f"link discard events {dict(+bench.got_link)}, model {dict(+bench.expect_link)}"
    assert not +bench.early, f"accounts released for chains never returned: {+bench.early}"
    assert not bench.held_walk, f"{len(bench.held_walk)} held chains never reported freed"
    assert not bench.last_held, f"{len(bench.last_held)} held last chains never reported freed"
    assert bench.got_stall_rel == bench.due_stall_rel, \
        f"marked releases {dict(+bench.got_stall_rel)}, stalled copies {dict(+bench.due_stall_rel)}"
    reclaim = int(bench.dut.reclaim_cells.value)
    assert reclaim == 0, f"reclaim count {reclaim} with every chain returned"
    return bench.cycle


def make(dut, seed, **kw):
    rng = random.Random(seed)
    args = dict(frames=400, lengths=[64, 129, (60, 600), (60, 9216)], copy_prob=0.0,
                discard_prob=0.0, hosts=list(range(HOSTS)), deq_prob=1.0,
                ready_prob=[1.0] * HOSTS, walk_ready_prob=1.0, rd_ready_prob=1.0,
                side_ready_prob=1.0)
    args.update(kw)
    return Bench(dut, rng, **args)


@cocotb.test()
async def unicast_mixed(dut):
    """Mixed lengths to every host with random host backpressure."""
    await reset(dut)
    bench = make(dut, 1, frames=600, ready_prob=[0.9, 0.5, 1.0, 0.3][:HOSTS],
                 deq_prob=0.8)
    await run_bench(bench, 200000)


@cocotb.test()
async def replicated_and_discarded(dut):
    """Replicated copies, flushed PDs and slow cell buffer handshakes."""
    await reset(dut)
    bench = make(dut, 2, frames=600, copy_prob=0.4, discard_prob=0.25,
                 ready_prob=[0.7] * HOSTS, walk_ready_prob=0.8, rd_ready_prob=0.9,
                 side_ready_prob=0.6)
    await run_bench(bench, 300000)


@cocotb.test()
async def stalled_host(dut):
    """One host stops for a long stretch while the others keep streaming."""
    await reset(dut)
    ready = [1.0] * HOSTS
    ready[0] = 0.05
    bench = make(dut, 3, frames=300, copy_prob=0.2, discard_prob=0.1, ready_prob=ready)
    await run_bench(bench, 400000)
    assert bench.held_seen, "no context ever reported a started headroom frame"
    dut._log.info("cycles with a started headroom frame reported: %d", bench.held_seen)


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset in mid-traffic leaves nothing behind, and traffic then runs clean."""
    await reset(dut)
    bench = make(dut, 7, frames=400, copy_prob=0.3, discard_prob=0.2,
                 ready_prob=[0.6] * HOSTS)
    for _ in range(700):
        bench.drive()
        await Timer(1, unit="ns")
        bench.sample()
        bench.cycle += 1
        await FallingEdge(dut.clk)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert bench.rd_count > 0 and bench.frames_left > 0, "reset did not land in traffic"

    # The PD offered when the reset lands stays offered through it, as from a queue
    # manager on another reset. It is withdrawn once the reset ends, as both units
    # then start empty.
    dut.rst_n.value = 0
    for _ in range(3):
        await Timer(1, unit="ns")
        for name in ("deq_ready", "walk_valid", "rd_valid", "copy_valid", "rcl_valid",
                     "rel_valid", "hr_valid", "m_tvalid", "slot_free"):
            assert int(getattr(dut, name).value) == 0, f"{name} active in reset"
        await FallingEdge(dut.clk)
    for name in ("deq_valid", "walk_rsp_valid", "rd_rsp_valid", "copy_rsp_valid",
                 "adm_end_valid", "rcl_held_done"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 1

    bench = make(dut, 8, frames=300, copy_prob=0.3, discard_prob=0.2,
                 ready_prob=[0.8] * HOSTS)
    await run_bench(bench, 200000)


@cocotb.test()
async def flr_drops_waiting_frames(dut):
    """Waiting frames of functions in FLR are dropped, and started ones finish."""
    await reset(dut)
    ready = [1.0] * HOSTS
    ready[1] = 0.0
    bench = make(dut, 9, frames=400, discard_prob=0.05, ready_prob=ready,
                 lengths=[(600, 2000)])
    orig_drive = bench.drive

    # Host 1 stalls with its context full, half of its functions enter FLR, and the
    # host then drains.
    def drive():
        if bench.cycle == 600:
            bench.flr = {FUNCS_PER_HOST + local for local in range(0, FUNCS_PER_HOST, 2)}
        if bench.cycle == 1500:
            bench.ready_prob[1] = 0.5
        orig_drive()

    bench.drive = drive
    await run_bench(bench, 300000)
    dut._log.info("FLR dropped %d waiting frames", bench.dropped)
    assert bench.dropped > 0, "the FLR dropped no waiting frame"


@cocotb.test()
async def flr_discards_behind_stalled_frame(dut):
    """Host 1 stops for good inside a frame. Frames of functions that then enter FLR and
    wait behind it, unicast and replicated, are discarded with the host still stopped,
    and only frames already started stay. Releases, cells and slots are checked when
    the host drains."""
    await reset(dut)
    ready = [1.0] * HOSTS
    ready[1] = 0.0
    bench = make(dut, 14, frames=300, copy_prob=0.3, discard_prob=0.02, ready_prob=ready,
                 lengths=[(300, 3000)])
    bench.spread = True
    await step_bench(bench, 600)
    # Every other waiting frame's function enters FLR, so kept frames sit between them.
    waiting = [pd for pd in bench.expect_host[1] if not pd.started]
    assert len(waiting) >= 4, f"setup: {len(waiting)} frames wait in host 1"
    bench.flr = {pd.func for pd in waiting[::2]}
    await step_bench(bench, 200)
    left = [pd.frame.uid for pd in bench.expect_host[1]
            if not pd.started and pd.func in bench.flr]
    dut._log.info("%d frames of host 1 discarded behind its stalled frame, %d of them "
                  "replicated copies, %d cells of PCIe credit refunded", bench.dropped,
                  bench.dropped_replicated, bench.got_refund[1])
    assert not left, f"frames {left} of functions in FLR still wait behind a stalled frame"
    assert bench.dropped_replicated > 0, "setup: no replicated copy was discarded"
    assert bench.beats[1] == 0, "host 1 took a beat while stopped"
    bench.ready_prob[1] = 0.6
    await run_bench(bench, 300000)


@cocotb.test()
async def flr_push_in_lookup_cycle(dut):
    """Every PD queue entry of host 0 last held a frame of A, and A is in FLR. A frame of G
    is pushed into the entry that the discard scan looks up in that very cycle. The lookup
    saw A's old PD, so G's frame must not be discarded."""
    await reset(dut)
    a, g = 3, 5
    bench = make(dut, 15, frames=16, lengths=[64], hosts=[0])
    bench.only_func = a
    await run_bench(bench, 20000)
    assert bench.delivered == 16, f"setup: {bench.delivered} frames of A delivered"

    bench.flr = {a}
    bench.deq_prob = 0.0
    await step_bench(bench, 4)
    bench.only_func = g
    bench.frames_left = 1
    context = dut.u_read_engine.g_context[0].u_context
    for _ in range(64):
        if int(context.scan_idx.value) == int(context.pdq_wr_idx.value):
            break
        await step_bench(bench, 1)
    else:
        raise AssertionError("setup: the scan never reached the write index")
    bench.presented = bench.choose_pd(1)
    assert bench.presented.func == g, "setup: the frame pushed is not G's"
    await step_bench(bench, 1)
    assert bench.presented is None, "setup: G's frame was not pushed in the lookup cycle"
    await run_bench(bench, 20000)
    assert bench.dropped == 0, f"{bench.dropped} frames discarded"
    assert bench.delivered == 17, "G's frame was not delivered"


@cocotb.test()
async def rate_129_bytes(dut):
    """129-byte frames spread over the hosts need 0.93 cell reads per cycle."""
    await reset(dut)
    bench = make(dut, 4, frames=3000, lengths=[129])
    await run_bench(bench, 100000, window=(200, 2500))
    dut._log.info("129-byte frames: %.3f cell reads per cycle", bench.rate_reads)
    assert bench.rate_reads >= 0.93, f"{bench.rate_reads:.3f} reads per cycle"


@cocotb.test()
async def rate_jumbo_one_host(dut):
    """One host streaming jumbo frames takes one cell per cycle."""
    await reset(dut)
    bench = make(dut, 5, frames=60, lengths=[9216], hosts=[0])
    await run_bench(bench, 100000, window=(100, 4000))
    dut._log.info("jumbo frames on one host: %.3f beats per cycle", bench.rate_beats[0])
    assert bench.rate_beats[0] >= 0.99, f"{bench.rate_beats[0]:.3f} beats per cycle"


@cocotb.test()
async def rate_64_bytes_one_host(dut):
    """64-byte frames to one host, limited by the slot round trip."""
    await reset(dut)
    bench = make(dut, 6, frames=3000, lengths=[64], hosts=[0])
    await run_bench(bench, 100000, window=(200, 2500))
    dut._log.info("64-byte frames on one host: %.3f frames per cycle", bench.rate_beats[0])
    assert bench.rate_beats[0] >= 0.83, f"{bench.rate_beats[0]:.3f} frames per cycle"


@cocotb.test()
async def held_frames_keep_charges(dut):
    """Frames waiting in a stopped host's output keep their charges until they leave."""
    await reset(dut)
    ready = [1.0] * HOSTS
    ready[0] = 0.0
    bench = make(dut, 10, frames=200, lengths=[64, 100], copy_prob=0.3, hosts=[0],
                 ready_prob=ready)

    # Host 0 holds tready low until its output is full and the reads have stopped.
    for _ in range(400):
        bench.drive()
        await Timer(1, unit="ns")
        bench.sample()
        bench.cycle += 1
        await FallingEdge(dut.clk)
    assert not bench.errors, "\n".join(bench.errors[:10])
    # One-cell frames, so the output holds one frame per beat.
    read = [pd for pd in bench.expect_host[0]
            if pd.read_end or (pd.frame.copies == 1 and pd.frame.cells[0] not in bench.cb.owner)]
    dut._log.info("%d frames read and waiting in the host output", len(read))
    assert len(read) >= 6, f"only {len(read)} frames read before the host stopped"
    assert bench.beats[0] == 0, "host 0 took a beat with tready low"
    assert sum(bench.got_rel.values()) == 0, f"{sum(bench.got_rel.values())} early releases"
    # Headroom goes back as soon as a frame's cells are free, held or not.
    assert bench.got_hr == bench.due_hr, \
        f"headroom {sum(bench.got_hr.values())} returned, {sum(bench.due_hr.values())} due"

    # The host then drains, and every charge returns as its frame leaves.
    bench.ready_prob[0] = 0.5
    await run_bench(bench, 200000)
    assert sum(bench.got_rel.values()) == sum(bench.expect_rel.values())


async def step_bench(bench, cycles):
    for _ in range(cycles):
        bench.drive()
        await Timer(1, unit="ns")
        bench.sample()
        bench.cycle += 1
        await FallingEdge(bench.dut.clk)
    assert not bench.errors, "\n".join(bench.errors[:10])


@cocotb.test()
async def refused_copy_reports(dut):
    """Copies refused at admission end in one report on the copy counter, among read and
    flushed copies of the same frames."""
    await reset(dut)
    bench = make(dut, 12, frames=500, copy_prob=0.6, discard_prob=0.15,
                 ready_prob=[0.8] * HOSTS, side_ready_prob=0.6)
    bench.refused_prob = 0.5
    await run_bench(bench, 300000)


@cocotb.test()
async def headroom_at_last_count(dut):
    """Headroom of a replicated frame returns at the copy count that frees its cells,
    while one of its copies still waits in a stalled host's output."""
    await reset(dut)
    ready = [1.0] * HOSTS
    ready[0] = 0.0
    bench = make(dut, 13, frames=80, lengths=[64, 100], copy_prob=1.0, hosts=[0, 1],
                 ready_prob=ready)
    bench.hr_prob = 1.0
    await step_bench(bench, 800)
    held = {pd.frame.uid for pd in bench.expect_host[0] if pd.read_end and pd.frame.freed}
    dut._log.info("%d replicated frames freed with a copy held in host 0", len(held))
    assert held, "no frame was freed while a copy waited in the stalled host"
    assert bench.got_hr == bench.due_hr, \
        f"headroom {sum(bench.got_hr.values())} returned, {sum(bench.due_hr.values())} due"
    assert sum(bench.got_hr.values()) >= len(held), "headroom waited for the stalled host"
    bench.ready_prob[0] = 0.7
    await run_bench(bench, 200000)


@cocotb.test()
async def inflight_headroom_copy(dut):
    """Host 0 is stopped inside a replicated HEADROOM copy of function F, whose other
    copies go to host 1 under another function. Host 0 reports F from two cycles after
    the first PD of F is pushed, through the first cell read and for as long as it is
    stopped, host 1 never does, and the report ends once every copy has left and
    retired."""
    await reset(dut)
    ready = [1.0] * HOSTS
    ready[0] = 0.0
    bench = make(dut, 16, frames=6, lengths=[(1500, 3000)], copy_prob=1.0, hosts=[0, 1],
                 ready_prob=ready)
    bench.spread = True
    bench.hr_prob = 1.0
    bench.pool = 2  # HEADROOM
    bench.local_func = 5
    bench.query = 5
    bench.query_held = True
    await step_bench(bench, 600)
    first = next(pd for pd in bench.expect_host[0] if pd.started)
    assert first.frame.copies > 1 and first.frame.pool == 2, "setup: not a HEADROOM copy"
    assert not first.read_end and bench.beats[0] == 0, "setup: host 0 not stopped mid-frame"
    dut._log.info("first PD pushed in cycle %d, first cell read in cycle %d, reported from "
                  "cycle %s", first.push_cycle, first.start_cycle, bench.hit_rise[0])
    assert bench.hit_rise[0] == first.push_cycle + 2, "in-flight report late or early"
    assert bench.hit_rise[1] is None, "host 1 reported another function's frame"
    assert int(dut.inflight_hit.value) & 1, "host 0 dropped the report while stopped"

    bench.ready_prob[0] = 0.5
    await run_bench(bench, 100000)
    await step_bench(bench, 4)
    assert int(dut.inflight_hit.value) == 0, "a report stays after every frame retired"


async def host0_steady(dut, seed):
    """Host 1 stops inside a jumbo frame of function F with its context full of F's
    jumbo frames, and host 0 then streams 64-byte frames back to back."""
    await reset(dut)
    ready = [1.0] * HOSTS
    ready[1] = 0.0
    bench = make(dut, seed, frames=EGRESS_FRAMES, lengths=[9216], hosts=[1],
                 ready_prob=ready)
    f = FUNCS_PER_HOST + 3
    bench.host_func = {1: f}
    bench.walker = deque()
    await step_bench(bench, 150)
    assert not bench.pending and len(bench.expect_host[1]) == EGRESS_FRAMES, \
        "setup: host 1 does not hold a full context"
    bench.hosts = [0]
    bench.lengths = [64]
    bench.frames_left = 4000
    await step_bench(bench, 300)
    return bench, f


async def measure_host0(bench, cycles):
    """Frames per cycle that host 0 delivers over CYCLES, with its retires watched."""
    start = bench.delivered
    bench.watch_retire = True
    await step_bench(bench, cycles)
    bench.watch_retire = False
    return (bench.delivered - start) / cycles


@cocotb.test()
async def flr_jumbo_discards_retire_wait(dut):
    """Host 1 is stopped with seven jumbo frames of F waiting behind its stalled frame
    when F enters FLR. The read context discards them while the reclaim walker frees
    one cell per cycle, and host 0's retires of back-to-back 64-byte frames wait no
    longer than the bound, at the 64-byte frame rate."""
    bench, f = await host0_steady(dut, 17)
    bench.flr = {f}
    rate = await measure_host0(bench, 1200)
    waiting = [pd for pd in bench.expect_host[1] if not pd.started]
    dut._log.info("%d jumbo frames discarded, host 0 at %.3f frames per cycle, longest "
                  "retire wait %d cycles (bound %d)", bench.dropped, rate,
                  bench.retire_wait[0], RETIRE_WAIT_BOUND)
    assert not waiting, f"{len(waiting)} frames of F still wait in host 1"
    assert bench.dropped == EGRESS_FRAMES - 1, f"setup: {bench.dropped} frames discarded"
    assert bench.retire_wait[0] <= RETIRE_WAIT_BOUND, \
        f"host 0 retire waited {bench.retire_wait[0]} cycles"
    assert rate >= 0.83, f"host 0 at {rate:.3f} frames per cycle"
    bench.ready_prob[1] = 1.0
    await run_bench(bench, 100000)


@cocotb.test()
async def flush_jumbo_retire_wait(dut):
    """A flush returns 40 jumbo frames of a queue of F while host 0 streams 64-byte
    frames back to back and the reclaim walker frees one cell per cycle. The flush
    waits for room, and host 0's retires wait no longer than the bound."""
    bench, f = await host0_steady(dut, 18)
    bench.add_flushes(40, 9216, f)
    rate = await measure_host0(bench, 1500)
    dut._log.info("%d of 40 flushed PDs taken, host 0 at %.3f frames per cycle, "
                  "longest retire wait %d cycles (bound %d)", 40 - len(bench.flushes),
                  rate, bench.retire_wait[0], RETIRE_WAIT_BOUND)
    assert len(bench.flushes) < 40, "setup: the flush never started"
    assert bench.retire_wait[0] <= RETIRE_WAIT_BOUND, \
        f"host 0 retire waited {bench.retire_wait[0]} cycles"
    assert rate >= 0.83, f"host 0 at {rate:.3f} frames per cycle"
    bench.ready_prob[1] = 1.0
    await run_bench(bench, 200000)


@cocotb.test()
async def link_drop_discards(dut):
    """Host 1 stops inside a frame and its link enters drop mode, with no function in
    FLR. Its waiting frames, unicast and replicated, are discarded, and each discard is
    reported once on host 1 with its queue and length, which also returns its RX
    descriptor. Frames of host 0 are never reported. The link then leaves drop mode and
    the host drains."""
    await reset(dut)
    ready = [1.0] * HOSTS
    ready[1] = 0.0
    bench = make(dut, 23, frames=300, copy_prob=0.3, discard_prob=0.02, ready_prob=ready,
                 lengths=[(300, 3000)])
    bench.spread = True
    bench.flr_real = set()
    await step_bench(bench, 600)
    waiting = [pd for pd in bench.expect_host[1] if not pd.started]
    assert len(waiting) >= 4, f"setup: {len(waiting)} frames wait in host 1"
    # New frames go to host 0 only while host 1 is in drop mode.
    bench.hosts = [0]
    bench.copy_prob = 0.0
    bench.link_hosts = {1}
    bench.flr = set(range(FUNCS_PER_HOST, 2 * FUNCS_PER_HOST))
    await step_bench(bench, 200)
    left = [pd.frame.uid for pd in bench.expect_host[1] if not pd.started]
    dut._log.info("%d frames of host 1 discarded in link drop mode, %d of them replicated "
                  "copies, %d link discard events", bench.dropped, bench.dropped_replicated,
                  sum(bench.got_link.values()))
    assert not left, f"frames {left} still wait behind the stopped frame in drop mode"
    assert bench.dropped_replicated > 0, "setup: no replicated copy was discarded"
    assert sum(bench.got_link.values()) == bench.dropped > 0, \
        f"{sum(bench.got_link.values())} link discard events for {bench.dropped} discards"
    assert all(h == 1 for h, _, _ in bench.got_link), "a link discard reported on host 0"
    bench.link_hosts = set()
    bench.flr = set()
    bench.hosts = list(range(HOSTS))
    bench.copy_prob = 0.3
    bench.ready_prob[1] = 0.6
    await run_bench(bench, 300000)
    assert bench.held_left_seen > 0, "setup: no frame was read"


@cocotb.test()
async def held_discards_wait_for_walker(dut):
    """Flushed unicast frames from the MIN pool and with headroom keep their charges
    while the walker holds their chains, which it does not free, and the SHARED frames
    flushed ahead of them release at once. Each held charge goes back only after the
    walker reports its chain freed, and none of the held cells is counted as returning."""
    await reset(dut)
    bench = make(dut, 31, frames=0)
    bench.walker = deque()
    bench.walker_stop = True
    f = 2
    bench.add_flushes(2, 1000, f, pool=POOL_SHARED)
    bench.add_flushes(2, 9216, f, pool=0)
    bench.add_flushes(1, 3000, f, pool=2, hr_frame=True)
    await step_bench(bench, 400)
    shared = sum(n for k, n in bench.got_rel.items() if k[3] == POOL_SHARED)
    held_rel = sum(n for k, n in bench.got_rel.items() if k[3] != POOL_SHARED)
    reclaim = int(dut.reclaim_cells.value)
    dut._log.info("walker stopped: %d SHARED and %d held releases, %d headroom returns, "
                  "%d held chains out, reclaim count %d", shared, held_rel,
                  sum(bench.got_hr.values()), len(bench.held_walk), reclaim)
    assert not bench.flushes and len(bench.walker) == WALKER_QUEUE, "setup: flushes not taken"
    assert shared == 2, f"{shared} SHARED releases with their chains at the walker"
    assert held_rel == 0, f"{held_rel} MIN or HEADROOM releases before their cells are free"
    assert not bench.got_hr, f"headroom returned before the cells are free: {dict(bench.got_hr)}"
    assert reclaim == 0, f"reclaim count {reclaim} with only held chains left"
    bench.walker_stop = False
    await run_bench(bench, 20000)
    assert len(bench.held_done_cycles) == 3, f"{len(bench.held_done_cycles)} held chains freed"


@cocotb.test()
async def replicated_last_discard_waits_for_walker(dut):
    """Both copies of a replicated MIN frame and of a replicated SHARED frame are flushed,
    with the walker holding every chain of a last copy end. The first MIN discard releases
    its charge once its count answers, because the other copy still covers the cells. The
    second one drops the last hold, so its charge goes back only after the walker reports
    the chain freed. Both SHARED discards release at once."""
    await reset(dut)
    bench = make(dut, 41, frames=0)
    bench.last_stop = True
    f = 3
    bench.add_flushes(1, 9216, f, pool=0, copies=2)
    bench.add_flushes(1, 2000, f, pool=POOL_SHARED, copies=2)
    await step_bench(bench, 400)
    shared = sum(n for k, n in bench.got_rel.items() if k[3] == POOL_SHARED)
    held_rel = sum(n for k, n in bench.got_rel.items() if k[3] != POOL_SHARED)
    dut._log.info("walker stopped: %d SHARED and %d MIN releases, %d held last chains out",
                  shared, held_rel, len(bench.last_held))
    assert not bench.flushes, "setup: flushes not taken"
    assert shared == 2, f"{shared} SHARED releases of two discarded copies"
    assert held_rel == 1, (f"{held_rel} MIN releases with the frame's last chain at the walker, "
                           "one expected")
    assert len(bench.last_held) == 1, f"{len(bench.last_held)} held last chains at the walker"
    bench.last_stop = False
    await run_bench(bench, 20000)
    key = next(k for k in bench.got_rel if k[3] != POOL_SHARED)
    assert len(bench.last_done_cycles) == 1
    assert bench.rel_cycles[key][1] > bench.last_done_cycles[0], (
        f"last MIN release at cycle {bench.rel_cycles[key][1]}, chain freed at "
        f"{bench.last_done_cycles[0]}")


@cocotb.test()
async def replicated_discard_behind_stalled_copy(dut):
    """A 72-cell MIN frame is copied to a function on host 1 and to F. Host 1 stops while
    it reads its copy, and F's copy is then flushed. F's charge goes back while host 1
    stays stopped, because host 1's copy still holds the frame, so an FLR of F never waits
    for another host's stall."""
    await reset(dut)
    ready = [1.0] * HOSTS
    ready[1] = 0.0
    bench = make(dut, 42, frames=0, ready_prob=ready)
    f = 2
    g = FUNCS_PER_HOST + 2
    frame = bench.add_frame(9216, 0, False, 2)
    read = Pd(frame, 1, g, False)
    bench.pending.append(read)
    bench.expect_rel[read.rel_key()] += 1
    await step_bench(bench, 200)
    assert read.started and not read.read_end, "setup: host 1 is not stopped mid-frame"
    flushed = Pd(frame, 0, f, True)
    bench.expect_rel[flushed.rel_key()] += 1
    bench.flushes.append(flushed)
    await step_bench(bench, 300)
    assert not bench.flushes, "setup: the flush was not taken"
    got = bench.got_rel[flushed.rel_key()]
    dut._log.info("F's copy flushed behind a stopped copy on host 1: %d releases of F", got)
    assert bench.beats[1] == 0 and not read.read_end, "setup: host 1 went on"
    assert got == 1, "F's charge waits for host 1, whose copy still holds the frame"
    bench.ready_prob[1] = 1.0
    await run_bench(bench, 20000)


@cocotb.test()
async def replicated_headroom_last_discard(dut):
    """A 72-cell frame with a replicated headroom charge has HEADROOM copies for G on
    host 1 and for F. G's copy is read, and F's copy is then flushed, which ends the
    frame. The charge is the only account that holds the cells, so from the count until
    the walker frees the chain the cells must stay in reclaim or the charge must stay
    up. The walker holds every chain of a last end meanwhile."""
    await reset(dut)
    bench = make(dut, 43, frames=0)
    bench.last_stop = True
    f = 2
    g = FUNCS_PER_HOST + 2
    frame = bench.add_frame(9216, POOL_HEADROOM, True, 2)
    key = (frame.port, frame.tclass, len(frame.cells))
    bench.expect_hr[key] += 1
    read = Pd(frame, 1, g, False)
    bench.pending.append(read)
    bench.expect_rel[read.rel_key()] += 1
    await step_bench(bench, 300)
    assert read.read_end and frame.count == 1, "setup: G's copy not read and counted"
    flushed = Pd(frame, 0, f, True)
    bench.expect_rel[flushed.rel_key()] += 1
    bench.flushes.append(flushed)
    await step_bench(bench, 300)
    assert not bench.flushes and frame.count == 0, "setup: F's copy not flushed and counted"
    held_out = len(bench.last_held)
    dut._log.info("last end of a HEADROOM frame: chain held out of reclaim %d, headroom "
                  "returned %d", held_out, bench.got_hr[key])
    assert not (held_out and bench.got_hr[key]), "the frame's cells are in no pool"
    bench.last_stop = False
    await run_bench(bench, 20000)
    assert bench.got_hr[key] == 1


async def stopped_copy(dut, seed, g_first, charged):
    """Frame R has a MIN copy for F on host 0, decided ahead of the frame's replicated
    charge and so without the headroom mark, and a copy for G on host 1 that carries the
    mark when CHARGED. Host 0 stops inside F's copy and its link enters drop mode, after
    G's copy was counted when G_FIRST, and before it otherwise."""
    await reset(dut)
    ready = [1.0] * HOSTS
    ready[0] = 0.0
    ready[1] = 1.0 if g_first else 0.0
    bench = make(dut, seed, frames=0, ready_prob=ready)
    bench.flr_real = set()
    frame = bench.add_frame(9216, 0, charged, 2, tclass=3)
    frame.rep_lossless = True
    if charged:
        bench.expect_hr[(frame.port, frame.tclass, len(frame.cells))] += 1
    g = Pd(frame, 1, FUNCS_PER_HOST + 4, False)
    f = Pd(frame, 0, 2, False)
    f.hr_frame = False
    for pd in (g, f):
        bench.pending.append(pd)
        bench.expect_rel[pd.rel_key()] += 1
    if g_first:
        bench.pending.remove(f)
        await step_bench(bench, 300)
        assert g.left and frame.count == 1, "setup: G's copy not read and counted"
        bench.pending.append(f)
    await step_bench(bench, 200)
    assert f.started and not f.read_end, "setup: host 0 not stopped inside F's copy"
    assert bench.rep_held[0] is None, "F's copy reported holding the charge before drop mode"
    bench.link_hosts = {0}
    bench.flr = set(range(FUNCS_PER_HOST))
    drop = bench.cycle
    await step_bench(bench, 200)
    return bench, frame, f, g, drop


async def stopped_copy_end(bench, f):
    """Host 0 reads again, and the totals are checked."""
    bench.link_hosts = set()
    bench.flr = set()
    bench.ready_prob = [1.0] * HOSTS
    await run_bench(bench, 20000)
    assert f.stalled and bench.got_stall_rel[f.rel_key()] == 1, \
        "F's release was not marked as taken out early"


@cocotb.test()
async def stopped_copy_charge_counted(dut):
    """G's copy with the mark is counted before host 0 stops inside F's copy. In drop mode
    host 0 asks the copy count once, learns that R still holds its charge and reports F's
    copy as holding it, and F's MIN occupancy leaves once."""
    bench, frame, f, _, drop = await stopped_copy(dut, 51, g_first=True, charged=True)
    dut._log.info("drop mode in cycle %d, question count %d, charge reported from %s, "
                  "occupancy out %s", drop, frame.queries, bench.rep_held[0],
                  [c for c, _, _ in bench.stalls])
    assert frame.queries == 1, f"{frame.queries} questions about R"
    assert bench.rep_held[0] is not None and bench.rep_held[0] - drop <= 12, \
        "F's copy not reported holding R's charge within 12 cycles of drop mode"
    assert [(h, pd) for _, h, pd in bench.stalls] == [(0, f)], "F's occupancy not out once"
    assert bench.stalls[0][0] - drop <= 4, "F's occupancy left late"
    await stopped_copy_end(bench, f)


@cocotb.test()
async def stopped_copy_charge_later(dut):
    """Host 0 stops inside F's copy and enters drop mode while G's copy waits on host 1.
    The copy count answers that no end carried the charge, so F's copy is not reported.
    G's copy then ends with the mark, and F's copy is reported from that count on."""
    bench, frame, f, g, _ = await stopped_copy(dut, 52, g_first=False, charged=True)
    assert frame.queries == 1 and bench.rep_held[0] is None, \
        "F's copy reported holding a charge that no end has shown"
    bench.ready_prob[1] = 1.0
    await step_bench(bench, 300)
    assert g.left and frame.hr_cycle is not None, "setup: G's copy not counted"
    dut._log.info("G's end counted in cycle %d, F's copy reported from %s", frame.hr_cycle,
                  bench.rep_held[0])
    assert bench.rep_held[0] is not None and bench.rep_held[0] - frame.hr_cycle <= 8, \
        "F's copy not reported within 8 cycles of the end that carried the charge"
    assert frame.queries == 1, f"{frame.queries} questions about R"
    await stopped_copy_end(bench, f)


@cocotb.test()
async def stopped_copy_without_charge(dut):
    """R took no replicated charge. Host 0 stops inside F's copy, asks once and never
    reports a charge, also after G's copy has ended, while F's occupancy leaves once."""
    bench, frame, f, g, _ = await stopped_copy(dut, 53, g_first=False, charged=False)
    bench.ready_prob[1] = 1.0
    await step_bench(bench, 300)
    assert g.left, "setup: G's copy not read"
    assert frame.queries == 1 and bench.rep_held[0] is None, \
        f"{frame.queries} questions, charge reported from {bench.rep_held[0]}"
    assert [(h, pd) for _, h, pd in bench.stalls] == [(0, f)], "F's occupancy not out once"
    await stopped_copy_end(bench, f)


EGRESS_BEATS = RD_LAT + 5


def occupancy_frames(bench, host):
    """MIN and SHARED frames that a link holds: read in part or whole, not yet gone."""
    return [pd for pd in bench.expect_host[host]
            if pd.started and pd.frame.pool != POOL_HEADROOM]


def enter_link_drop(bench, host):
    """Link HOST enters drop mode, and its waiting frames are discarded as link discards."""
    bench.link_hosts = {host}
    bench.flr = set(range(host * FUNCS_PER_HOST, (host + 1) * FUNCS_PER_HOST))
    bench.flr_real = set()


def leave_link_drop(bench):
    bench.link_hosts = set()
    bench.flr = set()


async def stopped_one_cell(dut, seed, pool=None, clock=True):
    """Host 1 stops with one-cell frames of POOL, or of every pool, unicast and
    replicated, filling its 8-beat output, and more frames waiting behind them."""
    await reset(dut, clock)
    ready = [1.0] * HOSTS
    ready[1] = 0.0
    bench = make(dut, seed, frames=16, lengths=[64, 100], copy_prob=0.3, hosts=[1],
                 ready_prob=ready)
    bench.pool = pool
    await step_bench(bench, 300)
    read = [pd for pd in bench.expect_host[1] if pd.read_end]
    assert len(read) == EGRESS_BEATS and bench.beats[1] == 0, \
        f"setup: {len(read)} frames read into host 1's output"
    # No frame arrives for the host once its link is in drop mode.
    bench.frames_left = 0
    return bench, read


@cocotb.test()
async def stopped_output_frames_leave_occupancy(dut):
    """Host 1 stops with eight one-cell frames waiting in its 8-beat output, and its link
    enters drop mode. Every MIN or SHARED frame among them leaves its pair's lossless
    occupancy once, oldest first and one a cycle, and its release when it leaves the
    link carries the mark. HEADROOM frames are not taken out."""
    bench, read = await stopped_one_cell(dut, 61)
    lossless = [pd for pd in read if pd.frame.pool != POOL_HEADROOM]
    assert 2 <= len(lossless) < len(read), f"setup: {len(lossless)} MIN or SHARED frames"
    assert any(pd.frame.copies > 1 for pd in lossless), "setup: no replicated copy"
    enter_link_drop(bench, 1)
    drop = bench.cycle
    await step_bench(bench, 40)
    out = [pd for _, _, pd in bench.stalls]
    dut._log.info("%d frames in host 1's output, %d MIN or SHARED, taken out in cycles %s "
                  "after drop mode", len(read), len(lossless),
                  [c - drop for c, _, _ in bench.stalls])
    assert out == lossless, (f"{len(out)} of {len(lossless)} MIN or SHARED frames in the "
                             "output left their occupancy, or out of order")
    assert bench.stalls[-1][0] - drop <= len(lossless), "occupancy left later than one a cycle"
    leave_link_drop(bench)
    bench.ready_prob[1] = 1.0
    await run_bench(bench, 20000)
    assert sum(bench.got_stall_rel.values()) == len(lossless)


@cocotb.test()
async def stopped_in_last_beats(dut):
    """Host 1 takes beats of a 72-cell SHARED frame A until three are left and then stops.
    A's cells have all been read, its last beats wait in the output and the next frame B,
    a MIN copy of a lossless replicated frame with the headroom mark, is being read. In
    drop mode A and then B leave their occupancy once, and both releases carry the
    mark."""
    await reset(dut)
    bench = make(dut, 62, frames=0)
    bench.flr_real = set()
    a = bench.add_frame(9216, POOL_SHARED, False, 1, tclass=2)
    b = bench.add_frame(9216, 0, True, 2, tclass=2)
    b.rep_lossless = True
    bench.expect_hr[(b.port, b.tclass, len(b.cells))] += 1
    pa = Pd(a, 1, FUNCS_PER_HOST + 6, False)
    pb = Pd(b, 1, FUNCS_PER_HOST + 6, False)
    pb0 = Pd(b, 0, 6, False)
    for pd in (pa, pb, pb0):
        bench.pending.append(pd)
        bench.expect_rel[pd.rel_key()] += 1
    bench.unicast_pd[a] = pa
    while bench.beat_index[1] < len(a.cells) - 3:
        await step_bench(bench, 1)
        assert bench.cycle < 1000, "setup: host 1 never reached A's last beats"
    bench.ready_prob[1] = 0.0
    await step_bench(bench, 50)
    assert pa.read_end and not pa.left and pb.started and not pb.read_end, \
        "setup: A not fully read with its last beats waiting, or B not being read"
    enter_link_drop(bench, 1)
    drop = bench.cycle
    await step_bench(bench, 40)
    dut._log.info("occupancy of %s taken out in cycles %s after drop mode",
                  ["A" if pd is pa else "B" for _, _, pd in bench.stalls],
                  [c - drop for c, _, _ in bench.stalls])
    assert [pd for _, _, pd in bench.stalls] == [pa, pb], \
        "A and B did not each leave their occupancy once, A first"
    assert bench.stalls[-1][0] - drop <= 2, "occupancy left late"
    leave_link_drop(bench)
    bench.ready_prob[1] = 1.0
    await run_bench(bench, 20000)
    assert bench.got_stall_rel[pa.rel_key()] == 1 and bench.got_stall_rel[pb.rel_key()] == 1


@cocotb.test()
async def link_drop_meets_frame_end(dut):
    """Host 1 stops with eight one-cell MIN or SHARED frames in its output, then takes
    beats in a run of cycles that starts before, in or after the cycle in which its link
    enters drop mode. A frame whose last beat leaves in the cycle of the entry can still
    leave its occupancy, and its release then carries the mark. Every frame still held
    afterwards leaves once, and no release is marked twice or without its frame."""
    same_cycle = 0
    runs = [(before, length) for before in range(-2, 3) for length in (1, 3)]
    for run, (before, length) in enumerate(runs):
        bench, read = await stopped_one_cell(dut, 70 + run, pool=run % 2, clock=run == 0)
        start = bench.cycle + 5
        entry = start + before
        while bench.cycle < start + length or bench.cycle <= entry:
            bench.ready_prob[1] = 1.0 if start <= bench.cycle < start + length else 0.0
            if bench.cycle == entry:
                enter_link_drop(bench, 1)
            await step_bench(bench, 1)
        bench.ready_prob[1] = 0.0
        await step_bench(bench, 30)
        met = [pd for c, _, pd in bench.stalls if pd.left and pd.left_cycle == c - 1]
        same_cycle += len(met)
        held_now = occupancy_frames(bench, 1)
        dut._log.info("run %d: beats from cycle %d for %d, drop mode from %d, %d frames gone, "
                      "%d taken out, %d of them in the cycle of their last beat", run, start,
                      length, entry, sum(pd.left for pd in read), len(bench.stalls), len(met))
        assert held_now and all(pd.stalled for pd in held_now), \
            f"run {run}: {sum(not pd.stalled for pd in held_now)} held frames keep occupancy"
        assert len({id(pd) for _, _, pd in bench.stalls}) == len(bench.stalls), \
            f"run {run}: a frame left its occupancy twice"
        leave_link_drop(bench)
        bench.ready_prob[1] = 1.0
        await run_bench(bench, 20000)
    assert same_cycle > 0, "no frame left its occupancy in the cycle of its last beat"


@cocotb.test()
async def link_drop_ends_with_frames_waiting(dut):
    """Host 1's link enters drop mode with eight one-cell MIN frames in its output and
    leaves it two cycles later, before all of them have left their occupancy. The host
    takes three beats, and the link enters drop mode again. Frames taken out in the
    first episode are not taken out again, the rest leave once, and the host then
    drains with one marked release for each frame taken out."""
    bench, read = await stopped_one_cell(dut, 81, pool=0)
    enter_link_drop(bench, 1)
    await step_bench(bench, 2)
    leave_link_drop(bench)
    await step_bench(bench, 2)
    first = [pd for _, _, pd in bench.stalls]
    assert 0 < len(first) < len(read), f"setup: {len(first)} frames out in the first episode"
    bench.ready_prob[1] = 1.0
    await step_bench(bench, 3)
    bench.ready_prob[1] = 0.0
    await step_bench(bench, 10)
    enter_link_drop(bench, 1)
    await step_bench(bench, 30)
    out = [pd for _, _, pd in bench.stalls]
    held_now = occupancy_frames(bench, 1)
    dut._log.info("%d frames out in the first episode, %d gone between, %d out in all, "
                  "%d still held", len(first), sum(pd.left for pd in read), len(out),
                  len(held_now))
    assert len(set(map(id, out))) == len(out), "a frame left its occupancy twice"
    assert held_now and all(pd.stalled for pd in held_now), "a held frame keeps its occupancy"
    leave_link_drop(bench)
    bench.ready_prob[1] = 1.0
    await run_bench(bench, 20000)
    assert sum(bench.got_stall_rel.values()) == len(out)


def set_link_drop(bench, hosts):
    """Links HOSTS are in drop mode, and their waiting frames may be discarded."""
    bench.link_hosts = set(hosts)
    bench.flr_real = set()
    for h in hosts:
        bench.flr |= set(range(h * FUNCS_PER_HOST, (h + 1) * FUNCS_PER_HOST))


@cocotb.test()
async def two_hosts_stop_together(dut):
    """Hosts 0 and 1 stop with one-cell frames filling their 8-beat outputs, and both
    links enter drop mode in one cycle. Host 0's MIN or SHARED frames leave their
    occupancy first, oldest first, one a cycle, and then host 1's."""
    await reset(dut)
    ready = [1.0] * HOSTS
    ready[0] = ready[1] = 0.0
    bench = make(dut, 91, frames=32, lengths=[64, 100], copy_prob=0.3, hosts=[0, 1],
                 ready_prob=ready)
    await step_bench(bench, 400)
    read = {h: [pd for pd in bench.expect_host[h] if pd.read_end] for h in (0, 1)}
    assert all(len(read[h]) == EGRESS_BEATS for h in (0, 1)), \
        f"setup: {[len(read[h]) for h in (0, 1)]} frames read into the outputs"
    bench.frames_left = 0
    lossless = [(h, pd) for h in (0, 1) for pd in occupancy_frames(bench, h)]
    set_link_drop(bench, [0, 1])
    drop = bench.cycle
    await step_bench(bench, 60)
    out = [(h, pd) for _, h, pd in bench.stalls]
    cycles = [c - drop for c, _, _ in bench.stalls]
    dut._log.info("hosts %s taken out in cycles %s", [h for h, _ in out], cycles)
    assert out == lossless, "frames left out of order, or not every one once"
    assert cycles == list(range(cycles[0], cycles[0] + len(cycles))), "not one a cycle"
    bench.link_hosts = set()
    bench.flr = set()
    bench.ready_prob[0] = bench.ready_prob[1] = 1.0
    await run_bench(bench, 20000)
    assert sum(bench.got_stall_rel.values()) == len(lossless)


@cocotb.test()
async def link_drop_random_episodes(dut):
    """Every host stops, reads slowly or reads at full rate in random phases, and each
    link enters and leaves drop mode at random, one at a time. Every take is
    that of the oldest such frame of the lowest link in drop mode, a link that stays in
    drop mode takes every frame it holds out, and the marked releases match the takes."""
    for seed in range(4):
        await reset(dut, clock=seed == 0)
        bench = make(dut, 100 + seed, frames=700, lengths=[64, 100, 129, (60, 600), (60, 4000)],
                     copy_prob=0.3, discard_prob=0.05, ready_prob=[1.0] * HOSTS)
        bench.flr_real = set()
        # A copy end names no host, so each copy of a frame goes to its own host.
        bench.spread = True
        orig_choose = bench.choose_pd
        open_funcs = set()

        def choose(flush_ok, orig_choose=orig_choose):
            # The model queue manager flushes nothing, so frames granted to a link in
            # drop mode reach its context, which discards them.
            bench.flr = set()
            try:
                return orig_choose(flush_ok)
            finally:
                bench.flr = open_funcs

        bench.choose_pd = choose
        rng = random.Random(200 + seed)
        since = [None] * HOSTS
        ended = [-10**9] * HOSTS
        for _ in range(8000):
            if rng.random() < 0.02:
                h = rng.randrange(HOSTS)
                bench.ready_prob[h] = rng.choice([0.0, 0.0, 0.0, 0.1, 0.5, 1.0])
            if rng.random() < 0.02:
                h = rng.randrange(HOSTS)
                # A copy end does not name its host, so the model can tell a discarded
                # copy only while one link at a time may discard.
                others = [k for k in range(HOSTS) if k != h and
                          (k in bench.link_hosts or bench.cycle - ended[k] < 300)]
                if h in bench.link_hosts:
                    bench.link_hosts.discard(h)
                    ended[h] = bench.cycle
                elif not others:
                    bench.link_hosts.add(h)
            # Discards decided in drop mode are checked a few cycles later.
            open_funcs.clear()
            for h in range(HOSTS):
                if h in bench.link_hosts or bench.cycle - ended[h] < 300:
                    open_funcs |= set(range(h * FUNCS_PER_HOST, (h + 1) * FUNCS_PER_HOST))
            bench.flr = open_funcs
            for h in range(HOSTS):
                if h not in bench.link_hosts:
                    since[h] = None
                elif since[h] is None:
                    since[h] = bench.cycle
            await step_bench(bench, 1)
            for h in bench.link_hosts:
                if since[h] is None or bench.cycle - since[h] < 80:
                    continue
                late = [pd for pd in occupancy_frames(bench, h)
                        if not pd.stalled and bench.cycle - pd.start_cycle >= 80]
                assert not late, (f"seed {seed} cycle {bench.cycle}: host {h} in drop mode "
                                  f"since {since[h]} keeps the occupancy of {len(late)} frames")
        dut._log.info("seed %d: %d takes, %d frames delivered, %d discarded", seed,
                      len(bench.stalls), bench.delivered, bench.dropped)
        assert bench.stalls, "no frame left its occupancy"
        bench.link_hosts = set()
        bench.ready_prob = [1.0] * HOSTS
        for _ in range(300):
            await step_bench(bench, 1)
            if not bench.frames_left:
                break
        await run_bench(bench, 400000)


@cocotb.test()
async def reset_in_link_drop(dut):
    """A reset lands while host 1's link is in drop mode with its frames partly taken
    out. Traffic and a new episode then run clean, with no mark left behind."""
    bench, read = await stopped_one_cell(dut, 95)
    enter_link_drop(bench, 1)
    await step_bench(bench, 3)
    assert bench.stalls, "setup: no frame taken out before the reset"
    # The reset of the next setup lands here, in mid-episode.
    bench, read = await stopped_one_cell(dut, 96, clock=False)
    lossless = occupancy_frames(bench, 1)
    enter_link_drop(bench, 1)
    await step_bench(bench, 30)
    assert [pd for _, _, pd in bench.stalls] == lossless, "frames not taken out once, in order"
    leave_link_drop(bench)
    bench.ready_prob[1] = 1.0
    await run_bench(bench, 20000)
    assert sum(bench.got_stall_rel.values()) == len(lossless)


@cocotb.test()
async def flr_in_link_drop(dut):
    """Host 1 stops with one-cell frames in its output, its link enters drop mode, and
    the function of the oldest of them enters FLR. Its frames in the output still leave
    their occupancy once with the others, oldest first, and their releases carry the
    mark when the host reads again."""
    bench, read = await stopped_one_cell(dut, 97)
    lossless = occupancy_frames(bench, 1)
    func = lossless[0].func
    enter_link_drop(bench, 1)
    bench.flr_real = {func}
    await step_bench(bench, 30)
    assert [pd for _, _, pd in bench.stalls] == lossless, "frames not taken out once, in order"
    leave_link_drop(bench)
    bench.flr = {func}
    bench.ready_prob[1] = 1.0
    await run_bench(bench, 20000)
    assert sum(bench.got_stall_rel.values()) == len(lossless)
