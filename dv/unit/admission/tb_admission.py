"""Admission and receive accounts against the reference model, with the cell buffer,
queue manager and read side played by the testbench."""

import copy
import random
import sys
from collections import deque
from fractions import Fraction
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import HEADROOM, MIN, SHARED, Frame, RxAdmission, RxConfig, load  # noqa: E402

CNT_W = 16
POOL_CODE = {MIN: 0, SHARED: 1, HEADROOM: 2}
EV_ADMIT, EV_DROP_LOSSY, EV_DROP_LOSSLESS, EV_MARK = 0, 1, 2, 3
EV_DROP_WDOG = 6
TIMEOUT = 5000
WDOG_TICK = 0x10000  # reset value of the register


def pack(values, width=CNT_W):
    word = 0
    for i, v in enumerate(values):
        word |= (int(v) & ((1 << width) - 1)) << (i * width)
    return word


def unpack(word, count, width=CNT_W):
    return [(word >> (i * width)) & ((1 << width) - 1) for i in range(count)]


def expected_kind(cp):
    if cp.admitted:
        return EV_MARK if cp.ecn else EV_ADMIT
    if cp.reason == "wdog":
        return EV_DROP_WDOG
    if cp.reason in ("resources", "limit", "rep_full") and cp.lossless:
        return EV_DROP_LOSSLESS
    return EV_DROP_LOSSY


def expected_events(copies):
    """Events of one frame's decisions: one per copy, or one for a replicated frame
    dropped whole, and none for a replicated frame that ended with a data error."""
    if copies and copies[0].whole:
        return [(copies[0].func, expected_kind(copies[0]), copies[0].whole)]
    return [(cp.func, expected_kind(cp), 1) for cp in copies
            if cp.reason not in ("error", "cleared")]


def kept(copies):
    """The frame's cells were reserved, which is what ingress is told."""
    if copies and copies[0].replicated:
        return int(not copies[0].whole)
    return int(any(cp.admitted for cp in copies))


class AdmEnv:
    def __init__(self, dut, seed, cells, pds):
        self.dut = dut
        self.rng = random.Random(seed)
        self.b = load("small")
        self.cells = cells
        self.pds = pds
        self.cb = cells
        self.pd = pds
        self.cycle = 0
        self.frm_queue = deque()
        self.eop_queue = deque()
        self.rel_queue = deque()
        self.hr_queue = deque()
        self.enq_ready_prob = 1.0
        self.decs = []
        self.events = []
        self.event_cycles = []
        self.enqs = []
        self.ends = []
        self.dec_cycles = []
        self.end_ready_prob = 1.0
        self.rsv_cells = 0
        self.next_fid = 0
        self.live = []  # admitted copies enqueued and not yet released
        self.left_out = 0  # replicated frames not sent because a copy would wait
        self.fixed_cells = None  # free cells held at this count, for runs that never run short
        self.reclaim = 0  # cells released from the accounts and still with the walker
        self.hr_early = 0  # cells of frames whose headroom a stopped link returned early
        self.cfg = None
        self.model = None

    # CONFIGURATION
    def configure(self, cfg):
        self.cfg = cfg
        self.model = RxAdmission(cfg, free_cells=self.cells, free_pds=self.pds)
        self.drive(cfg)

    def drive(self, cfg):
        """The active configuration onto the ports."""
        b = self.b
        d = self.dut
        d.func_enable.value = sum(1 << f for f in range(b.functions) if cfg.enable[f])
        d.func_min.value = pack(cfg.min)
        d.func_alpha.value = pack(cfg.alpha, 4)
        d.shared_size.value = cfg.shared_size
        d.host_quota.value = pack(cfg.host_quota)
        d.lossless.value = sum(1 << (p * b.classes + c) for p in range(b.ports)
                               for c in range(b.classes) if cfg.lossless[p][c])
        d.headroom.value = pack([cfg.headroom[p][c] for p in range(b.ports)
                                 for c in range(b.classes)])
        d.ecn_enable.value = sum(1 << c for c in range(b.classes) if cfg.ecn_enable[c])
        d.ecn_thr.value = pack(cfg.ecn_thr)
        d.flr.value = sum(1 << f for f in cfg.flr)
        d.wd_drop.value = sum(1 << q for q in cfg.wdog_drop)
        d.link_drop.value = sum(1 << h for h in getattr(cfg, "link_drop", ()))
        d.rep_lossy.value = cfg.rep_lossy
        d.rep_xoff_level.value = cfg.rep_xoff
        d.rep_cells.value = cfg.rep_cells
        d.wdog_tick.value = getattr(cfg, "wdog_tick", WDOG_TICK)

    async def start(self):
        d = self.dut
        # Reset before the first clock edge, so no RAM sees a random address
        d.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(d.clk, 10, unit="ns").start())
        for name in ("frm_valid", "eop_valid", "rel_valid", "hr_rel_valid", "commit_req",
                     "frm_bad", "flr_sweep_valid", "flr_sweep_func"):
            getattr(d, name).value = 0
        for name in ("frm_bitmap", "frm_port", "frm_class", "frm_len", "eop_head", "eop_drop",
                     "rel_func", "rel_class", "rel_port", "rel_pool", "rel_ncells", "rel_rep",
                     "hr_rel_port", "hr_rel_class", "hr_rel_ncells", "hr_rel_rep"):
            getattr(d, name).value = 0
        d.enq_ready.value = 1
        d.end_ready.value = 1
        d.cb_avail.value = self.cb
        d.pd_avail.value = self.pd
        d.reclaim_cells.value = self.reclaim
        d.hr_early_cells.value = self.hr_early
        d.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(d.clk)
        d.rst_n.value = 1
        for _ in range(self.b.queues + 10):
            await FallingEdge(d.clk)
        assert int(d.init_done.value) == 1, "accounts never finished their sweep"

    # ONE CYCLE
    async def step(self):
        d = self.dut
        await FallingEdge(d.clk)
        self.cycle += 1
        if self.fixed_cells is not None:
            self.cb = self.fixed_cells
        d.cb_avail.value = self.cb
        d.pd_avail.value = self.pd
        d.reclaim_cells.value = self.reclaim
        d.hr_early_cells.value = self.hr_early

        frame = self.frm_queue[0] if self.frm_queue else None
        d.frm_valid.value = 1 if frame else 0
        if frame:
            d.frm_bitmap.value = frame.bitmap
            d.frm_port.value = frame.port
            d.frm_class.value = frame.tclass
            d.frm_len.value = frame.length
            d.frm_bad.value = 0

        eop = self.eop_queue.popleft() if self.eop_queue else None
        d.eop_valid.value = 1 if eop else 0
        if eop:
            d.eop_head.value = eop[0]
            d.eop_drop.value = eop[1]

        rel = self.rel_queue.popleft() if self.rel_queue else None
        d.rel_valid.value = 1 if rel else 0
        if rel:
            d.rel_func.value = rel.func
            d.rel_class.value = rel.tclass
            d.rel_port.value = rel.port
            d.rel_pool.value = POOL_CODE[rel.pool]
            d.rel_ncells.value = rel.ncells
            d.rel_rep.value = int(rel.replicated)

        hr = self.hr_queue.popleft() if self.hr_queue else None
        d.hr_rel_valid.value = 1 if hr else 0
        if hr:
            # a fourth field marks the replicated headroom charge of a replicated frame
            d.hr_rel_port.value, d.hr_rel_class.value, d.hr_rel_ncells.value = hr[:3]
            d.hr_rel_rep.value = hr[3] if len(hr) > 3 else 0

        d.enq_ready.value = 1 if self.rng.random() < self.enq_ready_prob else 0
        d.end_ready.value = 1 if self.rng.random() < self.end_ready_prob else 0

        await ReadOnly()
        if frame and int(d.frm_ready.value):
            self.frm_queue.popleft()
        if int(d.dec_valid.value):
            self.decs.append(int(d.dec_keep.value))
            self.dec_cycles.append(self.cycle)
        if int(d.rsv_valid.value):
            cells = int(d.rsv_cells.value)
            self.cb -= cells
            assert self.cb >= 0, "reservation beyond the free cells"
        if int(d.enq_valid.value) and int(d.enq_ready.value):
            self.pd -= 1
            assert self.pd >= 0, "enqueue without a free PD"
            self.enqs.append({
                "qid": int(d.enq_qid.value), "head": int(d.enq_head.value),
                "len": int(d.enq_len.value), "port": int(d.enq_port.value),
                "pool": int(d.enq_pool.value), "hr": int(d.enq_hr_frame.value),
                "lossless": int(d.enq_lossless.value), "ecn": int(d.enq_ecn.value),
                "copies": int(d.enq_copies.value)})
        if int(d.ev_valid.value):
            self.events.append((int(d.ev_func.value), int(d.ev_kind.value),
                                int(d.ev_count.value)))
            self.event_cycles.append(self.cycle)
        if int(d.end_valid.value) and int(d.end_ready.value):
            end = {"head": int(d.end_head.value), "ncells": int(d.end_ncells.value),
                   "copies": int(d.end_copies.value), "count": int(d.end_count.value),
                   "hr": int(d.end_hr.value)}
            self.ends.append(end)
            if end["count"] == end["copies"]:
                self.cb += end["ncells"]  # the report completes the count

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def wait_for(self, cond, what):
        for _ in range(TIMEOUT):
            if cond():
                return
            await self.step()
        raise AssertionError(f"timeout waiting for {what}")

    # FRAMES
    def frame(self, funcs, tclass, length, port=0):
        fr = Frame(self.next_fid, port, sum(1 << f for f in funcs), tclass, length)
        self.next_fid += 1
        return fr

    async def burst(self, frames, drop_prob=0.0):
        """Decides a batch of frames, ends them, and checks every decision, PD and
        refused-copy report against the model.

        Unicast frames go back to back. A replicated frame goes alone, because the model
        decides its copies before the next frame, which the design does when no unicast
        frame competes for the slots. Without data errors each unicast frame ends as soon
        as it is decided, as ingress would end it. With data errors its end waits until
        every frame of the batch is decided, because a drop returns its charges a few
        cycles late and the model returns them at once. A replicated frame ends once it
        is accepted, since its copies are decided only after its end.
        """
        segment = []
        for fr in frames:
            if len(fr.funcs()) > 1:
                if segment:
                    await self.segment(segment, drop_prob)
                    segment = []
                await self.segment([fr], drop_prob)
            else:
                segment.append(fr)
        if segment:
            await self.segment(segment, drop_prob)

    async def segment(self, frames, drop_prob):
        eager = drop_prob == 0.0
        replicated = len(frames[0].funcs()) > 1
        errors = [drop_prob > 0.0 and self.rng.random() < drop_prob for _ in frames]
        if replicated:
            # A lossless copy that no pool takes waits at the head until the read side
            # returns room, which the model cannot time, so such frames are left out here
            # and the wait has directed tests of its own.
            trial = copy.deepcopy(self.model)
            trial.admit(frames[0], data_error=errors[0])
            if trial.rep_waits > self.model.rep_waits:
                self.left_out += 1
                return
        decided = [self.model.admit(fr, data_error=err and replicated)
                   for fr, err in zip(frames, errors)]
        rep_end = self.model.rep_end if replicated else None
        assert self.model.rep_waits == 0, "setup: a replicated copy would wait for a PD"
        expect_events = [e for copies in decided for e in expected_events(copies)]
        expect_keep = [kept(copies) for copies in decided]

        dec_base = len(self.decs)
        ev_base = len(self.events)
        enq_base = len(self.enqs)
        end_base = len(self.ends)
        heads = {}
        for fr in frames:
            self.frm_queue.append(fr)
        for _ in range(TIMEOUT):
            seen = len(self.decs) - dec_base
            for i in range(len(heads), seen):
                heads[i] = self.rng.randrange(self.cells)
                if self.decs[dec_base + i] and (eager or replicated):
                    self.eop_queue.append((heads[i], int(errors[i])))
            if seen == len(frames) and len(self.events) - ev_base >= len(expect_events):
                break
            await self.step()
        else:
            raise AssertionError("timeout waiting for decisions")
        await self.run(4)
        got_events = self.events[ev_base:]
        for i, (want, got) in enumerate(zip(expect_events, got_events)):
            assert want == got, f"event {i}: model {want}, design {got} (func, kind, count)"
        assert len(got_events) == len(expect_events), \
            f"{len(got_events)} events, model has {len(expect_events)}"
        assert self.decs[dec_base:] == expect_keep, \
            f"decisions {self.decs[dec_base:]} but model {expect_keep}"

        # End every kept unicast frame left, some of them with a data error
        expect_enq = []
        for i, (fr, copies) in enumerate(zip(frames, decided)):
            if not expect_keep[i]:
                continue
            head = heads[i]
            if not (eager or replicated):
                self.eop_queue.append((head, int(errors[i])))
            if errors[i]:
                if not replicated:
                    self.model.drop_frame(copies)
                self.cb += self.b.cells(fr.length)
                continue
            admitted = [cp for cp in copies if cp.admitted]
            for cp in admitted:
                expect_enq.append({
                    "qid": self.b.queue(cp.func, cp.tclass), "head": head, "len": fr.length,
                    "port": fr.port, "pool": POOL_CODE[cp.pool], "hr": int(cp.hr_frame),
                    "lossless": int(cp.lossless), "ecn": int(cp.ecn), "copies": len(copies)})
                self.live.append(cp)
        expect_ends = []
        if rep_end and rep_end[0] and expect_keep[0] and not errors[0]:
            expect_ends.append({"head": heads[0], "ncells": self.b.cells(frames[0].length),
                                "copies": len(decided[0]), "count": rep_end[0],
                                "hr": int(rep_end[1])})
        adm = self.dut.u_adm
        await self.wait_for(lambda: len(self.enqs) - enq_base >= len(expect_enq)
                            and len(self.ends) - end_base >= len(expect_ends)
                            and not self.eop_queue and int(adm.eop_count.value) == 0
                            and int(adm.pend_count.value) == 0
                            and int(adm.rep_count.value) == 0, "enqueues and releases")
        await self.run(10)
        got_enq = self.enqs[enq_base:]
        assert len(got_enq) == len(expect_enq), \
            f"{len(got_enq)} enqueues, model has {len(expect_enq)}"
        for i, (want, got) in enumerate(zip(expect_enq, got_enq)):
            assert want == got, f"enqueue {i}: model {want}, design {got}"
        assert self.ends[end_base:] == expect_ends, \
            f"refused-copy reports {self.ends[end_base:]}, model {expect_ends}"
        self.check_counters()

    async def release(self, fraction, check=True):
        """The read side ends a random part of the copies held."""
        chosen = [cp for cp in self.live if self.rng.random() < fraction]
        await self.release_copies(chosen, check)

    async def release_copies(self, chosen, check=True):
        """The read side ends the copies CHOSEN, in order."""
        for cp in chosen:
            self.live.remove(cp)
            record = self.model.frames[cp.fid]
            hr, cells = record[1], record[2]
            self.model.release(cp)
            self.rel_queue.append(cp)
            self.pd += 1
            if cp.fid not in self.model.frames:
                self.cb += cells
                if hr is not None:
                    self.hr_queue.append(tuple(hr) + (int(cp.replicated),))
            if self.rng.random() < 0.3:
                self.rel_queue.append(None)
        await self.wait_for(lambda: not self.rel_queue and not self.hr_queue, "releases")
        await self.run(6)
        if check:
            self.check_counters()

    # COUNTERS
    def check_counters(self):
        b = self.b
        m = self.model
        acct = self.dut.u_acct
        got = {
            "func_min_used": unpack(int(acct.func_min_used.value), b.functions),
            "func_shared_used": unpack(int(acct.func_shared_used.value), b.functions),
            "func_headroom_used": unpack(int(acct.func_headroom_used.value), b.functions),
            "host_used": unpack(int(acct.host_used.value), b.hosts),
            "shared_total": int(acct.shared_total.value),
            "port_hr_used": unpack(int(acct.port_hr_used.value), b.ports * b.classes),
            "class_used": unpack(int(acct.class_used.value), b.classes),
            "port_used": unpack(int(acct.port_used.value), b.ports),
        }
        want = {
            "func_min_used": m.min_used,
            "func_shared_used": m.shared_used,
            "func_headroom_used": m.hr_used,
            "host_used": m.host_used,
            "shared_total": m.shared_total,
            "port_hr_used": [m.port_hr[p][c] for p in range(b.ports) for c in range(b.classes)],
            "class_used": m.class_used,
            "port_used": m.port_used,
        }
        for name in want:
            assert got[name] == want[name], f"{name}: design {got[name]}, model {want[name]}"


async def discard_to_walker(env, chosen):
    """The read side discards the unicast copies CHOSEN. Their accounts are released at
    once and their cells go to the reclaim walker, which has not freed them yet."""
    for cp in chosen:
        env.live.remove(cp)
        cells = env.model.frames[cp.fid][2]
        env.model.release(cp)
        env.model.free_cells -= cells
        env.model.reclaim += cells
        env.reclaim += cells
        env.rel_queue.append(cp)
        env.pd += 1
    await env.wait_for(lambda: not env.rel_queue, "releases")
    await env.run(6)
    env.check_counters()


async def walker_frees(env, cells):
    env.model.reclaim -= cells
    env.model.free_cells += cells
    env.reclaim -= cells
    env.cb += cells
    await env.run(4)


@cocotb.test()
async def test_reclaim_counts_as_shared(dut):
    """Cells that a discard has released from the accounts count against the shared pool
    until the walker frees them. Lossy frames of host 1 fill SHARED, ten of them are
    discarded, and while their 40 cells wait for the walker lossy frames are refused, a
    lossless frame still takes its headroom, and as the walker frees the cells the
    shared pool takes exactly what comes back."""
    b = load("small")
    env = AdmEnv(dut, 63, 4096, 4000)
    port, lossless = 0, 3
    cfg = plain_config(env)
    cfg.shared_size = 100
    cfg.lossless[port][lossless] = True
    cfg.headroom[port][lossless] = 416
    env.configure(cfg)
    await env.start()
    tenants = b.funcs_of(1)

    def lossy(count):
        return [env.frame([tenants[i % len(tenants)]], 0, 512) for i in range(count)]

    await env.burst(lossy(25))
    assert env.model.shared_total == cfg.shared_size, "setup: the shared pool is not full"

    await discard_to_walker(env, env.live[:10])
    assert env.model.shared_total == 60

    # the 40 cells are promised back, so lossy frames find SHARED full
    events = len(env.events)
    await env.burst(lossy(6) + [env.frame([b.funcs_of(0)[0]], lossless, 512, port)])
    got = env.events[events:]
    assert [k for _, k, _ in got] == [EV_DROP_LOSSY] * 6 + [EV_ADMIT], \
        f"copies with 40 cells in reclaim: {got}"

    # half of them are freed, and SHARED takes exactly those
    await walker_frees(env, 20)
    events = len(env.events)
    await env.burst(lossy(6))
    got = [k for _, k, _ in env.events[events:]]
    assert got == [EV_ADMIT] * 5 + [EV_DROP_LOSSY], f"copies with 20 cells in reclaim: {got}"

    await walker_frees(env, 20)
    events = len(env.events)
    await env.burst(lossy(6))
    got = [k for _, k, _ in env.events[events:]]
    assert got == [EV_ADMIT] * 5 + [EV_DROP_LOSSY], f"copies with the walker done: {got}"
    assert env.model.shared_total == cfg.shared_size


def random_config(env, rng, tight):
    b = env.b
    cfg = RxConfig(b)
    cfg.min = [rng.choice([0, 0, 4, 10, 40]) for _ in range(b.functions)]
    cfg.alpha = [rng.randrange(10) for _ in range(b.functions)]
    cfg.shared_size = rng.choice([60, 200, 600]) if tight else rng.choice([1000, 3000])
    cfg.host_quota = [rng.choice([50, 150, 2000]) for _ in range(b.hosts)]
    cfg.lossless = [[rng.random() < 0.4 for _ in range(b.classes)] for _ in range(b.ports)]
    cfg.headroom = [[rng.choice([0, 20, 100]) for _ in range(b.classes)]
                    for _ in range(b.ports)]
    cfg.ecn_enable = [rng.random() < 0.5 for _ in range(b.classes)]
    cfg.ecn_thr = [rng.choice([0, 5, 30]) for _ in range(b.classes)]
    cfg.enable = [rng.random() < 0.95 for _ in range(b.functions)]
    cfg.flr = {f for f in range(b.functions) if rng.random() < 0.03}
    cfg.wdog_drop = {q for q in range(b.queues) if rng.random() < 0.03}
    return cfg


def random_frame(env, rng, funcs, max_copies):
    b = env.b
    count = rng.randint(1, max_copies)
    chosen = sorted(rng.sample(funcs, min(count, len(funcs))))
    length = rng.choice([60, 64, 129, 256, 1500, rng.randint(60, 9216)])
    return env.frame(chosen, rng.randrange(b.classes), length)


async def random_rounds(dut, seed, rounds, tight, funcs_of, max_copies, cells, pds,
                        drop_prob=0.2, enq_ready_prob=0.8):
    env = AdmEnv(dut, seed, cells, pds)
    rng = env.rng
    env.configure(random_config(env, rng, tight))
    env.enq_ready_prob = enq_ready_prob
    await env.start()
    for _ in range(rounds):
        funcs = funcs_of(env, rng)
        frames = [random_frame(env, rng, funcs, max_copies) for _ in range(rng.randint(1, 12))]
        held = rng.random() < 0.5
        if held:
            # Ends wait for every decision, so the copies must fit the pending queue
            while sum(len(fr.funcs()) for fr in frames) > 48:
                frames.pop()
        await env.burst(frames, drop_prob if held else 0.0)
        await env.release(rng.choice([0.0, 0.3, 0.7]))
    await env.release(1.0)
    assert env.model.idle(), "model still holds charges after every copy was released"
    env.check_counters()
    kinds = [sum(c for _, k, c in env.events if k == kind) for kind in range(4)]
    pools = [sum(1 for e in env.enqs if e["pool"] == code) for code in range(3)]
    dut._log.info("copies: admitted %d, lossy drops %d, lossless drops %d, marked %d; "
                  "enqueued MIN %d, SHARED %d, HEADROOM %d, riding frames %d; %d replicated "
                  "frames left out because a copy would wait",
                  *kinds, *pools, sum(1 for e in env.enqs if e["hr"]), env.left_out)


def all_funcs(env, rng):
    return list(range(env.b.functions))


def few_funcs(env, rng):
    """Two or three functions, mostly on one host, so consecutive copies share counters."""
    return rng.sample(range(env.b.funcs_per_host), rng.randint(1, 3))


@cocotb.test()
async def test_random_unicast(dut):
    """Back-to-back unicast frames on few functions, so every check needs forwarding."""
    await random_rounds(dut, 11, 40, True, few_funcs, 1, cells=4096, pds=4000)


@cocotb.test()
async def test_random_multicast(dut):
    """Replicated frames over all functions with lossless headroom and ECN."""
    await random_rounds(dut, 12, 30, True, all_funcs, 12, cells=4096, pds=4000)


@cocotb.test()
async def test_physical_limits(dut):
    """Few free cells and PDs, so the physical check of step 1 refuses copies. Frames are
    unicast, because a replicated copy waits for a PD instead of being refused."""
    await random_rounds(dut, 13, 40, False, few_funcs, 1, cells=150, pds=12)


@cocotb.test()
async def test_full_bitmap(dut):
    """Every function in one frame, with a slow queue manager."""
    await random_rounds(dut, 14, 6, False, all_funcs, 34, cells=4096, pds=4000,
                        enq_ready_prob=0.5)


@cocotb.test()
async def test_one_decision_per_cycle(dut):
    """Unicast frames presented back to back are decided one per cycle."""
    env = AdmEnv(dut, 15, 4096, 4000)
    cfg = RxConfig(env.b)
    cfg.shared_size = 4000
    cfg.host_quota = [4000] * env.b.hosts
    env.configure(cfg)
    await env.start()
    frames = [env.frame([f % env.b.functions], 0, 64) for f in range(24)]
    start = env.cycle
    ev_base = len(env.events)
    for fr in frames:
        env.frm_queue.append(fr)
    await env.wait_for(lambda: len(env.events) - ev_base == len(frames), "decisions")
    cycles = env.cycle - start
    # Fill of the pipeline plus one cycle per copy
    assert cycles <= len(frames) + 10, f"{len(frames)} copies took {cycles} cycles"
    assert all(kind == EV_ADMIT for _, kind, _ in env.events[ev_base:])


async def headroom_fill(dut, seed, headroom):
    """Fills the headroom of one lossless port and priority to its limit with the read side
    held, then checks that the next lossless copies are refused and that the freed
    headroom can be filled again to exactly the same limit."""
    env = AdmEnv(dut, seed, 4096, 4000)
    b = env.b
    rng = env.rng
    port, lossless, lossy = 0, b.classes - 1, 0
    cfg = RxConfig(b)
    cfg.shared_size = 0
    cfg.host_quota = [4000] * b.hosts
    cfg.min[1] = 10
    cfg.lossless[port][lossless] = True
    cfg.headroom[port][lossless] = headroom
    env.configure(cfg)
    await env.start()
    funcs = list(range(b.functions))

    def lossless_frame(targets, length):
        return env.frame(sorted(targets), lossless, length, port)

    def hr_used():
        return unpack(int(dut.u_acct.port_hr_used.value), b.ports * b.classes)[
            port * b.classes + lossless]

    # lossy frames take the MIN of function 1, then nothing else fits outside headroom
    await env.burst([env.frame([1], lossy, 128 * 5) for _ in range(2)]
                    + [env.frame([rng.choice(funcs)], lossy, 64) for _ in range(3)])

    # fill with jumbo, 129-byte and 64-byte frames, back to back, with replicated 64-byte
    # frames among them that take no headroom
    fill = [lossless_frame([2], 9216), lossless_frame([b.funcs_per_host + 2], 9216)]
    fill += [lossless_frame([rng.choice(funcs)], 129) for _ in range(126)]
    fill += [lossless_frame(rng.sample(funcs, 6), 64) for _ in range(10)]
    fill += [lossless_frame([rng.choice(funcs)], 64) for _ in range(20)]
    charged = 0
    kept = []
    for fr in fill:
        n = b.cells(fr.length) if len(fr.funcs()) == 1 else 0
        if charged + n <= headroom:
            charged += n
            kept.append(fr)
    assert charged == headroom, f"setup: the fill charges {charged} of {headroom} cells"
    events = len(env.events)
    await env.burst(kept)
    kinds = [kind for _, kind, _ in env.events[events:]]
    assert kinds == [EV_ADMIT] * len(kinds), f"copies refused with headroom left: {kinds}"
    assert hr_used() == charged, f"headroom {hr_used()} cells after the fill, {charged} charged"

    # unicast copies past the limit are lossless drops
    over = [lossless_frame([29], 64), lossless_frame([rng.choice(funcs)], 129)]
    events = len(env.events)
    await env.burst(over)
    kinds = [kind for _, kind, _ in env.events[events:]]
    assert kinds == [EV_DROP_LOSSLESS] * len(over), f"copies past a full headroom: {kinds}"
    assert hr_used() == charged, f"headroom {hr_used()} cells after refusals, {charged} charged"

    # the read side returns every frame, then the headroom fills once more, away from
    # the MIN of function 1 that is now free
    await env.release(1.0)
    assert hr_used() == 0, f"headroom {hr_used()} cells with every frame returned"
    funcs.remove(1)
    again = [lossless_frame([rng.choice(funcs)], 9216) for _ in range(headroom // 72)]
    again += [lossless_frame([rng.choice(funcs)], 256) for _ in range((headroom % 72) // 2)]
    again += [lossless_frame([rng.choice(funcs)], 64) for _ in range(headroom % 2)]
    tail = lossless_frame([rng.choice(funcs)], 60)
    events = len(env.events)
    await env.burst(again + [tail])
    kinds = [kind for _, kind, _ in env.events[events:]]
    assert kinds == [EV_ADMIT] * len(again) + [EV_DROP_LOSSLESS], \
        f"refill to {headroom} cells: {kinds}"
    assert hr_used() == headroom, f"headroom {hr_used()} cells after the refill"

    # a replicated frame with the headroom full takes none: its copies are admitted to
    # the HEADROOM pool at once, on a replicated headroom charge
    late = lossless_frame(rng.sample(funcs, 4), 64)
    events = len(env.events)
    enqs = len(env.enqs)
    assert await present(env, [late], iter([4000])) == [1], "the replicated frame was refused"
    await env.wait_for(lambda: len(env.events) - events >= 4, "copies of the late frame")
    await env.run(20)
    assert env.events[events:] == [(f, EV_ADMIT, 1) for f in late.funcs()], \
        f"copies of the late frame decided as {env.events[events:]}"
    assert [e["pool"] for e in env.enqs[enqs:]] == [POOL_CODE[HEADROOM]] * 4
    assert hr_used() == headroom, f"headroom {hr_used()} cells with the late frame held"
    assert rep_hr_cells(env, port, lossless) == 1, "late frame holds no replicated charge"
    await env.release(1.0, check=False)
    await release_enqueued(env, env.enqs[enqs:], {})
    await env.run(10)
    assert hr_used() == 0, "headroom not returned"
    assert rep_hr_cells(env, port, lossless) == 0, "replicated charge of late frame not returned"
    assert env.model.idle(), "model still holds charges after every copy was released"


@cocotb.test()
async def test_headroom_default_fill(dut):
    """The default headroom of 416 cells fills exactly and refuses the next copy."""
    await headroom_fill(dut, 16, 416)


@cocotb.test()
async def test_headroom_small_fill(dut):
    """A headroom of two cells holds one two-cell frame and refuses every later copy."""
    await headroom_fill(dut, 17, 2)


# REPLICATION QUEUE CASES
# The expected outcomes below follow from the rules of the specification directly, so
# these tests do not use the model.

async def present(env, frames, heads):
    """Presents FRAMES back to back and ends every kept frame once it is decided, with
    the next head from HEADS. Returns the decisions, in frame order."""
    base = len(env.decs)
    for fr in frames:
        env.frm_queue.append(fr)
    ended = 0
    for _ in range(TIMEOUT + 10 * len(frames)):
        for i in range(ended, len(env.decs) - base):
            if env.decs[base + i]:
                env.eop_queue.append((next(heads), 0))
        ended = len(env.decs) - base
        if ended == len(frames):
            return env.decs[base:]
        await env.step()
    raise AssertionError("timeout waiting for decisions")


def rep_xoff_bits(env):
    return int(env.dut.rep_xoff.value)


def rep_hr_cells(env, port, tclass):
    """Cells of the pair's replicated frames that hold a replicated headroom charge."""
    b = env.b
    return unpack(int(env.dut.u_adm.rep_hr_cells.value), b.ports * b.classes)[
        port * b.classes + tclass]


def rep_hr_charged(env, port, tclass):
    return bool(int(env.dut.rep_hr_charged.value) >> (port * env.b.classes + tclass) & 1)


class Held:
    """A copy as the design enqueued it, for the read side stand-in."""

    def __init__(self, b, enq):
        self.func = enq["qid"] // b.classes
        self.tclass = enq["qid"] % b.classes
        self.port = enq["port"]
        self.pool = {code: pool for pool, code in POOL_CODE.items()}[enq["pool"]]
        self.ncells = b.cells(enq["len"])
        self.replicated = enq["copies"] > 1


async def release_enqueued(env, enqs, frames):
    """The read side ends the enqueued copies ENQS. FRAMES maps a head cell to the copies
    of its frame not yet ended and whether one of them charged headroom, and the frame's
    cells and headroom charge come back with its last copy. Every copy of these frames
    must be admitted."""
    for e in enqs:
        held = Held(env.b, e)
        env.rel_queue.append(held)
        env.pd += 1
        left = frames.setdefault(e["head"], [e["copies"], False])
        left[0] -= 1
        left[1] = left[1] or held.pool == HEADROOM
        if left[0] == 0:
            env.cb += held.ncells
            if left[1]:
                env.hr_queue.append((held.port, held.tclass, held.ncells, int(held.replicated)))
    await env.wait_for(lambda: not env.rel_queue and not env.hr_queue, "releases")


def account(env, name, count):
    return unpack(int(getattr(env.dut.u_acct, name).value), count)


def fifo_per_queue(enqs):
    """Heads enqueued on each queue, in enqueue order."""
    order = {}
    for e in enqs:
        order.setdefault(e["qid"], []).append(e["head"])
    return order


def plain_config(env):
    cfg = RxConfig(env.b)
    cfg.shared_size = 4000
    cfg.host_quota = [4000] * env.b.hosts
    cfg.alpha = [9] * env.b.functions
    return cfg


@cocotb.test()
async def test_unicast_ahead_of_copies(dut):
    """Unicast frames behind broadcasts are decided one per cycle and enqueued before the
    broadcasts' copies, which then fill the slots that unicast leaves free."""
    env = AdmEnv(dut, 21, 4096, 4000)
    b = env.b
    env.configure(plain_config(env))
    await env.start()
    heads = iter(range(1, 4096))
    everyone = list(range(b.functions))
    broadcasts = [env.frame(everyone, 0, 64) for _ in range(4)]
    unicast = [env.frame([f % b.functions], 1, 64) for f in range(60)]
    ev_base = len(env.events)
    enq_base = len(env.enqs)
    start = env.cycle
    await present(env, broadcasts + unicast, heads)
    await env.wait_for(lambda: len(env.events) - ev_base >= len(unicast), "unicast decisions")
    uni_events = [e for e in env.events[ev_base:] if e[2] == 1][:len(unicast)]
    cycles = env.cycle - start
    dut._log.info("%d unicast frames behind %d broadcasts decided in %d cycles",
                  len(unicast), len(broadcasts), cycles)
    assert cycles <= len(broadcasts) + len(unicast) + 12, \
        f"{len(unicast)} unicast frames behind broadcasts took {cycles} cycles"
    assert [e[0] for e in uni_events] == [f % b.functions for f in range(60)], \
        "unicast decisions out of order or mixed with copies"
    assert all(e[1] == EV_ADMIT for e in uni_events), "a unicast frame was refused"

    total = len(unicast) + len(broadcasts) * b.functions
    await env.wait_for(lambda: len(env.enqs) - enq_base >= total
                       and int(dut.u_adm.rep_count.value) == 0, "broadcast copies")
    enqs = env.enqs[enq_base:]
    assert [e["copies"] for e in enqs[:len(unicast)]] == [1] * len(unicast), \
        "a copy was enqueued ahead of the unicast frames"
    copies = enqs[len(unicast):]
    assert len(copies) == len(broadcasts) * b.functions
    # copies keep their order among themselves: broadcast by broadcast, bitmap order
    want = [(i, f) for i in range(len(broadcasts)) for f in everyone]
    got = [(e["head"] - 1, e["qid"] // b.classes) for e in copies]
    assert got == want, "copies out of order"
    assert all(e["copies"] == b.functions for e in copies)


@cocotb.test()
async def test_rep_limits(dut):
    """Lossy frames drop whole at the lossy limit, lossless ones at the cell limit and at
    a full queue, each counted once per copy, and rep_xoff follows its level."""
    env = AdmEnv(dut, 22, 4096, 0)  # no PD, so every copy waits in the queue
    b = env.b
    cfg = plain_config(env)
    cfg.lossless[0][3] = True
    cfg.headroom[0][3] = 0
    cfg.rep_lossy = 6
    cfg.rep_xoff = 10
    cfg.rep_cells = 100
    env.configure(cfg)
    await env.start()
    heads = iter(range(1, 4096))
    three = [1, 5, 20]

    # lossy frames past the lossy limit
    ev_base = len(env.events)
    decs = await present(env, [env.frame(three, 0, 64) for _ in range(8)], heads)
    await env.run(10)
    assert decs == [1] * 6 + [0] * 2, f"lossy acceptance {decs}"
    assert env.events[ev_base:] == [(1, EV_DROP_LOSSY, 3)] * 2, \
        f"lossy frames dropped whole: {env.events[ev_base:]}"
    # REP_CELLS is below the room kept under the cell level, so any cell held raises
    # rep_xoff for the lossless pair, although only lossy frames wait
    assert rep_xoff_bits(env) == 1 << 3, "rep_xoff below a cell level of zero"

    # lossless frames pass the lossy limit
    decs = await present(env, [env.frame(three, 3, 64) for _ in range(3)], heads)
    await env.run(4)
    assert decs == [1] * 3, "lossless frame refused below the limits"
    decs = await present(env, [env.frame(three, 3, 64)], heads)
    await env.run(4)
    assert decs == [1], "lossless frame refused below the limits"
    assert rep_xoff_bits(env) == 1 << 3, f"rep_xoff {rep_xoff_bits(env):#x} at 10 entries"

    # cell limit: 10 cells held, a jumbo fits, the next one does not
    ev_base = len(env.events)
    decs = await present(env, [env.frame(three, 3, 9216), env.frame(three, 3, 9216)], heads)
    await env.run(10)
    assert decs == [1, 0], f"cell limit {decs}"
    assert env.events[ev_base:] == [(1, EV_DROP_LOSSLESS, 3)], \
        f"jumbo past the cell limit: {env.events[ev_base:]}"

    # full queue: 11 entries of 82 cells, then one-cell frames up to the entry count
    await Timer(1, unit="ns")
    dut.rep_cells.value = 4000
    room = env.b.rep_entries - 11
    decs = await present(env, [env.frame(three, 3, 64) for _ in range(room + 2)], heads)
    await env.run(10)
    assert decs == [1] * room + [0] * 2, f"full queue: {decs.count(1)} accepted of {room}"
    assert int(dut.u_adm.rep_count.value) == env.b.rep_entries

    # PDs return and every waiting copy is admitted
    accepted = 6 + 4 + 1 + room
    ev_base = len(env.events)
    env.pd = 4000
    await env.wait_for(lambda: int(dut.u_adm.rep_count.value) == 0, "queue drained")
    for _ in range(TIMEOUT):
        if len(env.events) - ev_base >= 3 * accepted:
            break
        await env.step()
    await env.run(10)
    kinds = [k for _, k, _ in env.events[ev_base:]]
    assert kinds == [EV_ADMIT] * (3 * accepted), "copies refused after the queue waited"
    assert rep_xoff_bits(env) == 0, "rep_xoff with the queue empty"


@cocotb.test()
async def test_reserve_for_unicast(dut):
    """Host 0 stalled with headroom in use: seven lossless broadcasts wait for PDs outside
    the reserve while 216 lossless unicast frames for host 0 take the reserve, with no
    lossless drop and every queue in order."""
    env = AdmEnv(dut, 23, 4096, 420)
    b = env.b
    cfg = RxConfig(b)
    cfg.shared_size = 0
    cfg.host_quota = [4000] * b.hosts
    cfg.lossless[0][3] = True
    cfg.headroom[0][3] = 416
    # REP_CELLS sets the PDs that replicated copies may hold in the HEADROOM pool of a
    # pair to a quarter of it. 4,000 lets all 238 copies in, so only the reserve is tested.
    cfg.rep_cells = 4000
    env.configure(cfg)
    await env.start()
    heads = iter(range(1, 4096))
    everyone = list(range(b.functions))
    host0 = list(range(b.funcs_per_host))
    broadcasts = [env.frame(everyone, 3, 64) for _ in range(7)]
    unicast = [env.frame([host0[i % len(host0)]], 3, 64) for i in range(216)]
    ev_base = len(env.events)
    enq_base = len(env.enqs)
    decs = await present(env, broadcasts + unicast, heads)
    assert decs == [1] * len(decs), "a frame was not kept"
    await env.wait_for(lambda: sum(1 for e in env.events[ev_base:] if e[2] == 1)
                       >= len(unicast), "unicast decisions")
    await env.run(20)
    events = env.events[ev_base:]
    lossless_drops = [e for e in events if e[1] == EV_DROP_LOSSLESS]
    assert not lossless_drops, f"{len(lossless_drops)} lossless drops with the reserve"
    waiting = int(dut.u_adm.rep_count.value)
    dut._log.info("unicast decided with %d broadcasts waiting and %d copies decided",
                  waiting, len(events) - len(unicast))
    assert waiting > 0, "the broadcasts did not wait for PDs"

    # host 0 drains: PDs come back and the copies follow
    env.pd += 400
    await env.wait_for(lambda: int(dut.u_adm.rep_count.value) == 0, "broadcast copies")
    await env.wait_for(lambda: len(env.enqs) - enq_base >= len(unicast) + 7 * b.functions,
                       "enqueues")
    await env.run(10)
    events = env.events[ev_base:]
    assert all(k == EV_ADMIT for _, k, _ in events), "a copy was refused"
    assert len(events) == len(unicast) + 7 * b.functions

    # per queue, unicast frames in arrival order, broadcast copies in frame order
    order = {}
    for e in env.enqs[enq_base:]:
        order.setdefault(e["qid"], []).append(e["head"])
    for qid, got in order.items():
        uni = [h for h in got if h > len(broadcasts)]
        rep = [h for h in got if h <= len(broadcasts)]
        assert uni == sorted(uni), f"queue {qid}: unicast out of order"
        assert rep == sorted(rep), f"queue {qid}: copies out of order"


@cocotb.test()
async def test_flr_sweep(dut):
    """An FLR sweep clears a function from every waiting entry within one pass of the
    queue, its copies are never decided, and they end as refused copies."""
    env = AdmEnv(dut, 24, 4096, 0)
    b = env.b
    rng = env.rng
    env.configure(plain_config(env))
    await env.start()
    heads = iter(range(1, 4096))
    target = 5
    frames = []
    for _ in range(40):
        funcs = set(rng.sample(range(b.functions), rng.randint(2, 6)))
        if rng.random() < 0.7:
            funcs.add(target)
        frames.append(env.frame(sorted(funcs), 0, 200))
    ev_base = len(env.events)
    end_base = len(env.ends)
    decs = await present(env, frames, heads)
    assert decs == [1] * len(frames)

    await Timer(1, unit="ns")
    dut.flr_sweep_func.value = target
    dut.flr_sweep_valid.value = 1
    await env.step()
    await Timer(1, unit="ns")
    dut.flr_sweep_valid.value = 0
    cycles = 1
    while not int(dut.flr_sweep_done.value):
        await env.step()
        cycles += 1
        assert cycles < 4 * b.rep_entries, "sweep never finished"
    dut._log.info("sweep of %d entries took %d cycles", b.rep_entries, cycles)
    assert cycles <= b.rep_entries + 8, f"sweep took {cycles} cycles"

    # a frame accepted after the sweep keeps the function
    later = env.frame([target, target + 1], 0, 200)
    await present(env, [later], heads)
    env.pd = 4000
    await env.wait_for(lambda: int(dut.u_adm.rep_count.value) == 0, "queue drained")
    await env.run(20)
    events = env.events[ev_base:]
    want = [(f, EV_ADMIT, 1) for fr in frames for f in fr.funcs() if f != target]
    want += [(target, EV_ADMIT, 1), (target + 1, EV_ADMIT, 1)]
    assert events == want, "copies after the sweep differ from the swept bitmaps"
    ends = env.ends[end_base:]
    swept = [i + 1 for i, fr in enumerate(frames) if target in fr.funcs()]
    assert [e["head"] for e in ends] == swept, "swept copies not reported as refused"
    assert all(e["count"] == 1 for e in ends)


@cocotb.test()
async def test_reserve_follows_charges(dut):
    """MIN copies right behind a headroom copy see the reserve less that copy's PD,
    although the take is still on its way into the reserve's sum. With 108 PDs the eighth
    MIN copy finds exactly 100 free PDs against a reserve of 99."""
    env = AdmEnv(dut, 25, 4096, 108)
    b = env.b
    cfg = RxConfig(b)
    cfg.shared_size = 0
    cfg.host_quota = [4000] * b.hosts
    for f in range(1, 9):
        cfg.min[f] = 10
    cfg.lossless[0][3] = True
    cfg.headroom[0][3] = 100
    env.configure(cfg)
    await env.start()
    for _ in range(3):
        frames = [env.frame([20], 3, 9216)]
        frames += [env.frame([f], 0, 64) for f in range(1, 9)]
        events = len(env.events)
        await env.burst(frames)
        kinds = [kind for _, kind, _ in env.events[events:]]
        assert kinds == [EV_ADMIT] * len(frames), f"copies behind a headroom charge: {kinds}"
        await env.release(1.0)


@cocotb.test()
async def test_reserve_right_behind_charge(dut):
    """A MIN copy in the slot right behind a headroom copy finds exactly 100 free PDs
    against a reserve of 99, so it is admitted. The headroom copy's charge in stage 3 is
    no return to the reserve."""
    env = AdmEnv(dut, 27, 4096, 101)
    b = env.b
    cfg = RxConfig(b)
    cfg.shared_size = 0
    cfg.host_quota = [4000] * b.hosts
    cfg.min[1] = 10
    cfg.lossless[0][3] = True
    cfg.headroom[0][3] = 100
    env.configure(cfg)
    await env.start()
    for _ in range(3):
        frames = [env.frame([20], 3, 9216), env.frame([1], 0, 64)]
        events = len(env.events)
        await env.burst(frames)
        kinds = [kind for _, kind, _ in env.events[events:]]
        assert kinds == [EV_ADMIT] * len(frames), f"a copy right behind a headroom charge: {kinds}"
        await env.release(1.0)


@cocotb.test()
async def test_flr_sweep_under_arrivals(dut):
    """Replicated frames keep arriving while the sweep runs. Every frame accepted up to
    the done pulse loses the function, whether the sweep had passed its row or not, and
    frames accepted later keep it."""
    env = AdmEnv(dut, 26, 4096, 0)
    b = env.b
    rng = env.rng
    cfg = plain_config(env)
    cfg.rep_lossy = b.rep_entries
    cfg.rep_cells = 4000
    env.configure(cfg)
    await env.start()
    target = 9
    heads = iter(range(1, 4096))

    def frame():
        others = [f for f in range(b.functions) if f != target]
        funcs = set(rng.sample(others, rng.randint(1, 4)))
        funcs.add(target)
        return env.frame(sorted(funcs), 0, 64)

    before = [frame() for _ in range(60)]
    await present(env, before, heads)
    during = [frame() for _ in range(b.rep_entries - len(before) - 8)]
    base = len(env.decs)
    await Timer(1, unit="ns")
    dut.flr_sweep_func.value = target
    dut.flr_sweep_valid.value = 1
    start = env.cycle + 1
    done_cycle = None
    ended = 0
    fed = 0
    for _ in range(TIMEOUT):
        # arrivals every cycle, then every fourth cycle, so that they outlast the sweep
        if fed < len(during) and (fed < 200 or env.cycle % 4 == 0):
            env.frm_queue.append(during[fed])
            fed += 1
        await env.step()
        if env.cycle == start:
            await Timer(1, unit="ns")
            dut.flr_sweep_valid.value = 0
        if int(dut.flr_sweep_done.value):
            done_cycle = env.cycle
        for i in range(ended, len(env.decs) - base):
            if env.decs[base + i]:
                env.eop_queue.append((next(heads), 0))
        ended = len(env.decs) - base
        if done_cycle is not None and ended == len(during):
            break
    else:
        raise AssertionError("sweep or decisions did not finish")
    cycles = env.dec_cycles[base:]
    swept_during = sum(1 for c in cycles if c <= done_cycle)
    dut._log.info("sweep from cycle %d to %d, %d of %d arrivals accepted while it ran",
                  start, done_cycle, swept_during, len(during))
    assert 0 < swept_during < len(during), "arrivals did not straddle the done pulse"
    assert done_cycle - start <= 2 * b.rep_entries + 16, \
        f"the sweep took {done_cycle - start} cycles under arrivals"

    ev_base = len(env.events)
    env.pd = 4000
    await env.wait_for(lambda: int(dut.u_adm.rep_count.value) == 0, "queue drained")
    await env.run(20)
    want = []
    for k, fr in enumerate(before + during):
        cleared = k < len(before) or cycles[k - len(before)] <= done_cycle
        want += [(f, EV_ADMIT, 1) for f in fr.funcs() if not (cleared and f == target)]
    got = env.events[ev_base:]
    assert len(got) == len(want), f"{len(got)} copies decided, {len(want)} expected"
    for i, (w, g) in enumerate(zip(want, got)):
        assert w == g, f"copy {i}: expected {w}, decided {g}"


@cocotb.test()
async def test_watchdog_events(dut):
    """Copies for queues in watchdog drop mode are watchdog drop events, unicast or
    replicated, and the other copies of their frames go on."""
    env = AdmEnv(dut, 27, 4096, 4000)
    b = env.b
    cfg = plain_config(env)
    cfg.wdog_drop = {b.queue(3, 0), b.queue(7, 1)}
    env.configure(cfg)
    await env.start()
    frames = [env.frame([3], 0, 64), env.frame([3], 1, 64), env.frame([3, 7, 8], 1, 300),
              env.frame([2, 3, 4], 0, 64), env.frame([7], 1, 1500)]
    events = len(env.events)
    await env.burst(frames)
    got = env.events[events:]
    want = [(3, EV_DROP_WDOG, 1), (3, EV_ADMIT, 1), (3, EV_ADMIT, 1), (7, EV_DROP_WDOG, 1),
            (8, EV_ADMIT, 1), (2, EV_ADMIT, 1), (3, EV_DROP_WDOG, 1), (4, EV_ADMIT, 1),
            (7, EV_DROP_WDOG, 1)]
    assert got == want, f"events {got}"
    await env.release(1.0)
    assert env.model.idle()


# LINE-RATE BROADCASTS AGAINST REP_XOFF
# One 100 Gb/s port at 360 MHz carries 100e9 / 8 / 360e6 bytes per cycle, so a frame
# of W wire bytes (length plus 20) takes W * 0.0288 cycles. The link partner honours
# rep_xoff 1.5 us late, which is 540 cycles.
CYCLES_PER_WIRE_BYTE = Fraction(288, 10000)
RESPONSE_CYCLES = 540


async def line_rate_broadcasts(dut, seed, length, drain):
    """Lossless broadcasts arrive back to back at line rate on port 0 with host 0 stalled,
    so no copy leaves the queue. The partner stops RESPONSE_CYCLES after rep_xoff rises,
    and every frame sent up to then must be kept. With DRAIN the PDs then return, every
    copy is admitted, and rep_xoff falls."""
    env = AdmEnv(dut, seed, 4096, 0)
    b = env.b
    lossless = 3
    cfg = RxConfig(b)
    cfg.shared_size = 0
    cfg.min = [1000] * b.functions
    cfg.lossless[0][lossless] = True
    env.configure(cfg)
    await env.start()
    everyone = list(range(b.functions))
    interval = (length + 20) * CYCLES_PER_WIRE_BYTE
    heads = iter(range(1, 4096))
    adm = dut.u_adm
    ev_base = len(env.events)
    dec_base = len(env.decs)
    start = env.cycle
    sent = 0
    xoff_cycle = None
    peak_entries = 0
    peak_cells = 0
    ended = 0
    for _ in range(20 * TIMEOUT):
        due = start + interval * sent
        stop = xoff_cycle is not None and due > xoff_cycle + RESPONSE_CYCLES
        if not stop and env.cycle >= due:
            env.frm_queue.append(env.frame(everyone, lossless, length))
            sent += 1
        await env.step()
        if xoff_cycle is None and rep_xoff_bits(env) & (1 << lossless):
            xoff_cycle = env.cycle
        peak_entries = max(peak_entries, int(adm.rep_count.value))
        peak_cells = max(peak_cells, int(adm.rep_cells_used.value))
        for i in range(ended, len(env.decs) - dec_base):
            if env.decs[dec_base + i]:
                env.eop_queue.append((next(heads), 0))
        ended = len(env.decs) - dec_base
        if stop and not env.frm_queue and ended == sent:
            break
    else:
        raise AssertionError("arrivals never stopped")
    await env.run(10)
    peak_entries = max(peak_entries, int(adm.rep_count.value))
    peak_cells = max(peak_cells, int(adm.rep_cells_used.value))
    after = sent - int((xoff_cycle - start) / interval) - 1
    dut._log.info("%d-byte broadcasts: rep_xoff at cycle %d, %d frames sent, about %d after "
                  "it, peak %d entries and %d cells of %d", length, xoff_cycle - start, sent,
                  after, peak_entries, peak_cells, cfg.rep_cells)
    decs = env.decs[dec_base:]
    drops = [e for e in env.events[ev_base:] if e[1] == EV_DROP_LOSSLESS]
    assert not drops, f"{len(drops)} lossless broadcasts dropped whole: {drops[:4]}"
    assert decs == [1] * sent, f"{decs.count(0)} of {sent} broadcasts not kept"
    if not drain:
        return

    env.pd = 4000
    total = sent * b.functions
    # every copy is read on its own, at one cell per cycle in all
    for _ in range(total * b.cells(length) + TIMEOUT):
        if len(env.events) - ev_base >= total and int(adm.rep_count.value) == 0:
            break
        await env.step()
    else:
        raise AssertionError("broadcast copies never drained")
    await env.run(10)
    kinds = [k for _, k, _ in env.events[ev_base:]]
    assert kinds == [EV_ADMIT] * total, \
        f"{total - kinds.count(EV_ADMIT)} of {total} copies not admitted"
    assert rep_xoff_bits(env) == 0, "rep_xoff with the queue empty"


@cocotb.test()
async def test_rep_xoff_one_cell_line_rate(dut):
    """64-byte lossless broadcasts at line rate: zero lossless drops with the partner
    stopping within the response time."""
    await line_rate_broadcasts(dut, 28, 64, drain=False)


@cocotb.test()
async def test_rep_xoff_jumbo_line_rate(dut):
    """Jumbo lossless broadcasts at line rate raise rep_xoff on cells long before the
    entry level, and none is dropped."""
    await line_rate_broadcasts(dut, 29, 9216, drain=True)


@cocotb.test()
async def test_rep_xoff_two_cell_line_rate(dut):
    """129-byte lossless broadcasts at line rate fill two cells for 149 wire bytes, the
    worst cell fill, and none is dropped."""
    await line_rate_broadcasts(dut, 30, 129, drain=False)


# Cells kept free above the replication cell level in the small build: one port's
# 252 cells of response, a started jumbo frame of 72 cells, and 87 of skid FIFO.
ROOM_SMALL = 252 + 72 + 87


@cocotb.test()
async def test_rep_xoff_levels(dut):
    """rep_xoff rises for every lossless pair, whatever the classes of the frames waiting,
    at REP_LIMIT.XOFF entries and at REP_CELLS less the room, and falls below both."""
    env = AdmEnv(dut, 31, 4096, 0)
    cfg = plain_config(env)
    cfg.lossless[0][1] = True
    cfg.lossless[0][3] = True
    cfg.rep_xoff = 10
    cfg.rep_cells = ROOM_SMALL + 50
    env.configure(cfg)
    await env.start()
    heads = iter(range(1, 4096))
    pairs = (1 << 1) | (1 << 3)
    three = [1, 5, 20]
    adm = dut.u_adm

    async def drain():
        env.pd = 4000
        await env.wait_for(lambda: int(adm.rep_count.value) == 0, "queue drained")
        await env.run(20)
        env.pd = 0
        assert rep_xoff_bits(env) == 0, "rep_xoff with the queue empty"

    # entry level, reached by lossy frames only
    decs = await present(env, [env.frame(three, 0, 64) for _ in range(9)], heads)
    await env.run(4)
    assert decs == [1] * 9 and rep_xoff_bits(env) == 0, "rep_xoff below both levels"
    decs = await present(env, [env.frame(three, 2, 64)], heads)
    await env.run(4)
    assert decs == [1] and rep_xoff_bits(env) == pairs, \
        f"rep_xoff {rep_xoff_bits(env):#x} at the entry level"
    await drain()

    # cell level of 50 cells, reached by a lossy frame of 49 cells and one more cell
    decs = await present(env, [env.frame(three, 0, 49 * 128)], heads)
    await env.run(4)
    assert decs == [1] and rep_xoff_bits(env) == 0, "rep_xoff at 49 cells"
    decs = await present(env, [env.frame(three, 2, 64)], heads)
    await env.run(4)
    assert decs == [1] and rep_xoff_bits(env) == pairs, \
        f"rep_xoff {rep_xoff_bits(env):#x} at the cell level"
    await drain()


@cocotb.test()
async def test_flr_accept_mask(dut):
    """Frames accepted while a function is in FLR lose its copy at acceptance, although no
    sweep runs, and the lost copies end as refused copies."""
    env = AdmEnv(dut, 32, 4096, 0)
    env.configure(plain_config(env))
    await env.start()
    heads = iter(range(1, 4096))
    target, other = 6, 10
    await Timer(1, unit="ns")
    dut.flr.value = (1 << target) | (1 << other)
    frames = [env.frame([target, 7, 8], 0, 64) for _ in range(4)]
    frames += [env.frame([target, 9], 0, 300), env.frame([target, other], 0, 64)]
    ev_base = len(env.events)
    end_base = len(env.ends)
    decs = await present(env, frames, heads)
    assert decs == [1] * len(frames)
    env.pd = 4000
    await env.wait_for(lambda: int(dut.u_adm.rep_count.value) == 0, "queue drained")
    await env.run(20)
    want = [(7, EV_ADMIT, 1), (8, EV_ADMIT, 1)] * 4 + [(9, EV_ADMIT, 1)]
    got = env.events[ev_base:]
    assert got == want, f"copies decided {got}"
    ends = [(e["head"], e["count"]) for e in env.ends[end_base:]]
    assert ends == [(1, 1), (2, 1), (3, 1), (4, 1), (5, 1), (6, 2)], f"refused copies {ends}"


@cocotb.test()
async def test_reserve_in_pds(dut):
    """The headroom reserve is kept in PDs. Five lossless jumbo frames take five PDs of a
    416-PD reserve, MIN copies for a stalled host take every PD outside it, and the
    jumbo frames are then read. The reserve is back at 416 with 416 PDs free, so 224
    one-cell lossless frames at the next XOFF are all admitted."""
    env = AdmEnv(dut, 33, 4096, 600)
    b = env.b
    cfg = RxConfig(b)
    cfg.shared_size = 0
    cfg.host_quota = [4000] * b.hosts
    for f in range(1, 17):
        cfg.min[f] = 40
    cfg.lossless[0][3] = True
    cfg.headroom[0][3] = 416
    env.configure(cfg)
    await env.start()

    events = len(env.events)
    await env.burst([env.frame([20], 3, 9216) for _ in range(5)])
    await env.burst([env.frame([1 + k % 16], 0, 64) for k in range(200)])
    kinds = [kind for _, kind, _ in env.events[events:]]
    assert kinds == [EV_ADMIT] * (5 + 184) + [EV_DROP_LOSSY] * 16, \
        f"{kinds.count(EV_ADMIT)} copies admitted of 5 jumbo and 200 MIN frames"

    await env.release_copies([cp for cp in env.live if cp.func == 20])
    assert env.pd == 416, f"setup: {env.pd} PDs free"
    events = len(env.events)
    await env.burst([env.frame([21], 3, 64) for _ in range(224)])
    kinds = [kind for _, kind, _ in env.events[events:]]
    drops = kinds.count(EV_DROP_LOSSLESS)
    assert drops == 0, f"{drops} lossless drops of 224 frames after the headroom was read"


@cocotb.test()
async def test_reserve_after_drop(dut):
    """A lossless unicast copy in the HEADROOM pool is dropped at its end with a data error,
    and a MIN copy takes the very next slot. The dropped copy's PD is back in the reserve
    at once, so with 100 PDs free and a reserve of 100 the MIN copy is refused."""
    env = AdmEnv(dut, 34, 4096, 100)
    b = env.b
    cfg = RxConfig(b)
    cfg.shared_size = 0
    cfg.host_quota = [4000] * b.hosts
    cfg.min[1] = 10
    cfg.lossless[0][3] = True
    cfg.headroom[0][3] = 100
    env.configure(cfg)
    await env.start()
    for round_ in range(3):
        lossless = env.frame([20], 3, 64)
        minimum = env.frame([1], 0, 64)
        events = len(env.events)
        decs = len(env.decs)
        env.frm_queue.append(lossless)
        await env.wait_for(lambda: len(env.decs) > decs, "headroom decision")
        assert env.decs[-1] == 1, "the headroom copy was not kept"
        copies = env.model.admit(lossless)
        assert copies[0].pool == HEADROOM, "setup: the copy is not in the headroom pool"
        env.model.drop_frame(copies)
        # the frame record reaches the end-of-frame queue a few cycles after the decision
        await env.run(4)
        env.frm_queue.append(minimum)
        env.eop_queue.append((round_ + 1, 1))
        want = env.model.admit(minimum)
        await env.wait_for(lambda: len(env.events) - events >= 2, "MIN decision")
        await env.run(10)
        got = env.events[events:]
        assert got == [(20, EV_ADMIT, 1), (1, expected_kind(want[0]), 1)], \
            f"events {got}, model refuses the MIN copy: {not want[0].admitted}"
        env.cb += b.cells(lossless.length)
        env.check_counters()


# COPIES THAT WAIT AT THE HEAD
def pause_now(env, port, tclass):
    """XOFF of the pair as the PFC unit raises it with the reset thresholds: headroom or a
    replicated headroom charge held, or the replication queue at a level."""
    b = env.b
    hr = account(env, "port_hr_used", b.ports * b.classes)[port * b.classes + tclass]
    return hr > 0 or rep_hr_charged(env, port, tclass) or \
        bool(rep_xoff_bits(env) & (1 << (port * b.classes + tclass)))


async def drain_waiting(env, frames, copies, what):
    """The read side ends every enqueued copy, oldest first, until all COPIES copies have
    been enqueued and ended and the replication queue is empty."""
    done = 0
    ended = {}
    for _ in range(50 * TIMEOUT):
        if done == copies and int(env.dut.u_adm.rep_count.value) == 0:
            return
        fresh = env.enqs[frames + done:]
        if fresh:
            await release_enqueued(env, fresh, ended)
            done += len(fresh)
        else:
            await env.step()
    raise AssertionError(f"timeout waiting for {what}: {done} of {copies} copies ended")


@cocotb.test()
async def test_rep_wait_for_headroom(dut):
    """A lossless replicated copy that no pool takes waits at the head. 255 lossless
    64-byte frames, each with a copy for function 5, wait below REP_LIMIT.XOFF (256) for
    PDs. Function 5 fails SHARED (its host quota is zero), so its copies go to HEADROOM
    with a replicated headroom charge each, XOFF rises, and the partner goes on sending
    64-byte frames at line rate for 540 cycles. REP_CELLS of 1,664 gives the pair a
    replicated share of 416 cells and PDs. The copies that find it full wait, no copy
    is dropped, and every queue is in order once the host reads."""
    env = AdmEnv(dut, 35, 4096, 0)
    b = env.b
    port, lossless = 0, 3
    victim, other = 5, 20  # hosts 0 and 1
    cfg = RxConfig(b)
    cfg.shared_size = 2000
    cfg.host_quota = [0] + [4000] * (b.hosts - 1)
    cfg.alpha = [9] * b.functions
    cfg.lossless[port][lossless] = True
    cfg.headroom[port][lossless] = 416
    cfg.rep_xoff = b.rep_entries // 2
    # the cell level must stay above the frames queued, and the replicated share
    # (REP_CELLS / 4) is 416
    cfg.rep_cells = 1664
    env.configure(cfg)
    await env.start()
    adm = dut.u_adm
    heads = iter(range(1, 4096))

    def frame():
        return env.frame([victim, other], lossless, 64, port)

    backlog = [frame() for _ in range(255)]
    assert await present(env, backlog, heads) == [1] * len(backlog)
    await env.run(10)
    assert int(adm.rep_count.value) == len(backlog) and not pause_now(env, port, lossless), \
        "setup: the backlog is not waiting below the XOFF levels"

    # PDs return and the partner sends at line rate until 540 cycles after XOFF
    interval = 84 * CYCLES_PER_WIRE_BYTE
    env.pd = 4096
    dec_base = len(env.decs)
    start = env.cycle
    sent = 0
    xoff_cycle = None
    ended = 0
    quiet = 0
    events = len(env.events)
    for _ in range(20 * TIMEOUT):
        due = start + interval * sent
        stop = xoff_cycle is not None and due > xoff_cycle + RESPONSE_CYCLES
        if not stop and env.cycle >= due:
            env.frm_queue.append(frame())
            sent += 1
        await env.step()
        if xoff_cycle is None and pause_now(env, port, lossless):
            xoff_cycle = env.cycle
        for i in range(ended, len(env.decs) - dec_base):
            if env.decs[dec_base + i]:
                env.eop_queue.append((next(heads), 0))
        ended = len(env.decs) - dec_base
        quiet = 0 if len(env.events) != events else quiet + 1
        events = len(env.events)
        if stop and not env.frm_queue and ended == sent and quiet > 100:
            break
    else:
        raise AssertionError("arrivals never stopped")
    total = len(backlog) + sent
    hr = account(env, "port_hr_used", b.ports * b.classes)[port * b.classes + lossless]
    waiting = int(adm.rep_count.value) + int(adm.u_issue.u_replay.replay_valid.value)
    admitted = sum(1 for e in env.enqs if e["qid"] == b.queue(victim, lossless))
    dut._log.info("%d frames, %d sent from cycle %d after the PDs returned, XOFF at %d; "
                  "headroom %d cells, %d copies for function %d admitted, %d frames waiting",
                  total, sent, xoff_cycle - start, xoff_cycle - start, hr, admitted, victim,
                  int(adm.rep_count.value))
    assert env.decs[dec_base:] == [1] * sent, "a frame from the partner was not kept"
    drops = [e for e in env.events if e[1] != EV_ADMIT]
    assert not drops, f"{len(drops)} copies refused with the share full: {drops[:4]}"
    assert hr == 0, f"headroom {hr} cells taken by replicated copies"
    held = rep_hr_cells(env, port, lossless)
    assert held == 416, f"{held} cells under replicated headroom charges when the head waits"
    assert admitted == 416 and waiting, \
        f"{admitted} copies admitted and {waiting} frames waiting with the headroom full"

    # the hosts read, the headroom comes back and every waiting copy follows
    await drain_waiting(env, 0, 2 * total, "the waiting copies")
    await env.run(20)
    assert [e for e in env.events if e[1] != EV_ADMIT] == [], "a copy was refused"
    assert len(env.events) == 2 * total, f"{len(env.events)} copies decided of {2 * total}"
    order = fifo_per_queue(env.enqs)
    every = list(range(1, total + 1))
    for f in (victim, other):
        assert order[b.queue(f, lossless)] == every, f"queue of function {f} out of order"
    for name, count in (("port_hr_used", b.ports * b.classes), ("host_used", b.hosts)):
        assert not any(account(env, name, count)), f"{name} not back at zero"
    assert rep_hr_cells(env, port, lossless) == 0, "replicated headroom charges not returned"


@cocotb.test()
async def test_rep_wait_bound(dut):
    """A waiting head whose PDs never return. Host 1 has no quota and never reads, and the
    watchdog is off. Twelve lossless 64-byte frames go to functions 5 and 20, so the
    copy for function 20 is each entry's last. Four copies fill the pair's replicated
    share of four cells and PDs (REP_CELLS of 16), and the fifth frame's copy waits with eight
    entries held, which is the XOFF level. It is refused as a lossless drop one tick
    after it first waited, later copies for function 20 are refused at once, and every
    entry is decided. Once host 1 has read and a tick has passed without a refusal, a
    copy waits and is admitted again."""
    env = AdmEnv(dut, 38, 4096, 4000)
    b = env.b
    port, lossless = 0, 3
    other, victim = 5, 20  # hosts 0 and 1
    frames, filled = 12, 4
    tick = 1000
    cfg = RxConfig(b)
    cfg.shared_size = 2000
    cfg.host_quota = [4000, 0]
    cfg.alpha = [9] * b.functions
    cfg.lossless[port][lossless] = True
    cfg.headroom[port][lossless] = filled
    cfg.rep_xoff = frames - filled
    cfg.rep_cells = 4 * filled
    cfg.wdog_tick = tick
    env.configure(cfg)
    await env.start()
    adm = dut.u_adm
    pair_bit = 1 << (port * b.classes + lossless)

    def frame():
        return env.frame([other, victim], lossless, 64, port)

    heads = iter(range(1, 4096))
    first_wait = None
    base = len(env.decs)
    env.frm_queue.extend(frame() for _ in range(frames))
    ended = 0
    xoff_seen = []
    for _ in range(tick + TIMEOUT):
        await env.step()
        if first_wait is None and int(adm.rewind.value):
            first_wait = env.cycle
        for i in range(ended, len(env.decs) - base):
            if env.decs[base + i]:
                env.eop_queue.append((next(heads), 0))
        ended = len(env.decs) - base
        if first_wait is not None and env.cycle == first_wait + tick // 2:
            xoff_seen.append(rep_xoff_bits(env))
        if len(env.events) == 2 * frames:
            break
    else:
        raise AssertionError(f"{len(env.events)} copies decided of {2 * frames}")
    await env.run(20)
    assert env.decs[base:] == [1] * frames, "a frame was not accepted"
    assert first_wait is not None, "setup: no copy waited"

    # the wait, the refusal at the bound and the copies refused at once after it
    drop_cycles = [c for c, e in zip(env.event_cycles, env.events) if e[1] != EV_ADMIT]
    dut._log.info("first wait at cycle %d, lossless drops at cycles %s, rep_xoff %s mid-wait",
                  first_wait, drop_cycles, xoff_seen)
    want = []
    for i in range(frames):
        want.append((other, EV_ADMIT, 1))
        want.append((victim, EV_ADMIT if i < filled else EV_DROP_LOSSLESS, 1))
    assert env.events == want, f"events {env.events}, expected {want}"
    assert first_wait + tick <= drop_cycles[0] <= first_wait + tick + 16, \
        f"first refusal {drop_cycles[0] - first_wait} cycles after the wait began, tick {tick}"
    assert drop_cycles[-1] - drop_cycles[0] < 200, "later copies waited after the bound"
    assert xoff_seen == [pair_bit], \
        f"rep_xoff {xoff_seen} with {frames - filled} frames held at a level of {cfg.rep_xoff}"
    assert int(adm.rep_count.value) == 0, "entries left after every copy was decided"
    order = fifo_per_queue(env.enqs)
    assert order[b.queue(other, lossless)] == list(range(1, frames + 1)), "queue out of order"
    assert order[b.queue(victim, lossless)] == list(range(1, filled + 1)), \
        "victim queue holds the wrong copies"
    ends = [(e["copies"], e["count"]) for e in env.ends]
    assert ends == [(2, 1)] * (frames - filled), f"refused-copy reports {ends}"

    # host 1 reads, and after a quiet tick a copy waits again instead of being refused
    await release_enqueued(env, list(env.enqs), {})
    await env.run(tick + 20)
    assert not any(account(env, "port_hr_used", b.ports * b.classes)), "headroom not returned"
    assert rep_hr_cells(env, port, lossless) == 0 and rep_xoff_bits(env) == 0, \
        "replicated charges or rep_xoff left after host 1 read"
    env.enqs.clear()
    hr_used = account(env, "func_headroom_used", b.functions)
    assert not any(hr_used), f"headroom accounts {hr_used}"
    events = len(env.events)
    assert await present(env, [frame() for _ in range(filled + 1)], heads) == [1] * (filled + 1)
    await env.wait_for(lambda: int(adm.u_issue.u_replay.replay_valid.value) == 1
                       or len(env.events) - events == 2 * (filled + 1), "a wait")
    await env.run(tick // 2)
    assert len(env.events) - events == 2 * filled + 1, \
        f"{len(env.events) - events} copies decided half a tick into the second wait"
    firsts = sorted({e["head"] for e in env.enqs})[:filled]
    await release_enqueued(env, [e for e in env.enqs if e["head"] in firsts], {})
    await env.wait_for(lambda: len(env.events) - events == 2 * (filled + 1), "the waiting copy")
    await env.run(20)
    assert env.events[events:] == [(f, EV_ADMIT, 1) for _ in range(filled + 1)
                                   for f in (other, victim)], \
        f"events after the quiet tick {env.events[events:]}"


@cocotb.test()
async def test_ride_limit_keeps_min(dut):
    """Replicated copies in the HEADROOM pool of a pair hold at most REP_CELLS / 4 PDs in
    the small build. The shared pool is full and lossless broadcasts to every function but
    function 1 arrive with their hosts stalled, so every copy after a frame's first rides
    on its one-cell headroom charge. The riders stop at 128 PDs, and function 1 still finds
    a PD for each copy within its min, as does a lossless unicast frame within the
    headroom. The PDs cover the pools and REP_CELLS exactly as the register rule asks."""
    b = load("small")
    pds = 10 + 33 + 416 + 512
    env = AdmEnv(dut, 36, 4096, pds)
    g = 1
    port, lossless = 0, 3
    cfg = RxConfig(b)
    cfg.min[g] = 10
    cfg.shared_size = 33
    cfg.host_quota = [4000] * b.hosts
    cfg.alpha = [9] * b.functions
    cfg.lossless[port][lossless] = True
    cfg.headroom[port][lossless] = 416
    cfg.rep_cells = 512
    env.configure(cfg)
    await env.start()
    adm = dut.u_adm
    others = [f for f in range(b.functions) if f != g]

    # lossy one-cell frames of the other functions fill the shared pool
    await env.burst([env.frame([f], 0, 64) for f in others])
    assert env.model.shared_total == cfg.shared_size, "setup: the shared pool is not full"
    base_enq = len(env.enqs)
    base_ev = len(env.events)

    # broadcasts that would take every PD left without the limit
    floods = (pds - len(others)) // len(others) + 4
    heads = iter(range(1, 4096))
    assert await present(env, [env.frame(others, lossless, 64, port)
                               for _ in range(floods)], heads) == [1] * floods
    quiet = 0
    while quiet < 200:
        events = len(env.events)
        await env.step()
        quiet = 0 if len(env.events) != events else quiet + 1
    riders = unpack(int(adm.u_reserve.rep_held.value), b.ports * b.classes)[
        port * b.classes + lossless]
    limit = cfg.rep_cells // (b.ports * b.classes)
    flood_events = env.events[base_ev:]
    dut._log.info("%d broadcasts of %d copies: %d copies admitted, %d PDs held by "
                  "replicated headroom copies, %d PDs free", floods, len(others),
                  len(flood_events), riders, env.pd)
    assert [k for _, k, _ in flood_events] == [EV_ADMIT] * limit and riders == limit, \
        f"{len(flood_events)} copies decided and {riders} riders against a limit of {limit}"

    # function 1 within its min, and a lossless unicast frame within the headroom
    mins = [env.frame([g], 0, 64) for _ in range(cfg.min[g])]
    unicast = env.frame([2], lossless, 64, port)
    events = len(env.events)
    assert await present(env, mins + [unicast], iter(range(4000, 4096))) == [1] * 11, \
        "a unicast frame was refused beside the broadcasts"
    await env.wait_for(lambda: len(env.events) - events >= 11, "unicast decisions")
    await env.run(20)
    got = env.events[events:]
    assert got == [(g, EV_ADMIT, 1)] * 10 + [(2, EV_ADMIT, 1)], f"unicast copies {got}"

    # the hosts read, and the broadcasts follow with no copy refused and queues in order
    await env.wait_for(lambda: len(env.enqs) - base_enq >= limit + 11, "unicast enqueues")
    await drain_waiting(env, base_enq, floods * len(others) + 11, "the broadcasts")
    await env.run(20)
    assert all(k == EV_ADMIT for _, k, _ in env.events), "a copy was refused"
    for qid, got in fifo_per_queue(env.enqs[base_enq:]).items():
        flood = [h for h in got if h < 4000]
        assert flood == sorted(flood), f"queue {qid}: broadcast copies out of order"


# Copies the read side ends per cycle, slower than admission's cell reads, so that the
# pools fill and the head waits
READ_SIDE_RATE = 0.1


@cocotb.test()
async def test_wait_random(dut):
    """Unicast and replicated frames of two lossless and two lossy classes arrive at random
    while a random read side ends copies, with headroom, PDs and the replicated headroom
    limit all small, so the head waits and replays often and unicast passes it. Every
    copy of a kept lossless replicated frame is admitted exactly once, the copies of each
    queue are enqueued in frame order, and the accounts end at zero."""
    env = AdmEnv(dut, 37, 4096, 300)
    b = env.b
    rng = env.rng
    cfg = RxConfig(b)
    cfg.shared_size = 150
    cfg.host_quota = [120, 400]
    cfg.alpha = [rng.choice([4, 6, 9]) for _ in range(b.functions)]
    cfg.min = [rng.choice([0, 0, 4]) for _ in range(b.functions)]
    cfg.lossless[0][2] = cfg.lossless[0][3] = True
    cfg.headroom[0][2], cfg.headroom[0][3] = 40, 90
    cfg.rep_lossy = 64
    cfg.rep_cells = 160  # 40 replicated headroom PDs per pair
    env.configure(cfg)
    await env.start()
    adm = dut.u_adm

    frames = []
    for _ in range(700):
        copies = 1 if rng.random() < 0.6 else rng.randint(2, 8)
        funcs = sorted(rng.sample(range(b.functions), copies))
        frames.append(env.frame(funcs, rng.randrange(b.classes),
                                rng.choice([64, 64, 129, 300, 1500])))
    heads = {}  # frame index -> head cell
    ended = {}
    held = []  # enqueued copies not yet ended
    fed = 0
    released = 0
    waits = 0
    ends_seen = 0
    for _ in range(60 * TIMEOUT):
        if fed < len(frames) and not env.frm_queue and rng.random() < 0.3:
            env.frm_queue.append(frames[fed])
            fed += 1
        was_waiting = int(adm.u_issue.u_replay.replay_valid.value)
        await env.step()
        waits += int(adm.rewind.value)
        for i in range(len(heads), len(env.decs)):
            heads[i] = i + 1
            if env.decs[i]:
                env.eop_queue.append((i + 1, 0))
        held.extend(env.enqs[released + len(held):])
        for end in env.ends[ends_seen:]:
            left = ended.setdefault(end["head"], [end["copies"], False])
            left[0] -= end["count"]
            left[1] = left[1] or bool(end["hr"])
            if left[0] == 0 and end["count"] != end["copies"]:
                env.cb += end["ncells"]
                if left[1]:
                    env.hr_queue.append((frames[end["head"] - 1].port,
                                         frames[end["head"] - 1].tclass, end["ncells"], 1))
        ends_seen = len(env.ends)
        if held and rng.random() < READ_SIDE_RATE:
            pick = rng.randrange(min(len(held), 4))
            release_enqueued_now(env, held.pop(pick), ended)
            released += 1
        if (fed == len(frames) and len(env.decs) == len(frames) and not was_waiting
                and int(adm.rep_count.value) == 0 and not held and not env.eop_queue
                and int(adm.pend_count.value) == 0 and int(adm.eop_count.value) == 0):
            break
    else:
        raise AssertionError(f"stuck: {fed} frames fed, {len(env.decs)} decided, "
                             f"{int(adm.rep_count.value)} entries waiting")
    await env.run(20)
    dut._log.info("%d frames, %d rewinds at stage 3, %d copies enqueued", len(frames), waits,
                  len(env.enqs))
    assert waits > 50, f"setup: the head waited only {waits} times"

    by_head = {}
    for e in env.enqs:
        by_head.setdefault(e["head"], []).append(e["qid"])
    for i, fr in enumerate(frames):
        funcs = fr.funcs()
        got = by_head.get(heads[i], [])
        if len(funcs) > 1 and env.decs[i] and cfg.lossless[fr.port][fr.tclass]:
            want = [b.queue(f, fr.tclass) for f in funcs]
            assert got == want, f"frame {i} to {funcs}: copies enqueued for {got}"
        assert len(got) == len(set(got)), f"frame {i}: a copy enqueued twice"
    for qid, order in fifo_per_queue(env.enqs).items():
        rep = [h for h in order if len(frames[h - 1].funcs()) > 1]
        assert rep == sorted(rep), f"queue {qid}: replicated copies out of frame order"
    for name, count in (("func_min_used", b.functions), ("func_shared_used", b.functions),
                        ("func_headroom_used", b.functions), ("host_used", b.hosts),
                        ("port_hr_used", b.ports * b.classes)):
        assert not any(account(env, name, count)), f"{name} not back at zero"
    assert not any(unpack(int(adm.u_reserve.rep_held.value), b.ports * b.classes)), \
        "replicated headroom PDs not back at zero"


def release_enqueued_now(env, enq, frames):
    """The read side ends one enqueued copy without waiting for it to pass."""
    held = Held(env.b, enq)
    env.rel_queue.append(held)
    env.pd += 1
    left = frames.setdefault(enq["head"], [enq["copies"], False])
    left[0] -= 1
    left[1] = left[1] or held.pool == HEADROOM
    if left[0] == 0:
        env.cb += held.ncells
        if left[1]:
            env.hr_queue.append((held.port, held.tclass, held.ncells, int(held.replicated)))


# RANDOM RUNS OF A WAITING HEAD AGAINST THE MODEL
# The bench takes one action at a time (a frame, a release, an FLR, a drop mode change or a
# commit) and lets the design settle before the next. The model's head is stepped in every
# cycle, as the design retries its head in every free cycle, so each waiting copy is decided
# against the same accounts and configuration. Actions keep clear of the edges of the wait
# bound, where the design may decide a few cycles apart from the model.
WAIT_TICK = 3000  # wait bound T, a few FLR sweeps of the small build long
EDGE_MARGIN = 64  # cycles kept free of actions around a bound edge
REWIND_COPIES = 4  # copies after a head entry that a sweep leaves alone


class WaitRun:
    def __init__(self, env):
        self.env = env
        self.b = env.b
        self.model = env.model
        self.cfg = env.model.cfg
        self.want_events = []
        self.want_decs = []
        self.want_enqs = []
        self.want_ends = []
        self.checked = {"events": 0, "enqs": 0, "ends": 0, "decs": 0}
        self.frames = {}
        self.dec_fids = []  # frames in arrival order, as the design decides them
        self.decs_ended = 0
        self.ends_seen = 0
        self.live = []  # admitted copies not yet released, oldest first
        self.hr_at_end = {}  # head -> headroom charge the design's end report returns
        self.waited = set()  # (fid, func) of copies that went back to the head
        self.history = []  # recent actions, for a failure message
        self.copies = {}  # fid -> the model's copies
        self.tally = {}

    def count(self, what, n=1):
        self.tally[what] = self.tally.get(what, 0) + n

    # MODEL DECISIONS
    def record(self, copies):
        b = self.b
        for cp in copies:
            if cp.reason in ("queued", "wait", "cleared", "error"):
                continue
            self.want_events.append((cp.func, expected_kind(cp), 1))
            if cp.replicated:
                self.count("replicated " + ("admitted" if cp.admitted else cp.reason))
                if cp.admitted and (cp.fid, cp.func) in self.waited:
                    self.count("admitted after waiting")
                if cp.reason == "limit" and cp.lossless:
                    self.count("refused at the bound")
            if cp.admitted:
                fr = self.frames[cp.fid]
                self.want_enqs.append({
                    "qid": b.queue(cp.func, cp.tclass), "head": cp.fid + 1, "len": fr.length,
                    "port": fr.port, "pool": POOL_CODE[cp.pool], "hr": int(cp.hr_frame),
                    "lossless": int(cp.lossless), "ecn": int(cp.ecn),
                    "copies": len(fr.funcs())})
                self.live.append(cp)
        for fid, refused, charged in self.model.entry_ends:
            fr = self.frames[fid]
            if refused:
                self.want_ends.append({"head": fid + 1, "ncells": b.cells(fr.length),
                                       "copies": len(fr.funcs()), "count": refused,
                                       "hr": int(charged)})
                # an entry whose admitted copies have all been read ends the frame itself
                if charged and fid not in self.model.frames:
                    self.hr_at_end[fid + 1] = (fr.port, fr.tclass, b.cells(fr.length), 1)
        self.model.entry_ends.clear()

    # ONE CYCLE
    async def cycle(self):
        env = self.env
        await env.step()
        for i in range(self.decs_ended, len(env.decs)):
            if env.decs[i]:
                env.eop_queue.append((self.dec_fids[i] + 1, 0))
        self.decs_ended = len(env.decs)
        self.record(self.model.step(now=env.cycle, limit=None))
        waiting = self.model.waiting_copy
        if waiting is not None and (waiting.fid, waiting.func) not in self.waited:
            self.waited.add((waiting.fid, waiting.func))
            self.count("waits")
        for end in env.ends[self.ends_seen:]:
            hr = self.hr_at_end.pop(end["head"], None)
            if hr is not None:
                env.hr_queue.append(hr)
        self.ends_seen = len(env.ends)
        self.compare()

    def compare(self):
        env = self.env
        for name, got, want in (("events", env.events, self.want_events),
                                ("enqs", env.enqs, self.want_enqs),
                                ("ends", env.ends, self.want_ends),
                                ("decs", env.decs, self.want_decs)):
            start = self.checked[name]
            for i in range(start, min(len(got), len(want))):
                if got[i] != want[i]:
                    self.history.append(
                        f"FLR {sorted(self.cfg.flr)}, drop mode {sorted(self.cfg.wdog_drop)}, "
                        "frames " + "; ".join(
                            f"{fid}: " + " ".join(f"{cp.func}{cp.reason[:2]}" for cp in copies)
                            for fid, copies in list(self.copies.items())[-8:]))
                if got[i] != want[i] and name == "ends":
                    fid = want[i]["head"] - 1
                    self.history.append(f"copies of frame {fid}: " + ", ".join(
                        f"{cp.func} {cp.reason or cp.pool}" for cp in self.copies[fid]))
                assert got[i] == want[i], \
                    (f"cycle {env.cycle}, {name} {i}: design {got[i]}, model {want[i]}, "
                     f"after {'; '.join(self.history[-6:])}; design {got[i - 6:i + 3]}, "
                     f"model {want[i - 6:i + 3]}")
            self.checked[name] = min(len(got), len(want))
            if len(got) > len(want) and name == "ends":
                fid = got[len(want)]["head"] - 1
                self.history.append(f"copies of frame {fid}: " + ", ".join(
                    f"{cp.func} {cp.reason or cp.pool}" for cp in self.copies.get(fid, [])))
            assert len(got) <= len(want), \
                (f"cycle {env.cycle}: design {name} {got[len(want):][:3]} beyond the model's, "
                 f"after {'; '.join(self.history[-6:])}")

    def settled(self):
        env = self.env
        return (len(env.events) == len(self.want_events) and len(env.enqs) == len(self.want_enqs)
                and len(env.ends) == len(self.want_ends) and len(env.decs) == len(self.want_decs)
                and not env.frm_queue and not env.eop_queue and not env.rel_queue
                and not env.hr_queue)

    async def settle(self, what):
        self.history.append(f"{what} at cycle {self.env.cycle}")
        quiet = 0
        for _ in range(TIMEOUT):
            await self.cycle()
            quiet = quiet + 1 if self.settled() else 0
            if quiet >= 16:
                self.env.check_counters()
                return
        env = self.env
        raise AssertionError(
            f"{what}: design {len(env.events)} events, {len(env.enqs)} enqueues, "
            f"{len(env.ends)} reports, model {len(self.want_events)}, {len(self.want_enqs)}, "
            f"{len(self.want_ends)}; last model events {self.want_events[-3:]}")

    # BOUND EDGES
    def edges(self):
        m = self.model
        out = []
        if m.waiting_copy is not None and m.wait_start is not None:
            out.append(m.wait_start + m.wait_bound())
        if m.bound_until is not None:
            out.append(m.bound_until)
        return out

    async def clear_of_edges(self, span):
        """Idle until no bound edge falls near the next SPAN cycles."""
        while True:
            now = self.env.cycle
            span_now = span + 2 * self.model.waiting()
            near = [e for e in self.edges()
                    if now - EDGE_MARGIN <= e <= now + span_now + EDGE_MARGIN]
            if not near:
                return
            while self.env.cycle < max(near) + EDGE_MARGIN:
                await self.cycle()
            await self.settle("the wait bound")

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle()
        await self.settle("idle cycles")

    # ACTIONS
    def uncertain(self, fr):
        """Whether the acceptance of replicated frame FR hangs on which copies the waiting
        head has issued, which the specification leaves open."""
        if len(fr.funcs()) < 2:
            return False
        fewest, most = self.model.rep_entries()
        limits = [self.b.rep_entries]
        if not self.cfg.lossless[fr.port][fr.tclass]:
            limits.append(self.cfg.rep_lossy)
        return any(fewest < limit <= most for limit in limits)

    async def frame(self, fr):
        await self.clear_of_edges(40)
        if self.uncertain(fr):
            # Send it lossless instead, or to its first function alone, so that the count
            # of entries does not decide it.
            lossless = [c for c in range(self.b.classes) if self.cfg.lossless[fr.port][c]]
            fr = Frame(fr.fid, fr.port, fr.bitmap, lossless[0], fr.length) if lossless else fr
            if self.uncertain(fr):
                fr = Frame(fr.fid, fr.port, 1 << fr.funcs()[0], fr.tclass, fr.length)
            self.count("moved off an uncertain entry count")
        self.frames[fr.fid] = fr
        self.dec_fids.append(fr.fid)
        copies = self.model.admit(fr, now=self.env.cycle)
        self.copies[fr.fid] = copies
        self.want_decs.append(kept(copies))
        if copies and copies[0].whole:
            self.want_events.append((copies[0].func, expected_kind(copies[0]),
                                     copies[0].whole))
            self.count("dropped whole")
        else:
            self.record(copies)
        if any(cp.reason == "cleared" for cp in copies):
            self.count("masked at acceptance")
        self.env.frm_queue.append(fr)
        await self.settle(f"frame {fr.fid} to {fr.funcs()}")

    async def release(self, cp):
        await self.clear_of_edges(40)
        env = self.env
        self.live.remove(cp)
        charge = self.model.frames[cp.fid][1]
        self.model.release(cp)
        env.rel_queue.append(cp)
        env.pd += 1
        if cp.fid not in self.model.frames and charge is not None:
            env.hr_queue.append(tuple(charge) + (int(cp.replicated),))
        await self.settle(f"release of frame {cp.fid} for function {cp.func}")

    async def inputs(self):
        """Leave the read-only phase of the last step, so that inputs can be driven."""
        await Timer(1, unit="ns")

    def rewound(self):
        """Functions of the copies that go back to the head with a waiting copy. Which copies
        decided after the waiting one are rewound with it, and so refused rather than swept,
        depends on the pipeline and is not specified, so sweeps leave these functions out:
        the rest of the head entry and the next REWIND_COPIES copies."""
        if self.model.waiting_copy is None:
            return set()
        entries = list(self.model.rep_queue)
        out = {cp.func for cp in entries[0][0][entries[0][1]:]}
        later = [cp.func for copies, index, _ in entries[1:] for cp in copies[index:]
                 if cp.reason == "queued"]
        return out | set(later[:REWIND_COPIES])

    async def flr_start(self, func, sweep):
        """FLR of FUNC. A sweep runs only while no copy can be decided until it ends: the
        queue is empty, or its head waits for another function far from a bound edge.
        Otherwise the FLR starts without one, as when another FLR's sweep holds the engine."""
        b = self.b
        d = self.env.dut
        now = self.env.cycle
        waiting = self.model.waiting_copy
        if (any(e >= now - EDGE_MARGIN for e in self.edges()
                if e <= now + 2 * b.rep_entries + 40 + EDGE_MARGIN)
                or func in self.rewound()):
            sweep = False
        queue = "; ".join(f"{copies[0].fid}: " + " ".join(f"{cp.func}{cp.reason[:1]}"
                                                          for cp in copies[index:])
                          for copies, index, _ in self.model.rep_queue)
        self.history.append(f"start of FLR of {func} (sweep {int(sweep)}) at cycle {now} with "
                            f"queue {queue}")
        await self.inputs()
        self.cfg.flr.add(func)
        d.flr.value = sum(1 << f for f in self.cfg.flr)
        if sweep:
            self.count("sweeps")
            self.count("cleared by a sweep", len(self.model.flr_sweep(func)))
            d.flr_sweep_func.value = func
            d.flr_sweep_valid.value = 1
            await self.cycle()
            await self.inputs()
            d.flr_sweep_valid.value = 0
            for _ in range(4 * b.rep_entries):
                await self.cycle()
                if int(d.flr_sweep_done.value):
                    break
            else:
                raise AssertionError(f"the sweep of function {func} never ended")
        await self.settle(f"FLR of function {func}")

    async def flr_end(self, func):
        await self.inputs()
        self.cfg.flr.discard(func)
        self.env.dut.flr.value = sum(1 << f for f in self.cfg.flr)
        await self.settle(f"end of the FLR of function {func}")

    async def drop_mode(self, q, on):
        await self.inputs()
        if on:
            self.cfg.wdog_drop.add(q)
        else:
            self.cfg.wdog_drop.discard(q)
        self.env.dut.wd_drop.value = sum(1 << x for x in self.cfg.wdog_drop)
        await self.settle(f"drop mode {int(on)} of queue {q}")

    async def reset(self):
        """Reset at a quiet point. Every account, entry and wait starts again, the read side
        forgets what it held, and FLR and drop mode end with the block reset. A frame can
        follow in the first cycle after the initialization sweep."""
        env = self.env
        d = env.dut
        await self.inputs()
        d.rst_n.value = 0
        for _ in range(3):
            await env.step()
        await self.inputs()
        self.cfg.flr.clear()
        self.cfg.wdog_drop.clear()
        env.drive(self.cfg)
        d.rst_n.value = 1
        env.pd = env.pds
        self.model = env.model = RxAdmission(self.cfg, free_cells=env.cells, free_pds=env.pds)
        self.live = []
        self.hr_at_end = {}
        for _ in range(self.b.queues + 10):
            await env.step()
        assert int(d.init_done.value) == 1, "accounts never finished their sweep after reset"
        self.count("resets")
        self.history.append(f"reset at cycle {env.cycle}")
        env.check_counters()

    async def commit(self, change):
        """Commit handshake. CHANGE edits the configuration in the cycle admission
        acknowledges, which is when the shadow reaches the active copy."""
        d = self.env.dut
        await self.inputs()
        d.commit_req.value = 1
        for _ in range(TIMEOUT):
            await self.cycle()
            if int(d.commit_ack.value):
                break
        else:
            raise AssertionError("admission never acknowledged the commit")
        await self.inputs()
        change(self.cfg)
        self.env.drive(self.cfg)
        d.commit_req.value = 0
        self.count("commits")
        await self.settle("a commit")


def wait_config(b, rng):
    cfg = RxConfig(b)
    cfg.shared_size = 24
    cfg.host_quota = [24, 60]
    cfg.alpha = [rng.choice([4, 6, 9]) for _ in range(b.functions)]
    cfg.min = [rng.choice([0, 0, 2]) for _ in range(b.functions)]
    cfg.lossless[0][2] = cfg.lossless[0][3] = True
    cfg.headroom[0][2], cfg.headroom[0][3] = 6, 12
    cfg.ecn_enable[1] = True
    cfg.ecn_thr[1] = 5
    cfg.rep_lossy = 32
    cfg.rep_cells = 64  # a replicated share of 16 cells and PDs per pair
    cfg.wdog_tick = WAIT_TICK
    return cfg


def random_change(b, rng, run):
    """One configuration change of a commit, often aimed at the waiting copy."""
    waiting = run.model.waiting_copy
    kind = rng.choice(["headroom", "share", "share", "min", "lossless", "shared", "enable"])
    func = waiting.func if waiting is not None and rng.random() < 0.6 \
        else rng.randrange(b.functions)
    tclass = rng.choice([2, 3]) if waiting is None else waiting.tclass

    def change(cfg):
        # a class made lossy by an earlier commit is mostly lossless again
        for c in (2, 3):
            if not cfg.lossless[0][c] and rng.random() < 0.7:
                cfg.lossless[0][c] = True
        if kind == "headroom":
            cfg.headroom[0][tclass] = rng.randint(2, 24)
        elif kind == "share":
            cfg.rep_cells = rng.choice([32, 64, 120])
        elif kind == "min":
            cfg.min[func] = rng.choice([0, 4, 12])
        elif kind == "lossless":
            cfg.lossless[0][tclass] = not cfg.lossless[0][tclass]
        elif kind == "shared":
            cfg.shared_size = rng.choice([0, 12, 24, 48])
        else:
            disabled = [f for f in range(b.functions) if not cfg.enable[f]]
            if disabled and rng.random() < 0.7:
                cfg.enable[rng.choice(disabled)] = True
            else:
                cfg.enable[func] = False
    run.count("commit " + kind)
    return change


@cocotb.test()
async def test_wait_model_random(dut):
    """Unicast and replicated frames of two lossy and two lossless classes with a small
    headroom and a wait bound of 3,000 cycles, so that the head waits, replays, is admitted
    once room returns, and is refused at the bound. FLRs with and without a sweep, watchdog
    drop mode, commits and resets fall on waiting copies. Every decision, enqueue,
    refused-copy report and account is checked against the model."""
    env = AdmEnv(dut, 39, 4096, 4000)
    env.fixed_cells = 4096
    env.enq_ready_prob = 0.8
    b = env.b
    rng = env.rng
    env.configure(wait_config(b, rng))
    await env.start()
    run = WaitRun(env)
    actions = ["frame"] * 50 + ["release"] * 22 + ["idle"] * 6 + ["flr"] * 6 \
        + ["wdog"] * 6 + ["commit"] * 6 + ["reset"]
    swept_wait = None
    # copies leave the head within the read limit, which leaves fewer waits per action
    for _ in range(2000):
        action = rng.choice(actions)
        if len(run.live) > 60:
            action = "release"
        if action == "frame":
            # frames queue up behind a waiting head
            unicast = 0.3 if run.model.waiting_copy is not None else 0.5
            copies = 1 if rng.random() < unicast else rng.randint(2, 5)
            funcs = sorted(rng.sample(range(b.functions), copies))
            await run.frame(env.frame(funcs, rng.randrange(b.classes),
                                      rng.choice([64, 64, 129, 300, 600])))
        elif action == "release" and run.live:
            for _ in range(rng.randint(1, 3)):
                if run.live:
                    await run.release(run.live[rng.randrange(min(len(run.live), 6))])
        elif action == "idle":
            run.count("idles")
            await run.idle(rng.choice([50, 300, WAIT_TICK]))
        elif action == "flr":
            waiting = run.model.waiting_copy
            # functions with copies queued behind a waiting head
            behind = sorted({cp.func for copies, index, _ in list(run.model.rep_queue)[1:]
                             for cp in copies[index:] if cp.reason == "queued"}
                            - run.rewound())
            ending = [f for f in run.cfg.flr if rng.random() < 0.7]
            if waiting is not None and rng.random() < 0.3:
                # the waiting copy's own function, which the head then refuses
                await run.flr_start(waiting.func, sweep=False)
                run.count("FLR of a waiting copy")
            elif waiting is not None and behind and rng.random() < 0.6:
                await run.flr_start(rng.choice(behind), sweep=True)
            elif ending:
                await run.flr_end(ending[0])
                run.count("FLR ends")
            else:
                others = [f for f in range(b.functions)
                          if waiting is None or f != waiting.func]
                await run.flr_start(rng.choice(others), sweep=True)
        elif action == "wdog":
            waiting = run.model.waiting_copy
            if run.cfg.wdog_drop and rng.random() < 0.5:
                await run.drop_mode(rng.choice(sorted(run.cfg.wdog_drop)), False)
            elif waiting is not None:
                await run.drop_mode(b.queue(waiting.func, waiting.tclass), True)
                run.count("drop mode of a waiting copy")
            else:
                await run.drop_mode(rng.randrange(b.queues), True)
        elif action == "commit":
            await run.commit(random_change(b, rng, run))
        elif action == "reset":
            await run.reset()
        # now and then a new wait gets frames queued behind it and a sweep through them
        waiting = run.model.waiting_copy
        if waiting is not None and waiting is not swept_wait and rng.random() < 0.4:
            swept_wait = waiting
            for _ in range(3):
                funcs = sorted(rng.sample(range(b.functions), rng.randint(2, 5)))
                await run.frame(env.frame(funcs, rng.randrange(b.classes), 64))
            waiting = run.model.waiting_copy
            behind = sorted({cp.func for copies, index, _ in list(run.model.rep_queue)[1:]
                             for cp in copies[index:] if cp.reason == "queued"}
                            - run.rewound())
            if waiting is not None and behind:
                await run.flr_start(rng.choice(behind), sweep=True)

    # the read side drains, every function comes back, and the queue empties
    for f in sorted(run.cfg.flr):
        await run.flr_end(f)
    for q in sorted(run.cfg.wdog_drop):
        await run.drop_mode(q, False)
    for _ in range(50):
        while run.live:
            await run.release(run.live[0])
        if not run.model.rep_queue:
            break
        await run.idle(WAIT_TICK // 4)
    assert not run.model.rep_queue and not run.live, \
        f"{run.model.waiting()} copies still queued after the drain"
    assert run.model.idle(), "model still holds charges after every copy was released"
    env.check_counters()
    dut._log.info("%d frames, %d events, %d enqueues, %d refused-copy reports; %s",
                  len(run.frames), len(env.events), len(env.enqs), len(env.ends),
                  ", ".join(f"{k} {v}" for k, v in sorted(run.tally.items())))
    assert run.tally.get("waits", 0) >= 20, f"setup: the head waited {run.tally.get('waits')} times"
    for what in ("resets", "admitted after waiting", "refused at the bound", "cleared by a sweep", "commits", "FLR of a waiting copy",
                 "drop mode of a waiting copy", "masked at acceptance"):
        assert run.tally.get(what, 0) > 0, f"setup: no {what}"


@cocotb.test()
async def test_rep_headroom_unicast(dut):
    """Design review rows 46 and 50. A lossless unicast frame takes headroom and raises
    XOFF, then ten two-copy lossless jumbo frames are accepted below both replication
    XOFF levels and their copies are decided with MIN and SHARED empty. They take no
    headroom: each frame charges 72 cells of the pair's replicated share (720 with
    REP_CELLS of 2,880), and the queue's count falls as each entry closes. An eleventh
    frame finds the share full and waits at the head. The partner's unicast frames
    within its response (two jumbo frames, 126 129-byte frames and 19 64-byte frames,
    415 cells) all fit the 416 cells of headroom meanwhile, and the next copy finds it
    full. Once the hosts read, the eleventh frame's copies are admitted."""
    env = AdmEnv(dut, 46, 4096, 4000)
    b = env.b
    port, lossless = 0, 3
    first, second = 1, b.funcs_per_host + 1  # hosts 0 and 1
    headroom = 416
    cfg = RxConfig(b)
    cfg.shared_size = 0
    cfg.host_quota = [4000] * b.hosts
    cfg.lossless[port][lossless] = True
    cfg.headroom[port][lossless] = headroom
    cfg.rep_xoff = b.rep_entries // 2
    # a share of 720 cells, and the register rule holds with 416 + 720 + 2,880 of 4,096
    cfg.rep_cells = 2880
    env.configure(cfg)
    await env.start()
    adm = dut.u_adm
    heads = iter(range(1, 4096))

    def hr_used():
        return account(env, "port_hr_used", b.ports * b.classes)[port * b.classes + lossless]

    def unicast(length, func=first):
        return env.frame([func], lossless, length, port)

    # the first unicast frame takes headroom and XOFF rises for the pair
    assert await present(env, [unicast(64)], heads) == [1]
    await env.run(10)
    assert hr_used() == 1 and pause_now(env, port, lossless), "setup: XOFF not raised"

    # ten replicated jumbo frames, decided after XOFF rose
    events = len(env.events)
    enqs = len(env.enqs)
    rep_frames = [env.frame([first, second], lossless, 9216, port) for _ in range(10)]
    assert await present(env, rep_frames, heads) == [1] * len(rep_frames)
    for _ in range(2 * len(rep_frames) * b.cells(9216) + 500):
        if len(env.events) - events == 2 * len(rep_frames):
            break
        await env.step()
    await env.run(20)
    got = env.events[events:]
    assert got == [(f, EV_ADMIT, 1) for _ in rep_frames for f in (first, second)], \
        f"replicated copies decided as {got}"
    pools = [e["pool"] for e in env.enqs[enqs:]]
    assert pools == [POOL_CODE[HEADROOM]] * (2 * len(rep_frames)), f"pools {pools}"
    assert hr_used() == 1, f"headroom {hr_used()} cells after the replicated copies, not 1"
    held = rep_hr_cells(env, port, lossless)
    assert held == 72 * len(rep_frames), f"{held} cells under replicated headroom charges"
    assert int(adm.rep_cells_used.value) == 0, \
        f"replication queue counts {int(adm.rep_cells_used.value)} cells with every entry closed"
    assert rep_hr_charged(env, port, lossless), "replicated charge does not hold XOFF"

    # an eleventh frame finds the share full and waits
    events = len(env.events)
    eleventh = env.frame([first, second], lossless, 9216, port)
    assert await present(env, [eleventh], heads) == [1]
    await env.run(200)
    assert env.events[events:] == [], f"copies decided with the share full: {env.events[events:]}"
    assert int(adm.rep_count.value) + int(adm.u_issue.u_replay.replay_valid.value) > 0, \
        "the eleventh frame is not waiting"

    # the partner's unicast frames within its response fill the headroom exactly
    burst = [unicast(9216), unicast(9216, second)]
    burst += [unicast(129, (first, second)[i % 2]) for i in range(126)]
    burst += [unicast(64) for _ in range(19)]
    assert 1 + sum(b.cells(fr.length) for fr in burst) == headroom
    events = len(env.events)
    assert await present(env, burst, heads) == [1] * len(burst), "a unicast frame was refused"
    await env.wait_for(lambda: len(env.events) - events >= len(burst), "unicast decisions")
    await env.run(10)
    kinds = [kind for _, kind, _ in env.events[events:]]
    assert kinds == [EV_ADMIT] * len(burst), \
        f"{kinds.count(EV_DROP_LOSSLESS)} lossless drops of {len(burst)} unicast frames"
    assert hr_used() == headroom, f"headroom {hr_used()} cells after the response"

    # one cell more is a lossless drop
    events = len(env.events)
    assert await present(env, [unicast(64)], heads) == [0]
    await env.wait_for(lambda: len(env.events) > events, "the last decision")
    assert env.events[events:] == [(first, EV_DROP_LOSSLESS, 1)]

    # the hosts read every copy, the eleventh frame's copies follow, and every count
    # returns to zero
    events = len(env.events)
    enqs = len(env.enqs)
    await release_enqueued(env, list(env.enqs), {})
    await env.wait_for(lambda: len(env.enqs) - enqs >= 2, "the eleventh frame's copies")
    await env.run(20)
    assert env.events[events:] == [(first, EV_ADMIT, 1), (second, EV_ADMIT, 1)], \
        f"the eleventh frame's copies decided as {env.events[events:]}"
    assert rep_hr_cells(env, port, lossless) == 72, "the eleventh frame holds no charge"
    await release_enqueued(env, env.enqs[enqs:], {})
    await env.run(20)
    assert hr_used() == 0, "headroom not returned"
    assert rep_hr_cells(env, port, lossless) == 0, "replicated charges not returned"
    assert int(adm.rep_cells_used.value) == 0, "cells left in the replication queue count"
    assert not rep_hr_charged(env, port, lossless) and not pause_now(env, port, lossless)
    for name, count in (("func_headroom_used", b.functions), ("host_used", b.hosts)):
        assert not any(account(env, name, count)), f"{name} not back at zero"


@cocotb.test()
async def test_rep_lossless_at_decision(dut):
    """A replicated frame accepted while its class is lossy on its port, whose class is
    made lossless by a commit before the frame ends. Its copies are decided after the
    commit, so step 4 sees a lossless class. MIN and SHARED are empty, the first copy
    makes the pair's replicated charge and the second rides on it. Both are admitted to
    HEADROOM and the entry ends with no refused-copy report."""
    env = AdmEnv(dut, 52, 4096, 4000)
    b = env.b
    port, tclass = 0, 2
    funcs = [0, b.funcs_per_host + 1]
    cfg = RxConfig(b)
    cfg.shared_size = 0
    cfg.host_quota = [4000] * b.hosts
    cfg.headroom[port][tclass] = 6
    cfg.rep_cells = 64  # a share of 16 cells per pair
    env.configure(cfg)
    await env.start()

    # accepted while lossy, its end held back
    head = 191
    decs = len(env.decs)
    env.frm_queue.append(env.frame(funcs, tclass, 64, port))
    await env.wait_for(lambda: len(env.decs) > decs, "acceptance")
    assert env.decs[decs:] == [1], "frame not accepted"
    await env.run(20)
    assert env.events == [], f"copies decided before the frame ended: {env.events}"

    # the commit makes the class lossless
    await FallingEdge(dut.clk)
    dut.commit_req.value = 1
    for _ in range(TIMEOUT):
        await env.step()
        if int(dut.commit_ack.value):
            break
    else:
        raise AssertionError("admission never acknowledged the commit")
    await Timer(1, unit="ns")
    cfg.lossless[port][tclass] = True
    env.drive(cfg)
    dut.commit_req.value = 0
    await env.run(10)

    # the end of the frame lets its copies be decided
    env.eop_queue.append((head, 0))
    await env.wait_for(lambda: len(env.events) >= len(funcs), "copy decisions")
    await env.run(20)
    assert env.events == [(f, EV_ADMIT, 1) for f in funcs], \
        f"copies decided as {env.events}, not admitted as lossless"
    pools = [e["pool"] for e in env.enqs]
    assert pools == [POOL_CODE[HEADROOM]] * len(funcs), f"pools {pools}"
    assert rep_hr_cells(env, port, tclass) == 1, "the frame holds no replicated charge"
    assert env.ends == [], f"refused-copy reports {env.ends} for copies that were admitted"
    assert int(dut.u_adm.rep_count.value) == 0, "entry left in the replication queue"



@cocotb.test()
async def test_lossless_mark(dut):
    """Every copy admitted while its class is lossless on the frame's port is marked
    lossless in its PD, whatever its pool: unicast frames in MIN, in SHARED and in
    HEADROOM, and both copies of a replicated frame. Copies of a lossy class on the same
    port are not marked. The host link's watchdog judges the marked copies."""
    env = AdmEnv(dut, 54, 4096, 4000)
    b = env.b
    port, lossless, lossy = 0, 1, 2
    func, other = b.funcs_of(0)[0], b.funcs_of(1)[0]
    cfg = plain_config(env)
    cfg.min[func] = 16
    cfg.shared_size = 40
    cfg.lossless[port][lossless] = True
    cfg.headroom[port][lossless] = 416
    env.configure(cfg)
    await env.start()

    enqs = len(env.enqs)
    frames = [env.frame([func, other], tclass, 512, port) for tclass in (lossless, lossy)]
    frames += [env.frame([func], tclass, 1024, port) for _ in range(10)
               for tclass in (lossless, lossy)]
    await env.burst(frames)
    got = env.enqs[enqs:]
    pools = {e["pool"] for e in got if e["qid"] % b.classes == lossless}
    assert pools == {POOL_CODE[MIN], POOL_CODE[SHARED], POOL_CODE[HEADROOM]}, (
        f"setup: lossless copies in pools {sorted(pools)}, every pool wanted")
    marks = [(e["qid"] % b.classes, e["copies"], e["lossless"]) for e in got]
    assert env.left_out == 0 and [m[1] for m in marks].count(2) == 4, (
        f"setup: replicated copies {marks}, {env.left_out} frames left out")
    wrong = [m for m in marks if m[2] != int(m[0] == lossless)]
    assert not wrong, f"(class, copies, lossless mark) of copies marked wrongly: {wrong}"


# CELLS OUTSIDE THE SHARED POOL'S ROOM
# In these cases the pools are sized to the register rule, with the free cells of the
# bench equal to the sum of the pools, so a copy that passes a pool test but finds no
# physical cell shows a pool that opened before its cells were back.
def rule_config(b, mins, lossless_pair, headroom):
    """Pools at the register rule: SHARED of 100 cells for host 1 only, MINS per function,
    HEADROOM on LOSSLESS_PAIR, a replication queue of 8 cells (a share of 2) and the stall
    reserve of one maximum frame per host. Returns the configuration and the cells the rule
    allows."""
    cfg = RxConfig(b)
    cfg.min = list(mins)
    cfg.shared_size = 100
    cfg.host_quota = [0, 4000]
    cfg.alpha = [9] * b.functions
    port, tclass = lossless_pair
    cfg.lossless[port][tclass] = True
    cfg.headroom[port][tclass] = headroom
    cfg.rep_cells = 8
    share = cfg.rep_cells // (b.ports * b.classes)
    stall = b.hosts * b.cells(b.max_frame)
    return cfg, sum(cfg.min) + cfg.shared_size + headroom + share + cfg.rep_cells + stall


@cocotb.test()
async def test_early_headroom_in_stall_reserve(dut):
    """Design review rows 64 and 85. A host link in drop mode returns the headroom charge of
    the jumbo frame it was reading, and the frame's 72 cells stay held until its chain is
    freed. Lossy frames of host 1 then fill the 72 cells left in SHARED, so every pool is
    full, and the partner refills the pair's reopened headroom of 80 cells with two 40-cell
    lossless frames. The early cells are held in the stall reserve, which the register rule
    sets aside, so SHARED keeps its room and the lossless frames find their cells."""
    b = load("small")
    pair = (0, 3)
    cfg, cells = rule_config(b, [0] * b.functions, pair, 80)
    env = AdmEnv(dut, 64, cells, 4000)
    env.configure(cfg)
    await env.start()
    host0, host1 = b.funcs_of(0), b.funcs_of(1)

    def lossy(count):
        return [env.frame([host1[i % len(host1)]], 0, 512) for i in range(count)]

    # 28 cells of SHARED, then the jumbo frame in the headroom of its pair
    await env.burst(lossy(7))
    await env.burst([env.frame([host0[0]], pair[1], 9216, pair[0])])
    assert env.model.port_hr[pair[0]][pair[1]] == 72, "setup: the jumbo frame took no headroom"
    assert env.cb == cells - 28 - 72

    # the link enters drop mode: the count rises, then the charge goes back
    env.hr_early = env.model.hr_early = 72
    await env.run(2)
    env.model.port_hr[pair[0]][pair[1]] -= 72
    env.model.frames[env.live[-1].fid][1] = None
    env.hr_queue.append((pair[0], pair[1], 72, 0))
    await env.wait_for(lambda: not env.hr_queue, "the headroom return")
    await env.run(6)
    env.check_counters()

    events = len(env.events)
    refill = [env.frame([host0[1]], pair[1], 40 * 128, pair[0]) for _ in range(2)]
    await env.burst(lossy(18) + refill)
    got = [k for _, k, _ in env.events[events:]]
    assert got == [EV_ADMIT] * 20, \
        f"lossy copies and the lossless frames with 72 early cells: {got}"
    assert env.model.port_hr[pair[0]][pair[1]] == 80, "setup: the headroom is not full"
    assert not [k for _, k, _ in env.events if k == EV_DROP_LOSSLESS], "a lossless drop"


@cocotb.test()
async def test_returning_cells_spare_min(dut):
    """Cells held by a stopped link never refuse a function within its MIN. SHARED is full
    with host 1's lossy frames, co-tenant G holds 16 of its 40 MIN cells, and a stopped link
    returns the headroom of a 72-cell frame early, so its 72 cells are held in the stall
    reserve. G's next 16-cell lossy frame is admitted to its MIN pool, and lossy frames of
    host 1 are still refused."""
    b = load("small")
    pair = (0, 3)
    host0, host1 = b.funcs_of(0), b.funcs_of(1)
    g = host0[1]
    mins = [0] * b.functions
    mins[g] = 40
    cfg, cells = rule_config(b, mins, pair, 80)
    env = AdmEnv(dut, 66, cells, 4000)
    env.configure(cfg)
    await env.start()

    def lossy(count):
        return [env.frame([host1[i % len(host1)]], 0, 512) for i in range(count)]

    await env.burst([env.frame([g], 0, 16 * 128)])
    await env.burst([env.frame([host0[0]], pair[1], 9216, pair[0])])
    jumbo = env.live[-1]
    await env.burst(lossy(25))
    assert env.model.min_used[g] == 16 and env.model.shared_total == 100, "setup"
    assert env.model.port_hr[pair[0]][pair[1]] == 72, "setup: the jumbo frame took no headroom"

    # the link enters drop mode: the count rises, then the charge goes back
    env.hr_early = env.model.hr_early = 72
    await env.run(2)
    env.model.port_hr[pair[0]][pair[1]] -= 72
    env.model.frames[jumbo.fid][1] = None
    env.hr_queue.append((pair[0], pair[1], 72, 0))
    await env.wait_for(lambda: not env.hr_queue, "the headroom return")
    await env.run(6)
    env.check_counters()

    events = len(env.events)
    await env.burst([env.frame([g], 0, 16 * 128)] + lossy(2))
    got = [k for _, k, _ in env.events[events:]]
    assert got == [EV_ADMIT, EV_DROP_LOSSY, EV_DROP_LOSSY], \
        f"G within its MIN and host 1's lossy frames with 72 cells past SHARED: {got}"
    assert env.model.min_used[g] == 32, f"G holds {env.model.min_used[g]} MIN cells"


# READ LIMIT OF REPLICATED COPIES
READ_CEILING = 2 * 72  # allowance of cell reads at reset and at most


class ReadSide:
    """Ends every frame once it is decided and ends every enqueued copy at once."""

    def __init__(self, env):
        self.env = env
        self.heads = iter(range(1, 1 << 15))
        self.ended = {}
        self.seen = len(env.decs)
        self.enqs = len(env.enqs)
        self.peak = 0

    async def step(self):
        env = self.env
        await env.step()
        for i in range(self.seen, len(env.decs)):
            if env.decs[i]:
                env.eop_queue.append((next(self.heads), 0))
        self.seen = len(env.decs)
        for e in env.enqs[self.enqs:]:
            release_enqueued_now(env, e, self.ended)
        self.enqs = len(env.enqs)
        self.peak = max(self.peak, int(env.dut.u_adm.rep_count.value))

    async def until(self, cond, what):
        for _ in range(TIMEOUT):
            if cond():
                return
            await self.step()
        raise AssertionError(f"timeout waiting for {what}")


async def unicast_and_copies(dut, seed, uni_every, rep_every, rep_length, cycles):
    """Unicast 129-byte frames (2 cells) every UNI_EVERY cycles and lossy two-copy frames
    of REP_LENGTH bytes every REP_EVERY cycles for CYCLES, with a read side that ends every
    copy at once. Returns the environment, the arrivals in order and the read side."""
    env = AdmEnv(dut, seed, 4096, 4000)
    b = env.b
    env.configure(plain_config(env))
    env.fixed_cells = 4096
    await env.start()
    rep_funcs = rep_functions(b)
    targets = [f for f in b.funcs_of(0) if f not in rep_funcs]
    frames = []
    read = ReadSide(env)
    for k in range(cycles):
        if k % uni_every == 0:
            frames.append(env.frame([targets[(k // uni_every) % len(targets)]], 0, 129))
            env.frm_queue.append(frames[-1])
        if k % rep_every == 1:
            frames.append(env.frame(list(rep_funcs), 1, rep_length))
            env.frm_queue.append(frames[-1])
        await read.step()
    await read.until(lambda: not env.frm_queue, "the last arrivals")
    for _ in range(20):
        await read.step()
    return env, frames, read


def rep_functions(b):
    """Functions that receive only copies of replicated frames in these cases."""
    return (b.funcs_of(0)[1], b.funcs_of(1)[2])


def copy_events(env, base):
    """Decision events of replicated copies and of unicast frames, from event BASE on,
    with their cycles."""
    rep, uni = [], []
    for (func, kind, count), cycle in zip(env.events[base:], env.event_cycles[base:]):
        (rep if func in rep_functions(env.b) else uni).append((func, kind, count, cycle))
    return rep, uni


@cocotb.test()
async def test_rep_read_limit_overload(dut):
    """Finding on the broadcast limit. Unicast takes two cells every three cycles, so a
    third of the cell reads are left, and two-copy broadcasts of two cells each offer one
    cell per cycle. Copies are decided within the reads left, the rest stay in the
    replication queue until its lossy limit drops whole frames, each counted as one lossy
    drop of two copies, and every unicast frame is admitted."""
    env, frames, read = await unicast_and_copies(dut, 20, 3, 4, 129, 3000)
    adm = dut.u_adm
    await read.until(lambda: int(adm.rep_count.value) == 0, "the queue to drain")
    for _ in range(20):
        await read.step()
    rep, uni = copy_events(env, 0)
    unicast = [fr for fr in frames if len(fr.funcs()) == 1]
    assert len(uni) == len(unicast) and all(k == EV_ADMIT for _, k, _, _ in uni), \
        f"{sum(k != EV_ADMIT for _, k, _, _ in uni)} unicast frames refused"

    # cell reads of every admitted copy, unicast and replicated, at one per cycle
    first, last = uni[0][3], max(uni[-1][3], rep[-1][3] if rep else 0)
    admitted = [c for c in rep if c[1] == EV_ADMIT]
    cells = 2 * (len(admitted) + len(uni))
    # the allowance's ceiling, and the few slots between a copy's issue and its event
    slack = READ_CEILING + 2 * 7
    assert cells <= last - first + 1 + slack, \
        f"{cells} cells admitted in {last - first + 1} cycles"
    dut._log.info("%d unicast and %d replicated copies admitted in %d cycles", len(uni),
                  len(admitted), last - first + 1)

    # the queue filled, and every copy is either decided or counted in a whole drop
    drops = [c for c in rep if c[1] == EV_DROP_LOSSY]
    assert drops and all(c[2] == 2 for c in drops), f"whole-frame drops {drops[:4]}"
    assert read.peak >= env.cfg.rep_lossy - 1, \
        f"the replication queue held {read.peak} entries, below its lossy limit"
    offered = 2 * (len(frames) - len(unicast))
    decided = len([c for c in rep if c[1] != EV_DROP_LOSSY])
    assert decided + sum(c[2] for c in drops) == offered, \
        f"{offered} copies offered, {decided} decided and {sum(c[2] for c in drops)} dropped"
    assert all(c[1] == EV_ADMIT for c in rep if c[1] != EV_DROP_LOSSY), "a copy refused"


@cocotb.test()
async def test_rep_read_limit_below(dut):
    """Just below the broadcast limit: unicast takes two cells every three cycles and
    two-copy one-cell broadcasts come every seven cycles, 0.29 of the 0.33 cells per cycle
    left. No copy is refused and the replication queue stays short."""
    env, frames, read = await unicast_and_copies(dut, 21, 3, 7, 64, 4200)
    adm = dut.u_adm
    sent = sum(len(fr.funcs()) for fr in frames)
    await read.until(lambda: int(adm.rep_count.value) == 0 and len(env.events) >= sent,
                     "the last copies")
    for _ in range(20):
        await read.step()
    kinds = [k for _, k, _ in env.events]
    dut._log.info("peak of %d replication entries, %d decisions", read.peak, len(kinds))
    assert kinds == [EV_ADMIT] * sent, f"{sent - kinds.count(EV_ADMIT)} copies refused"
    assert read.peak <= 4, f"the replication queue grew to {read.peak} entries below the limit"


@cocotb.test()
async def test_link_drop_events(dut):
    """While the link of host 0 is in drop mode, every copy for a function of host 0 is a
    watchdog drop event, unicast or replicated, whatever the mode of its queue, and copies
    for host 1 go on. When the link leaves drop mode, host 0's copies are admitted again."""
    env = AdmEnv(dut, 29, 4096, 4000)
    b = env.b
    cfg = plain_config(env)
    cfg.lossless[0][3] = True
    cfg.headroom[0][3] = 416
    env.configure(cfg)
    await env.start()
    host0 = b.funcs_of(0)
    host1 = b.funcs_of(1)
    f, g, k = host0[3], host0[9], host1[2]
    await FallingEdge(dut.clk)
    cfg.link_drop = {0}
    env.drive(cfg)
    await env.run(4)
    frames = [env.frame([f], 0, 64), env.frame([f], 3, 1500), env.frame([k], 3, 64),
              env.frame([f, g, k], 1, 300), env.frame([g], 2, 9000)]
    events = len(env.events)
    await env.burst(frames)
    got = env.events[events:]
    want = [(f, EV_DROP_WDOG, 1), (f, EV_DROP_WDOG, 1), (k, EV_ADMIT, 1), (f, EV_DROP_WDOG, 1),
            (g, EV_DROP_WDOG, 1), (k, EV_ADMIT, 1), (g, EV_DROP_WDOG, 1)]
    assert got == want, f"events in link drop mode {got}, expected {want}"
    await FallingEdge(dut.clk)
    cfg.link_drop = set()
    env.drive(cfg)
    await env.run(4)
    events = len(env.events)
    await env.burst([env.frame([f], 3, 64), env.frame([g], 0, 64)])
    got = env.events[events:]
    assert got == [(f, EV_ADMIT, 1), (g, EV_ADMIT, 1)], f"events after drop mode {got}"
    await env.release(1.0)
    assert env.model.idle()


@cocotb.test()
async def test_min_lowered_below_use(dut):
    """Every pool full, function F holds 200 cells in MIN, and a commit moves 160 cells of
    guarantee from F to G. F's excess counts against SHARED, and G's MIN copies are admitted
    only while the free cells stay above the unused headroom, so the lossless pairs then fill
    their whole headroom in one episode with no lossless drop."""
    cells = 4096
    env = AdmEnv(dut, 31, cells, 4000)
    b = env.b
    cfg = RxConfig(b)
    f, g, big, spill, tenant = 1, 2, 4, 5, 7
    headroom = {2: 208, 3: 208}
    for c, room in headroom.items():
        cfg.lossless[0][c] = True
        cfg.headroom[0][c] = room
    cfg.rep_cells = 0
    cfg.min[f], cfg.min[g], cfg.min[big] = 200, 40, 3240
    # the register rule with every pool full, the stall reserve included
    stall = b.hosts * b.cells(b.max_frame)
    cfg.shared_size = cells - sum(cfg.min) - sum(headroom.values()) - stall
    cfg.host_quota = [cells] * b.hosts
    cfg.alpha = [9] * b.functions
    env.configure(cfg)
    await env.start()
    length = 1024  # 8 cells
    fill = ([env.frame([f], 0, length) for _ in range(25)]
            + [env.frame([g], 0, length) for _ in range(5)]
            + [env.frame([big], 1, length) for _ in range(405)]
            + [env.frame([spill], 1, length) for _ in range(cfg.shared_size // 8)])
    await env.burst(fill)
    assert env.model.min_used[f] == 200 and env.model.min_used[g] == 40, "setup: MIN not full"
    free_before = env.cb

    # the commit moves 160 cells of guarantee from F to G
    d = dut
    await FallingEdge(dut.clk)
    d.commit_req.value = 1
    for _ in range(TIMEOUT):
        await env.step()
        if int(d.commit_ack.value):
            break
    else:
        raise AssertionError("admission never acknowledged the commit")
    await FallingEdge(dut.clk)
    cfg.min[f], cfg.min[g] = 40, 200
    env.drive(cfg)
    d.commit_req.value = 0
    await env.run(12)
    assert env.model.min_excess() == 160, "setup: F's excess is not 160 cells"

    events = len(env.events)
    await env.burst([env.frame([g], 0, length) for _ in range(20)])
    taken = sum(1 for _, kind, _ in env.events[events:] if kind == EV_ADMIT)
    assert taken * 8 <= free_before - sum(headroom.values()) - stall, (
        f"G took {taken * 8} cells of {free_before} free, into the headroom of "
        f"{sum(headroom.values())} cells or the stall reserve of {stall}")

    events = len(env.events)
    lossless = [env.frame([tenant], c, length) for c in headroom for _ in range(26)]
    await env.burst(lossless)
    got = env.events[events:]
    dropped = [e for e in got if e[1] == EV_DROP_LOSSLESS]
    assert not dropped and len(got) == len(lossless), (
        f"{len(dropped)} lossless drops of {len(lossless)} frames filling the headroom")
    hr_used = [env.model.port_hr[0][c] for c in headroom]
    assert hr_used == list(headroom.values()), f"headroom used {hr_used}"
    dut._log.info("MIN lowered below use: G took %d of 20 frames, headroom %s filled", taken,
                  hr_used)
    await env.release(1.0)
    assert env.model.idle()
