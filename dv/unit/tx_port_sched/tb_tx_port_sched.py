"""Port scheduler and token bucket tests against queue, port and bucket models."""

import os
import random
from collections import deque
from fractions import Fraction
from itertools import chain, repeat

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from txp_model import (G, LINK_BYTES_PER_CYCLE, MAX_FRAME, PAUSE_LIMIT, QUANTUM, TAG_FRAC,
                       WIRE_OVERHEAD, FinishTagWfq, TokenModel, charge_units, pair_bound,
                       pair_spread, refill_limit, worst_pair)

LARGE = os.environ.get("TXP_LARGE", "0") == "1"
NF = 260 if LARGE else 34
NC = 8 if LARGE else 4
NQ = NF * NC
MF = 260
MC = 8
TAG_W = 20
TX_CELLS = 8192 if LARGE else 2048
UNSENT_W = (TX_CELLS * 128).bit_length()  # bytes the TX buffer holds, plus one
CELL = 128
EGRESS_FRAMES = 16  # port frame FIFO, in-flight frames included
EGRESS_CELLS = 144
GRANT_DEPTH = 8  # grants the queue manager holds per output
DECISION_MAX = 2 * (-(-TAG_W // 3) + 1) + 8  # two searches and the decision stages
FLR_END = 4  # cycles from an FLR until its grants in the port scheduler have ended
FINISH_TAG_CYCLES = 2500  # about 40 decisions of one quantum at the port's line rate
FINISH_TAG_DECISIONS = 33  # three rounds of the weights 1, 2 and 8

CREDIT, EMPTY, DESC, ABORT, WITHDRAWN, PAUSED = range(6)
SIM_LIMIT_MS = 4  # every test ends well within this, so a hang fails


def cells(length):
    return -(-length // CELL)


def signed16(value):
    return value - (1 << 16) if value & 0x8000 else value


def pack(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (width * i)
    return word


class Env:
    """Queue manager, port and fetch models around one port scheduler."""

    def __init__(self, dut, weights=None, class_weights=None, class_strict=0, port=0,
                 func_port=None, rates=None, bursts=None, period=1024, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.port = port
        self.weights = list(weights or [1] * NF)
        self.shadow_weights = list(self.weights)
        self.class_weights = list(class_weights or [1] * NC)
        self.shadow_class_weights = list(self.class_weights)
        self.class_strict = class_strict
        self.func_port = list(func_port or [port] * NF)
        self.rates = list(rates or [0] * NF)
        self.bursts = list(bursts or [0xFFFF] * NF)
        self.period = period
        self.func_on = [1] * NF
        self.flr = [0] * NF
        self.pause = [0] * NC
        self.queues = [deque() for _ in range(NQ)]
        self.ne_bits = 0
        self.generators = {}  # qid -> iterator of lengths, kept topped up
        self.top_level = 24
        self.held = deque()  # grants accepted, the active one first
        self.egress = deque()  # (qid, len) in the port FIFO, head in flight
        self.egress_cells = 0
        self.link_free = Fraction(0)
        self.cycle = 0
        self.service = []  # (cycle, qid, len) at dequeue
        self.starts = []  # (cycle, qid, len) when the frame starts on the port
        self.grants = []  # (cycle, qid, credit)
        self.dones = []  # (cycle, qid, bytes, frames, reason)
        self.decisions = []  # (cycle, qid) from the scheduler's write stage
        self.fetches = deque()  # (func, len) waiting to be issued, one per cycle
        self.fetch_log = []
        self.deq_log = []
        self.errors = []
        self.watch = set()  # queues that must stay backlogged
        self.ran_empty = set()
        self.token_model = None
        self.token_lag = deque()
        self.arrival = None  # callable per cycle for open-loop traffic
        self.head_started = False
        self.fetched_funcs = set()
        self.snapshot = None
        self.snapshot_wanted = False
        self.state_counts = None
        self.idle_cycles = []  # cycles the port idled with frames queued
        self.model_flags = None
        self.slots_full = False  # the queue manager takes no grant, as with every slot held
        self.port_ready = None  # share of cycles in which the port takes a beat, else line rate
        self.beats_left = 0

    # CONFIGURATION
    def drive_cfg(self):
        dut = self.dut
        pad = [0] * (MF - NF)
        dut.func_port.value = pack(self.func_port + pad, 1)
        dut.func_weight.value = pack(self.weights + pad, 8)
        dut.shadow_func_weight.value = pack(self.shadow_weights + pad, 8)
        dut.func_rate.value = pack(self.rates + pad, 16)
        dut.func_burst.value = pack(self.bursts + pad, 16)
        dut.class_weight.value = pack(self.class_weights + [0] * (MC - NC), 8)
        dut.shadow_class_weight.value = pack(self.shadow_class_weights + [0] * (MC - NC), 8)
        dut.class_strict.value = self.class_strict
        dut.token_period.value = self.period
        dut.func_on.value = pack(self.func_on, 1)
        dut.flr.value = pack(self.flr, 1)
        dut.pause_rx.value = pack(self.pause, 1)

    async def start(self, wait_init=True, run=True):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start()
        dut.port_id.value = self.port
        self.drive_cfg()
        for name in ("cfg_commit", "commit_req", "q_nonempty", "grant_ready", "done_valid",
                     "done_qid", "done_bytes", "done_frames", "done_reason", "deq_valid",
                     "deq_qid", "deq_len", "deq_discard", "fetch_valid", "fetch_func",
                     "fetch_len", "drop_valid", "drop_func", "drop_len"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        if run:
            cocotb.start_soon(self.run())
        if wait_init:
            while not int(dut.init_done.value):
                await FallingEdge(dut.clk)

    async def commit(self, weights=None, class_weights=None, during=None):
        """Write shadow weights, request a commit and apply it when acknowledged."""
        dut = self.dut
        if weights is not None:
            self.shadow_weights = list(weights)
        if class_weights is not None:
            self.shadow_class_weights = list(class_weights)
        self.drive_cfg()
        await FallingEdge(dut.clk)
        dut.commit_req.value = 1
        waited = 0
        while True:
            await FallingEdge(dut.clk)
            waited += 1
            if int(dut.commit_ack.value):
                break
            if during is not None:
                during(waited)
        self.weights = list(self.shadow_weights)
        self.class_weights = list(self.shadow_class_weights)
        self.drive_cfg()
        dut.cfg_commit.value = 1
        dut.commit_req.value = 0
        await FallingEdge(dut.clk)
        dut.cfg_commit.value = 0
        return waited

    # TRAFFIC
    def qid(self, func, tclass):
        return func * NC + tclass

    def feed(self, func, tclass, lengths):
        self.generators[self.qid(func, tclass)] = iter(lengths)

    def push(self, qid, length):
        if not self.queues[qid]:
            self.ne_bits |= 1 << qid
        self.queues[qid].append(length)

    def pop(self, qid):
        length = self.queues[qid].popleft()
        if not self.queues[qid]:
            self.ne_bits &= ~(1 << qid)
        return length

    # ONE CYCLE
    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.step()

    def step(self):
        dut = self.dut
        self.cycle += 1
        dut.done_valid.value = 0
        dut.grant_ready.value = 0
        dut.deq_valid.value = 0
        dut.fetch_valid.value = 0
        dut.drop_valid.value = 0

        # A decision is written at the edge that ends the cycle of dec_write.
        if int(dut.u_sched.dec_write.value):
            self.decisions.append((self.cycle, int(dut.u_sched.w_qid.value)))
        state = int(dut.u_sched.read_valid.value) + int(dut.u_sched.w_count.value)
        if self.snapshot_wanted and state == 0:
            self.snapshot = (read_tags(dut), len(self.decisions))
            self.snapshot_wanted = False
        if self.state_counts is not None:
            key = (int(dut.u_sched.u_search.flight_count.value), state)
            self.state_counts[key] = self.state_counts.get(key, 0) + 1
        if self.token_model is not None:
            self.check_tokens()

        self.drain_port()

        room = len(self.held) < GRANT_DEPTH and not self.slots_full
        deq = None
        if self.held:
            deq = self.serve_grant()
        if room and int(dut.grant_valid.value):
            self.accept_grant()

        fetch = None
        if self.fetches:
            fetch = self.fetches.popleft()
            dut.fetch_valid.value = 1
            dut.fetch_func.value = fetch[0]
            dut.fetch_len.value = fetch[1]
            self.fetch_log.append((self.cycle, fetch[0], fetch[1]))
            self.push(self.qid(fetch[0], fetch[2]), fetch[1])
            fetch = fetch[:2]
        if self.token_model is not None:
            self.log_events(deq=deq, fetch=fetch)

        if self.arrival is not None:
            self.arrival(self)
        for qid, gen in self.generators.items():
            q = self.queues[qid]
            while len(q) < self.top_level:
                self.push(qid, next(gen))
        for qid in self.watch:
            if not self.queues[qid]:
                self.ran_empty.add(qid)
        dut.q_nonempty.value = self.ne_bits

    def drain_port(self):
        if self.port_ready is not None:
            self.drain_beats()
            return
        # A frame is on the wire from its start until link_free and leaves the FIFO
        # then. The next frame starts when the link frees or when it was queued,
        # whichever is later, so back-to-back frames keep the exact line rate.
        while self.egress and self.link_free <= self.cycle:
            qid, length, queued = self.egress[0]
            if self.head_started:
                self.egress.popleft()
                self.egress_cells -= cells(length)
                self.head_started = False
                continue
            begin = max(self.link_free, Fraction(queued))
            self.starts.append((self.cycle, qid, length))
            self.link_free = begin + Fraction(length + WIRE_OVERHEAD) / LINK_BYTES_PER_CYCLE
            self.head_started = True
        if not self.egress and self.ne_bits and self.link_free <= self.cycle:
            self.idle_cycles.append(self.cycle)

    def drain_beats(self):
        # The port takes one 128-byte beat in each cycle its ready is high.
        if not self.egress or self.rng.random() >= self.port_ready:
            return
        qid, length, _ = self.egress[0]
        if not self.head_started:
            self.starts.append((self.cycle, qid, length))
            self.head_started = True
            self.beats_left = cells(length)
        self.beats_left -= 1
        if self.beats_left == 0:
            self.egress.popleft()
            self.egress_cells -= cells(length)
            self.head_started = False

    def accept_grant(self):
        dut = self.dut
        qid = int(dut.grant_qid.value)
        credit = signed16(int(dut.grant_credit.value))
        func, tclass = divmod(qid, NC)
        if any(g["qid"] == qid for g in self.held):
            self.errors.append(f"cycle {self.cycle}: queue {qid} granted twice")
        if int(dut.grant_cont.value):
            self.errors.append(f"cycle {self.cycle}: grant with cont set")
        if int(dut.grant_desc.value) != 0xFFFF:
            self.errors.append(f"cycle {self.cycle}: grant desc {int(dut.grant_desc.value)}")
        if not 0 < credit <= QUANTUM:
            self.errors.append(f"cycle {self.cycle}: grant credit {credit} outside 1..{QUANTUM}")
        if self.func_port[func] != self.port:
            self.errors.append(f"cycle {self.cycle}: function {func} of another port granted")
        dut.grant_ready.value = 1
        self.grants.append((self.cycle, qid, credit))
        self.held.append({"qid": qid, "class": tclass, "credit": credit, "bytes": 0,
                          "frames": 0})

    def serve_grant(self):
        """One frame per cycle, or the end of the active grant."""
        dut = self.dut
        g = self.held[0]
        q = self.queues[g["qid"]]
        reason = None
        if self.pause[g["class"]]:
            reason = PAUSED
        elif g["credit"] <= 0:
            reason = CREDIT
        elif not q:
            reason = EMPTY
        if reason is not None:
            dut.done_valid.value = 1
            dut.done_qid.value = g["qid"]
            dut.done_bytes.value = g["bytes"]
            dut.done_frames.value = g["frames"]
            dut.done_reason.value = reason
            self.dones.append((self.cycle, g["qid"], g["bytes"], g["frames"], reason))
            self.held.popleft()
            return None
        length = q[0]
        if len(self.egress) >= EGRESS_FRAMES or self.egress_cells + cells(length) > EGRESS_CELLS:
            return None
        self.pop(g["qid"])
        self.egress.append((g["qid"], length, self.cycle))
        self.egress_cells += cells(length)
        g["credit"] -= length
        g["bytes"] += length
        g["frames"] += 1
        self.service.append((self.cycle, g["qid"], length))
        func = g["qid"] // NC
        self.deq_log.append((self.cycle, func, length))
        if func not in self.fetched_funcs:
            return None
        # Only frames that came through a fetch are known to the buckets.
        dut.deq_valid.value = 1
        dut.deq_qid.value = g["qid"]
        dut.deq_len.value = length
        dut.deq_discard.value = 0
        return (func, length, 0)

    def log_events(self, deq=None, fetch=None, drop=None):
        dut = self.dut
        refill = int(dut.u_tokens.sweep_func.value) if int(dut.u_tokens.sweep_on.value) else None
        self.token_lag.append({"refill": refill, "deq": deq, "fetch": fetch, "drop": drop,
                               "flr": list(self.flr)})

    def check_tokens(self):
        # The buckets show a cycle's events two edges later.
        dut = self.dut
        if len(self.token_lag) >= 2:
            events = self.token_lag.popleft()
            if any(e.startswith("cycle") for e in self.errors[-1:]):
                self.check_errors()
            # The counts take the FLR level of the cycle after the events.
            self.token_model.cycle(self.rates, self.bursts, self.token_lag[0]["flr"],
                                   refill=events["refill"], deq=events["deq"],
                                   fetch=events["fetch"], drop=events["drop"])
            tokens = int(dut.u_tokens.tokens.value)
            unsent = int(dut.u_tokens.unsent.value)
            for f in range(NF):
                tok = tokens >> (18 * f) & 0x3FFFF
                tok = tok - (1 << 18) if tok >> 17 else tok
                uns = unsent >> (UNSENT_W * f) & ((1 << UNSENT_W) - 1)
                if tok != self.token_model.tokens[f] or uns != self.token_model.unsent[f]:
                    self.errors.append(
                        f"cycle {self.cycle}: function {f} tokens {tok} unsent {uns}, model "
                        f"{self.token_model.tokens[f]} {self.token_model.unsent[f]}")
                    self.token_model.tokens[f] = tok
                    self.token_model.unsent[f] = uns
            # Flags are registered from the counts, so they show the previous state.
            # fetch_ok of a limited function is also low while a fetch of it, seen
            # in either of the two cycles before, has not reached the counts.
            seen = (int(dut.send_ok.value), int(dut.send_full.value), int(dut.fetch_ok.value))
            if self.model_flags is not None:
                fetching = 0
                for event in (events, self.token_lag[0]):
                    if event["fetch"] is not None and self.rates[event["fetch"][0]]:
                        fetching |= 1 << event["fetch"][0]
                expected = (self.model_flags[0], self.model_flags[1],
                            self.model_flags[2] & ~fetching)
                if seen != expected:
                    self.errors.append(f"cycle {self.cycle}: send_ok, send_full, fetch_ok "
                                       f"{[hex(v) for v in seen]}, model "
                                       f"{[hex(v) for v in expected]}")
            model = self.token_model
            self.model_flags = tuple(
                sum(int(check(f, self.rates)) << f for f in range(NF))
                for check in (model.send_ok, model.send_full, model.fetch_ok))

    def check_errors(self):
        assert not self.errors, "\n".join(self.errors[:10])


async def settle(env, cycles):
    for _ in range(cycles):
        await FallingEdge(env.dut.clk)
    env.check_errors()


def mixed_frames(rng, jumbo_share, small=64):
    while True:
        yield MAX_FRAME if rng.random() < jumbo_share else small


def repeat(length):
    while True:
        yield length


def fairness(env, start_cycle, qids, weight, label, g=G):
    sequence = [(qid, length) for cycle, qid, length in env.service
                if cycle >= start_cycle and qid in qids]
    assert len(sequence) > 50, f"{label}: only {len(sequence)} frames served"
    assert not (env.ran_empty & set(qids)), f"{label}: queues ran empty {env.ran_empty}"
    worst, over = worst_pair(sequence, weight, qids, g)
    env.dut._log.info("%s: %d frames, worst spread/bound %.3f for queues %s", label,
                      len(sequence), worst[0], worst[1])
    assert not over, f"{label}: fairness bound exceeded {over[:5]}"
    return worst[0]


def read_tags(dut):
    word = int(dut.u_sched.tag.value)
    return [word >> (TAG_W * q) & ((1 << TAG_W) - 1) for q in range(NQ)]


async def quiet_tags(env):
    """Tags and the count of recorded decisions, taken together by the cycle model
    while no decision is being written."""
    env.snapshot = None
    env.snapshot_wanted = True
    while env.snapshot is None:
        await FallingEdge(env.dut.clk)
    return env.snapshot


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def fairness_in_class(dut):
    """WFQ among functions of one class with weights that are not powers of two,
    64- and 9,216-byte frames, and exact charges over the run."""
    count = min(NF, 12)
    base = [3, 5, 7, 10, 13, 1, 100, 255, 6, 11, 17, 2]
    weights = [1] * NF
    for f in range(count):
        weights[f] = base[f]
    env = Env(dut, weights=weights, seed=11)
    funcs = list(range(count))
    shares = [0.0, 0.02, 0.2, 0.6]
    for f in funcs:
        env.feed(f, 0, mixed_frames(random.Random(100 + f), shares[f % 4]))
    await env.start()
    await settle(env, 2000)
    qids = [env.qid(f, 0) for f in funcs]
    env.watch = set(qids)
    start = env.cycle
    tags0, dec0 = await quiet_tags(env)
    await settle(env, 60000 if not LARGE else 20000)
    tags1, dec1 = await quiet_tags(env)
    fairness(env, start, qids, {env.qid(f, 0): weights[f] for f in funcs}, "one class")
    decided = 0
    for f in funcs:
        q = env.qid(f, 0)
        n = sum(1 for _, qq in env.decisions[dec0:dec1] if qq == q)
        decided += n > 0
        exact = Fraction(n * (QUANTUM << TAG_FRAC), weights[f])
        moved = (tags1[q] - tags0[q]) % (1 << TAG_W)
        assert abs(moved - exact) <= 1, (
            f"function {f} weight {weights[f]}: tag moved {moved} in {n} decisions, exact {exact}")
    # A weight-1 function wins about one decision in 430, so a short run can miss it.
    assert decided >= count - 2, f"only {decided} of {count} functions were decided"
    quo, rem = charge_units(weights[0])
    dut._log.info("charge of weight %d: %d + %d/%d units", weights[0], quo, rem, weights[0])


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def finish_tag_order(dut):
    """Functions of weights 1, 2 and 8 join one class in the same cycle and stay
    backlogged. Every decision sends exactly one quantum and the charges are exact, so
    the order of decisions is the model's order on finish tags, decision for decision:
    the weight-8 function takes the first eight turns and the weight-1 function the
    ninth. Start tags would give the weight-1 function the first turn."""
    weights = [1] * NF
    funcs = {1: 1, 2: 2, 3: 8}
    for f, w in funcs.items():
        weights[f] = w
    env = Env(dut, weights=weights, seed=31)
    await env.start()
    await settle(env, 50)
    for f in funcs:
        env.feed(f, 0, repeat(512))
    decided = len(env.decisions)
    await settle(env, FINISH_TAG_CYCLES)
    model = FinishTagWfq(weights)
    for f in funcs:
        model.join(f)
    seen = [q // NC for _, q in env.decisions[decided:]]
    expected = [model.decide(list(funcs)) for _ in seen]
    assert len(seen) >= FINISH_TAG_DECISIONS, f"only {len(seen)} decisions in the run"
    first = next((k for k, (a, b) in enumerate(zip(seen, expected)) if a != b), None)
    assert first is None, (f"decision {first} went to function {seen[first]}, the model gives "
                           f"{expected[first]} (decided {seen[:first + 4]}, model "
                           f"{expected[:first + 4]})")
    env.check_errors()
    dut._log.info("%d decisions in the model's order, starting %s", len(seen), seen[:12])


async def join_with_debt(env, light, heavy, weight, class_level=False):
    """Queue LIGHT (weight 1) sends 4,095 bytes on its first decision and a 9,216-byte
    frame on the one credit byte of its second, so it is 9,215 bytes in debt. Queue
    HEAVY (weight 8) joins while the second decision is the last one charged, and then
    both stay backlogged. HEAVY sends 46 frames of 2,048 bytes, then 2,047 and 9,216.
    From the jumbo frame on the pair stays within L_i/w_i + L_j/w_j, in exact fractions.

    At the function level the class is paused once the jumbo frame has left, so the
    join waits for no decision. A class is picked again as soon as its last pick is
    written, so at the class level the queue manager takes no grant until HEAVY has
    joined, and the second pick waits for the first grant to end."""
    await env.start()
    await settle(env, 50)
    paused = {light % NC, heavy % NC}
    env.slots_full = class_level
    env.feed(light // NC, light % NC, chain([4095, MAX_FRAME], repeat(QUANTUM)))
    for _ in range(3000):
        await settle(env, 1)
        if class_level and any(q == light for _, q in env.decisions):
            break
        if not class_level and any(q == light and n == MAX_FRAME for _, q, n in env.service):
            break
    else:
        assert False, "the light queue was never decided"
    if not class_level:
        for c in paused:
            env.pause[c] = 1
        env.drive_cfg()
    await settle(env, 200)
    env.feed(heavy // NC, heavy % NC,
             chain([QUANTUM] * 46, [QUANTUM - 1, MAX_FRAME], repeat(QUANTUM)))
    await settle(env, 200)
    join = env.cycle
    env.slots_full = False
    for c in paused:
        env.pause[c] = 0
    env.drive_cfg()
    await settle(env, 2)
    env.watch = {light, heavy}
    await settle(env, 5000)
    # Bytes of the light queue's decisions taken before the join are not counted.
    jumbo = next(c for c, q, n in env.service if q == light and n == MAX_FRAME)
    sequence = [(q, length) for c, q, length in env.service
                if c > max(join, jumbo) and q in (light, heavy)]
    weights = {heavy: weight[0], light: weight[1]}
    spread = pair_spread(sequence, weights, heavy, light)
    bound = pair_bound(weight[0], weight[1])
    light_frames = sum(1 for q, _ in sequence if q == light)
    # Heavy grants between the light queue's jumbo grant and its next grant, against
    # the model, in which HEAVY joins after the light queue's second decision.
    model = FinishTagWfq([weight[1], weight[0]])
    model.decide([0])
    model.decide([0])
    model.join(1)
    expected = 0
    light_turns = 0
    while light_turns < 5:
        won = model.decide([0, 1])
        light_turns += won == 0
        expected += won == 1
    order = [q for _, q, _ in env.grants if q in (light, heavy)]
    first = next(k for k, (_, q, n) in enumerate(env.grants) if q == light and n == 1)
    later = [q for _, q, _ in env.grants[first + 1:] if q in (light, heavy)]
    assert light in later, f"no grant of the light queue after its jumbo grant in {order}"
    ahead = later.index(light)
    env.dut._log.info("after the join: %d frames of the heavy queue, %d of the light one, "
                      "spread %.1f, bound %.1f, %d heavy grants before the light queue's "
                      "next, model %d", len(sequence) - light_frames, light_frames,
                      float(spread), float(bound), ahead, expected)
    assert spread <= bound, f"spread {float(spread)} over the bound {float(bound)}"
    assert ahead <= expected, f"{ahead} heavy grants before the light queue's next, model {expected}"
    assert light_frames >= 3, f"the light queue sent only {light_frames} frames after the join"
    assert not (env.ran_empty & {light, heavy}), f"queues ran empty {env.ran_empty}"
    env.check_errors()


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def join_with_debt_functions(dut):
    """Function level: functions of weights 8 and 1 in one class."""
    weights = [1] * NF
    weights[2] = 8
    env = Env(dut, weights=weights, seed=41)
    await join_with_debt(env, env.qid(1, 0), env.qid(2, 0), (8, 1))


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def join_with_debt_classes(dut):
    """Class level: classes of weights 8 and 1 with one queue each."""
    env = Env(dut, class_weights=[8, 1] + [1] * (NC - 2), seed=43)
    await join_with_debt(env, env.qid(1, 1), env.qid(2, 0), (8, 1), class_level=True)


def sized_frames(rng, low, high):
    while True:
        yield rng.randrange(low, high + 1)


COMMIT_WEIGHTS = [255, 1, 255, 1]
COMMIT_GAP = 8000


async def commit_backlogged(env, keys, weight, class_level=False):
    """Two backlogged queues of weights 1 and 49, each kept with 20 frames of 1,000 to
    2,000 bytes, on a port that is ready in 35% of cycles. The first one's weight is
    committed to 255, 1, 255 and 1, with COMMIT_GAP cycles after each, and the pair must
    stay within L_i/w_i + L_j/w_j, in exact fractions, on every interval after each
    commit. Queues are keyed by function, or by class at the class level."""
    env.port_ready = 0.35
    env.top_level = 20
    qids = list(keys.values())
    for n, qid in enumerate(qids):
        env.feed(qid // NC, qid % NC, sized_frames(random.Random(900 + n), 1000, 2000))
    await env.start()
    await settle(env, 3000)
    env.watch = set(qids)
    first = next(iter(keys))
    ratios = []
    for new in COMMIT_WEIGHTS:
        weight[first] = new
        if class_level:
            weights = list(env.class_weights)
            for key, w in weight.items():
                weights[key] = w
            await env.commit(class_weights=weights)
        else:
            weights = list(env.weights)
            for key, w in weight.items():
                weights[key] = w
            await env.commit(weights=weights)
        switched = env.cycle
        await settle(env, COMMIT_GAP)
        sequence = [(qid, length) for cycle, qid, length in env.service
                    if switched <= cycle < switched + COMMIT_GAP and qid in qids]
        by_qid = {keys[key]: w for key, w in weight.items()}
        spread = pair_spread(sequence, by_qid, qids[0], qids[1])
        bound = pair_bound(by_qid[qids[0]], by_qid[qids[1]])
        ratios.append(float(spread / bound))
        assert len(sequence) > 50, f"only {len(sequence)} frames after the commit to {new}"
    env.dut._log.info("spread over the bound after the commits to %s: %s", COMMIT_WEIGHTS,
                      ", ".join(f"{r:.3f}" for r in ratios))
    assert not (env.ran_empty & set(qids)), f"queues ran empty {env.ran_empty}"
    assert max(ratios) <= 1, (f"spread over the bound after the commits to {COMMIT_WEIGHTS}: "
                              + ", ".join(f"{r:.3f}" for r in ratios))
    env.check_errors()


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def commit_backlogged_functions(dut):
    """Function level: functions 1 and 2 of one class, weights 1 and 49."""
    weights = [1] * NF
    weights[1], weights[2] = 1, 49
    env = Env(dut, weights=weights, seed=51)
    await commit_backlogged(env, {1: env.qid(1, 0), 2: env.qid(2, 0)}, {1: 1, 2: 49})


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def commit_backlogged_classes(dut):
    """Class level: classes 0 and 1 with one queue each, weights 1 and 49."""
    class_weights = [1, 49] + [1] * (NC - 2)
    env = Env(dut, class_weights=class_weights, seed=53)
    await commit_backlogged(env, {0: env.qid(3, 0), 1: env.qid(4, 1)}, {0: 1, 1: 49},
                            class_level=True)


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def refill_during_decision(dut):
    """Queue A (weight 1) and queue B (weight 221) of one class, the port ready in 90% of
    cycles. B runs empty, A is picked alone, and B refills after the pick and before the
    decision is written, so the write moves V by A's charge past B's tag. The class is
    paused as the write is made, A's function is reset, A's weight is committed to 180, both
    queues refill and the class is released. B then starts within one charge of V, so it
    takes no more decisions ahead of A's first than the model, and the pair stays within
    the bound from the release on."""
    func_a, func_b, weight_b, weight_a = 1, 2, 221, 180
    weights = [1] * NF
    weights[func_b] = weight_b
    env = Env(dut, weights=weights, seed=57)
    env.port_ready = 0.9
    qa, qb = env.qid(func_a, 0), env.qid(func_b, 0)
    sched = dut.u_sched
    env.feed(func_a, 0, repeat(1500))
    await env.start()
    await settle(env, 200)

    # B refills between A's lone pick and its write.
    reached = False
    for _ in range(40):
        for _ in range(3):
            env.push(qb, 1500)
        for _ in range(400):
            await FallingEdge(dut.clk)
            if (int(sched.pick_take.value) and int(sched.pick_qid.value) == qa
                    and not env.queues[qb]):
                break
        else:
            continue
        for _ in range(24):
            env.push(qb, 1500)
        dut.q_nonempty.value = env.ne_bits
        for _ in range(100):
            await FallingEdge(dut.clk)
            if int(sched.dec_write.value) and int(sched.w_qid.value) == qa:
                break
        env.pause[0] = 1
        env.drive_cfg()
        await settle(env, 20)
        vtime = int(sched.vtime.value) & ((1 << TAG_W) - 1)
        behind = (vtime - read_tags(dut)[qb]) % (1 << TAG_W)
        if behind < (1 << (TAG_W - 1)) and behind > charge_units(weight_b)[0] + 1:
            reached = True
            break
        env.pause[0] = 0
        env.drive_cfg()
        while env.queues[qb]:
            await settle(env, 1)
    assert reached, "B never refilled between A's pick and its write with A's tag ahead of V"

    # FLR of A, commit of A's weight, refill, release.
    env.generators.pop(qa)
    env.queues[qa].clear()
    env.ne_bits &= ~(1 << qa)
    env.flr[func_a] = 1
    env.drive_cfg()
    await settle(env, 40)
    env.flr[func_a] = 0
    env.drive_cfg()
    await settle(env, 10)
    new = list(env.weights)
    new[func_a] = weight_a
    await env.commit(weights=new)
    env.feed(func_a, 0, repeat(1500))
    env.feed(func_b, 0, repeat(1500))
    await settle(env, 10)
    decided = len(env.decisions)
    release = env.cycle
    env.pause[0] = 0
    env.drive_cfg()
    env.watch = {qa, qb}
    await settle(env, 6000)

    # A starts at V after its FLR and B one whole weight-1 charge behind V.
    model = FinishTagWfq(new)
    model.tag[func_b] = Fraction(-QUANTUM)  # one weight-1 charge behind V
    model.pointer = func_b
    after = [q for _, q in env.decisions[decided:] if q in (qa, qb)]
    assert qa in after, f"A was not decided after the release: {after[:20]}"
    run_b = after.index(qa)
    expected = 0
    while model.decide([func_a, func_b]) == func_b:
        expected += 1
    sequence = [(q, length) for c, q, length in env.service if c > release and q in (qa, qb)]
    spread = pair_spread(sequence, {qa: weight_a, qb: weight_b}, qa, qb)
    bound = pair_bound(weight_a, weight_b)
    dut._log.info("B took %d decisions ahead of A's first, model %d; spread %.1f, bound %.1f "
                  "(%.3f of it)", run_b, expected, float(spread), float(bound),
                  float(spread / bound))
    assert run_b <= expected, f"B took {run_b} decisions ahead of A's first, model {expected}"
    assert spread <= bound, f"spread {float(spread)} over the bound {float(bound)}"
    assert not (env.ran_empty & {qa, qb}), f"queues ran empty {env.ran_empty}"
    env.check_errors()


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def credit_hold_repick(dut):
    """A decision of queue Q that issues no grant puts Q's credit into the hold, dones
    back to back keep the hold from writing, Q is picked again and forwards the held
    credit, and the hold writes in the read cycle of that pick. Q's credit then follows
    the byte credit rule: 2,048 bytes granted, a 9,216-byte frame sent, and a grant of
    1,024 bytes at the fourth decision after it. The testbench acts as the queue
    manager. Q's class is strict, so Q is picked again at once, and the other queues,
    of other classes, supply the dones. They are granted while Q is empty, because a
    strict class that waits for its grant holds the weighted classes."""
    env = Env(dut, class_strict=1, seed=59)
    await env.start(run=False)
    sched = dut.u_sched
    grant_unit = sched.u_grant
    q = env.qid(1, 0)
    others = [env.qid(f, 1 + f % (NC - 1)) for f in range(2, 9)]
    held = deque()  # (qid, credit) in grant order
    grants = []
    state = {"hold_set": False, "forwarded": False, "drained": False, "last_hold": False}

    def nonempty(qids):
        dut.q_nonempty.value = sum(1 << x for x in qids)

    def drive(end=None):
        """Take a grant on offer while fewer than GRANT_DEPTH are held, and end the oldest
        held grant when END gives its (bytes, frames, reason)."""
        dut.grant_ready.value = 0
        dut.done_valid.value = 0
        if end is not None and held:
            qid, _ = held.popleft()
            dut.done_valid.value = 1
            dut.done_qid.value = qid
            dut.done_bytes.value = end[0]
            dut.done_frames.value = end[1]
            dut.done_reason.value = end[2]
        if int(dut.grant_valid.value) and len(held) < GRANT_DEPTH:
            qid = int(dut.grant_qid.value)
            credit = signed16(int(dut.grant_credit.value))
            dut.grant_ready.value = 1
            held.append((qid, credit))
            grants.append((qid, credit))

    async def cycle(end=None):
        await FallingEdge(dut.clk)
        drive(end)
    # Q's first grant, then one grant of each other queue held behind it.
    nonempty([q])
    for _ in range(200):
        await cycle()
        if any(g == q for g, _ in held):
            break
    assert grants and grants[0] == (q, QUANTUM), f"first grants {grants}"
    nonempty(others)
    for _ in range(400):
        await cycle()
        if len(held) == 1 + len(others):
            break
    assert len(held) == 1 + len(others), f"held grants {list(held)}"
    nonempty([q] + others)
    for _ in range(10):
        await cycle()

    # Q sends one jumbo frame on its 2,048 bytes, and its next decision issues no grant.
    await cycle(end=(MAX_FRAME, 1, CREDIT))
    # Dones run back to back from the write of that decision until Q is picked again.
    for _ in range(200):
        await FallingEdge(dut.clk)
        hold = int(grant_unit.hold_valid.value) and int(grant_unit.hold_qid.value) == q
        if int(sched.dec_write.value) and int(sched.w_qid.value) == q:
            state["hold_set"] = True
        pick = int(sched.pick_take.value) and int(sched.pick_qid.value) == q
        if pick and hold:
            state["forwarded"] = True
        if (state["forwarded"] and int(sched.read_valid.value)
                and int(sched.read_qid.value) == q):
            state["drained"] = bool(int(grant_unit.credit_we.value))
            drive()
            break
        if state["last_hold"] and not hold and not state["forwarded"]:
            break
        state["last_hold"] = hold
        wanted = state["hold_set"] and not state["forwarded"]
        drive((0, 0, EMPTY) if wanted else None)
    assert state["forwarded"], (
        "the hold was not forwarded by a pick of its queue "
        f"(hold set {state['hold_set']}, {len(held)} grants left to end)")
    assert state["drained"], "the hold did not write in the read cycle of the pick"

    # The held grants end, and Q is decided on until it is granted again.
    nonempty([q])
    for _ in range(600):
        await cycle(end=(0, 0, EMPTY) if held else None)
        if grants[-1][0] == q and len([g for g in grants if g[0] == q]) == 2:
            break
    later = [c for g, c in grants if g == q]
    expect = QUANTUM - MAX_FRAME
    while expect <= 0:
        expect += QUANTUM
    dut._log.info("hold forwarded to the pick of its queue and written in its read cycle; "
                  "grants of the queue %s, model %s", later, [QUANTUM, expect])
    assert later == [QUANTUM, expect], f"grants of the queue {later}, model {[QUANTUM, expect]}"


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def ets_classes(dut):
    """A strict class first, then weighted classes by WFQ on class tags."""
    strict_class = NC - 1
    class_weights = [1, 3, 7] + [2] * (NC - 3)
    env = Env(dut, class_weights=class_weights, class_strict=1 << strict_class, seed=12)
    # One backlogged function per weighted class, and a strict class below line rate.
    weighted = list(range(NC - 1))
    for c in weighted:
        env.feed(c, c, mixed_frames(random.Random(200 + c), 0.1, small=300))
    strict_func = NC
    strict_q = env.qid(strict_func, strict_class)
    late = []

    def strict_arrivals(env):
        if env.cycle % 200 == 0:
            env.push(strict_q, 1500)
            late.append(env.cycle)

    env.arrival = strict_arrivals
    await env.start()
    await settle(env, 2000)
    qids = [env.qid(c, c) for c in weighted]
    env.watch = set(qids)
    start = env.cycle
    await settle(env, 60000 if not LARGE else 20000)
    fairness(env, start, qids, {env.qid(c, c): class_weights[c] for c in weighted}, "classes")
    # Strict frames wait at most for the grants already held and one decision.
    waits = []
    pushed = [c for c in late if c >= start]
    served = [c for c, q, _ in env.service if q == strict_q and c >= start]
    for arrive, leave in zip(pushed, served):
        waits.append(leave - arrive)
    assert len(served) >= len(pushed) - 1, f"strict frames left behind: {len(pushed) - len(served)}"
    worst_wait = max(waits)
    dut._log.info("strict class: %d frames, longest wait %d cycles", len(waits), worst_wait)
    # Ahead of a strict frame are at most the held grants and the one in the grant
    # register, each under 2,048 + 9,216 bytes, the port FIFO and one decision.
    ahead = (GRANT_DEPTH + 1) * G + EGRESS_CELLS * CELL
    wire = ahead + WIRE_OVERHEAD * (ahead // 60 + 1)
    limit = int(wire / LINK_BYTES_PER_CYCLE) + DECISION_MAX
    assert worst_wait <= limit, f"strict frame waited {worst_wait} cycles, limit {limit}"


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def pause_class(dut):
    """Received pause stops a class within two maximum frames, and the others go on."""
    env = Env(dut, class_weights=[1, 1] + [1] * (NC - 2), seed=13)
    for f in range(4):
        env.feed(f, 0, mixed_frames(random.Random(300 + f), 0.3))
        env.feed(f, 1, mixed_frames(random.Random(310 + f), 0.5))
    await env.start()
    await settle(env, 3000)
    rng = random.Random(14)
    worst = 0
    for _ in range(12):
        await settle(env, rng.randrange(200, 3000))
        rise = env.cycle + 1
        env.pause[1] = 1
        env.drive_cfg()
        await settle(env, 4000)
        after = sum(length for c, q, length in env.starts if c >= rise and q % NC == 1)
        worst = max(worst, after)
        assert after <= PAUSE_LIMIT, f"{after} bytes of class 1 started after pause"
        chosen = [c for c, q in env.decisions if c >= rise + 4 and q % NC == 1]
        assert not chosen, f"class 1 chosen at cycles {chosen[:4]} while paused from {rise}"
        other = sum(length for c, q, length in env.starts if c >= rise + 2000 and q % NC == 0)
        assert other > 0, "class 0 stopped while class 1 was paused"
        env.pause[1] = 0
        env.drive_cfg()
        resumed = env.cycle
        await settle(env, 2000)
        back = sum(1 for c, q, _ in env.starts if c >= resumed and q % NC == 1)
        assert back > 0, "class 1 did not resume after pause fell"
    dut._log.info("bytes of the paused class started after pause: at most %d", worst)


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def decision_rate(dut):
    """64-byte frames at the port's line rate spread over every queue of the port."""
    weights = [1 + f % 5 for f in range(NF)]
    seed = int(os.environ.get("TXP_RATE_SEED", "15"))  # other seeds are run by hand
    env = Env(dut, weights=weights, seed=seed)
    rng = random.Random(seed + 1)
    per_frame = Fraction(64 + WIRE_OVERHEAD) / LINK_BYTES_PER_CYCLE
    state = {"next": Fraction(0), "arrived": 0}

    def arrivals(env):
        while state["next"] <= env.cycle:
            env.push(rng.randrange(NQ), 64)
            state["arrived"] += 1
            state["next"] += per_frame

    await env.start()
    env.state_counts = {}
    state["next"] = Fraction(env.cycle)
    env.arrival = arrivals
    total = 100000 if not LARGE else 160000
    held = []
    for _ in range(total // 500):
        await settle(env, 500)
        held.append(sum(len(q) for q in env.queues))
    half = env.cycle - total // 2
    sent = sum(1 for c, _, _ in env.starts if c >= half)
    rate = sent / (env.cycle - half)
    decisions = sum(1 for c, _ in env.decisions if c >= half)
    quarter = len(held) // 4
    idle = sum(1 for c in env.idle_cycles if c >= half)
    dut._log.info("idle cycles %s", [c for c in env.idle_cycles if c >= half][:20])
    dut._log.info("cycles by searches in flight and write stage state: %s",
                  sorted(env.state_counts.items()))
    dut._log.info("port: %.4f frames per cycle (line rate %.4f), %.4f decisions per cycle, "
                  "%.2f frames per decision, queued frames by quarter %s, port idle with "
                  "frames queued %d cycles in the second half", rate, float(1 / per_frame),
                  decisions / (env.cycle - half), sent / max(1, decisions),
                  [held[quarter * k - 1] for k in range(1, 5)], idle)
    # Arrivals come at exactly the line rate, so a port that never idles with frames
    # queued keeps up and the queued frames level off.
    assert idle == 0, f"port idled {idle} cycles with frames queued in the second half"


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def token_buckets(dut):
    """Rate-limited functions with jumbo doorbells beside an unlimited one on the port."""
    free = 0
    if LARGE:
        # 113 functions at 10 Mb/s, which is 10 bytes per 2,880 cycles
        limited = list(range(1, 114))
        period, rate = 2880, 10
    else:
        # Every other function at about 0.8 Gb/s, so that buckets refill within the run
        limited = list(range(1, NF))
        period, rate = 1024, 300
    rates = [0] * NF
    bursts = [0xFFFF] * NF
    for f in limited:
        rates[f] = rate
        bursts[f] = 9216 + 64 * (f % 8)
    env = Env(dut, rates=rates, bursts=bursts, period=period, seed=17)
    env.token_model = TokenModel(NF)
    env.fetched_funcs = set(limited)
    env.feed(free, 0, repeat(1500))
    sizes = random.Random(22)
    pending = {f: 0 for f in limited}  # fetches queued but not yet issued

    def fetches(env):
        # The fetch scheduler model keeps up to four frames of mixed sizes per
        # limited function and fetches only while the bucket allows it.
        ok = int(env.dut.fetch_ok.value)
        for f in limited:
            if pending[f]:
                pending[f] -= sum(1 for c, ff, _ in env.fetch_log[-1:] if ff == f and c == env.cycle)
            if ok >> f & 1 and len(env.queues[env.qid(f, 0)]) + pending[f] < 4 and not pending[f]:
                env.fetches.append((f, sizes.choice([64, 1500, MAX_FRAME]), 0))
                pending[f] += 1

    env.arrival = fetches
    await env.start()
    start = env.cycle
    total = 120000 if not LARGE else 60000
    await settle(env, total // 2)
    half = env.cycle
    await settle(env, total // 2)
    elapsed = env.cycle - start
    worst = 0
    for f in limited:
        sent = sum(length for c, ff, length in env.deq_log if ff == f)
        limit = refill_limit(rates[f], period, env.cycle)
        worst = max(worst, sent / limit)
        assert sent <= limit, f"function {f} sent {sent} bytes, limit {limit}"
    capacity = float(LINK_BYTES_PER_CYCLE) * (env.cycle - half)
    wire = lambda rows: sum(length + WIRE_OVERHEAD for c, q, length in rows)  # noqa: E731
    limited_wire = wire([s for s in env.starts if s[0] >= half and s[1] // NC != free])
    free_wire = wire([s for s in env.starts if s[0] >= half and s[1] // NC == free])
    share = free_wire / (capacity - limited_wire)
    dut._log.info("%d limited functions over %d cycles: at most %.3f of the token limit, "
                  "unlimited function %.4f of what they left", len(limited), elapsed, worst, share)
    assert share >= 0.98, f"unlimited function got {share:.4f} of the capacity left to it"


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def token_events(dut):
    """Refill, debit, fetch and drop events meeting on one function, against the model."""
    rates = [0] * NF
    bursts = [0xFFFF] * NF
    for f in range(NF):
        rates[f] = [0, 1, 100, 3000, 65535][f % 5]
        bursts[f] = [0, 9216, 20000, 65535, 100][f % 5]
    env = Env(dut, rates=rates, bursts=bursts, period=5, seed=18)
    env.token_model = TokenModel(NF)
    rng = random.Random(19)
    outstanding = {f: deque() for f in range(NF)}
    hot = [0, 1, 2, 3, 6, 8]  # a few functions so that events meet on one
    await env.start(wait_init=False, run=False)
    for cycle in range(8000):
        await FallingEdge(dut.clk)
        env.cycle += 1
        env.check_tokens()
        for name in ("fetch_valid", "deq_valid", "drop_valid"):
            getattr(dut, name).value = 0
        fetch = deq = drop = None
        if rng.random() < 0.7:
            f = rng.choice(hot) if rng.random() < 0.8 else rng.randrange(NF)
            length = rng.randrange(60, 9217)
            dut.fetch_valid.value = 1
            dut.fetch_func.value = f
            dut.fetch_len.value = length
            outstanding[f].append(length)
            fetch = (f, length)
        owners = [g for g in range(NF) if outstanding[g]]
        if owners and rng.random() < 0.6:
            g = rng.choice(owners)
            length = outstanding[g].popleft()
            discard = int(rng.random() < 0.1)
            dut.deq_valid.value = 1
            dut.deq_qid.value = g * NC + rng.randrange(NC)
            dut.deq_len.value = length
            dut.deq_discard.value = discard
            deq = (g, length, discard)
        owners = [g for g in range(NF) if outstanding[g]]
        if owners and rng.random() < 0.2:
            g = rng.choice(owners)
            length = outstanding[g].popleft()
            dut.drop_valid.value = 1
            dut.drop_func.value = g
            dut.drop_len.value = length
            drop = (g, length)
        if cycle in (3000, 5000):
            env.flr[3] = env.flr[8] = 1
            env.drive_cfg()
        if cycle in (3400, 5001):
            env.flr[3] = env.flr[8] = 0
            env.drive_cfg()
        env.log_events(deq=deq, fetch=fetch, drop=drop)
    env.check_errors()
    dut._log.info("token events: %d cycles matched the model", env.cycle)


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def token_fetch_spacing(dut):
    """A limited function fetched as soon as fetch_ok allows, with the two-cycle
    spacing of the fetch scheduler, never fetches beyond its refills."""
    func, rate, burst, period = 2, 2048, 9216, 1024
    rates = [0] * NF
    bursts = [0xFFFF] * NF
    rates[func] = rate
    bursts[func] = burst
    env = Env(dut, rates=rates, bursts=bursts, period=period, seed=23)
    env.token_model = TokenModel(NF)
    await env.start(wait_init=False, run=False)
    start = env.cycle
    fetched = 0
    fetch_cycles = []
    in_flight = deque()  # (due, length) of frames still to be sent
    for _ in range(12000):
        await FallingEdge(dut.clk)
        env.cycle += 1
        env.check_tokens()
        for name in ("fetch_valid", "deq_valid", "drop_valid"):
            getattr(dut, name).value = 0
        fetch = deq = None
        spaced = not fetch_cycles or env.cycle - fetch_cycles[-1] > 2
        if int(dut.fetch_ok.value) >> func & 1 and spaced:
            allowance = rate * ((env.cycle - start) // period + 1)
            assert fetched <= allowance, (
                f"cycle {env.cycle}: fetch with {fetched} bytes fetched, allowance {allowance}")
            dut.fetch_valid.value = 1
            dut.fetch_func.value = func
            dut.fetch_len.value = MAX_FRAME
            fetched += MAX_FRAME
            fetch_cycles.append(env.cycle)
            in_flight.append((env.cycle + 300, MAX_FRAME))
            fetch = (func, MAX_FRAME)
        elif in_flight and in_flight[0][0] <= env.cycle:
            _, length = in_flight.popleft()
            dut.deq_valid.value = 1
            dut.deq_qid.value = func * NC
            dut.deq_len.value = length
            dut.deq_discard.value = 0
            deq = (func, length, 0)
        env.log_events(deq=deq, fetch=fetch)
    env.check_errors()
    dut._log.info("limited function fetched %d frames at cycles %s", len(fetch_cycles),
                  [c - start for c in fetch_cycles[:6]])
    assert len(fetch_cycles) >= 2, "the limited function hardly fetched"
    assert fetch_cycles[1] - start >= 4 * period, (
        f"second fetch {fetch_cycles[1] - start} cycles after the start")


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def weight_commit(dut):
    """New weights are divided during the commit while decisions go on."""
    weights = [1] * NF
    env = Env(dut, weights=weights, seed=20)
    funcs = [0, 1, 2]
    for f in funcs:
        env.feed(f, 0, mixed_frames(random.Random(600 + f), 0.05))
    await env.start()
    qids = [env.qid(f, 0) for f in funcs]
    env.watch = set(qids)
    await settle(env, 3000)
    new = list(weights)
    new[0], new[1], new[2] = 9, 3, 1
    before = len(env.decisions)
    waited = await env.commit(weights=new)
    during = len(env.decisions) - before
    dut._log.info("commit acknowledged after %d cycles with %d decisions meanwhile", waited, during)
    idle = [c for c in env.idle_cycles if c > env.cycle - waited]
    assert not idle, f"port idled {len(idle)} cycles with frames queued during the commit"
    switched = env.cycle
    await settle(env, 40000)
    # Tags charged at the old weights keep their offsets until every function has
    # been decided once at the new ones, so the bound applies from then on.
    start = max(min(c for c, q in env.decisions if c > switched and q == qid) for qid in qids)
    dut._log.info("every function decided at its new weight %d cycles after the commit",
                  start - switched)
    fairness(env, start + 1, qids, {env.qid(f, 0): new[f] for f in funcs}, "after commit")
    served = {f: sum(b for c, q, b in env.service if c >= start and q == env.qid(f, 0))
              for f in funcs}
    dut._log.info("weights 9, 3, 1 served in ratio %.2f : %.2f : 1", served[0] / served[2],
                  served[1] / served[2])


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def other_port_and_stop(dut):
    """Functions bound to the other port, stopped or in FLR are never granted."""
    func_port = [0] * NF
    for f in range(0, NF, 3):
        func_port[f] = 1
    env = Env(dut, func_port=func_port, seed=21)
    for f in range(min(NF, 24)):
        env.feed(f, f % NC, mixed_frames(random.Random(700 + f), 0.1))
    env.func_on[4] = 0
    env.flr[5] = 1
    await env.start()
    await settle(env, 20000)
    granted = {q // NC for _, q, _ in env.grants}
    assert not any(func_port[f] for f in granted), "function of the other port granted"
    assert 4 not in granted and 5 not in granted, "stopped function granted"
    assert len(granted) >= 10, f"only functions {sorted(granted)} granted"


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def flr_clear(dut):
    """An FLR clears its function's byte credit, residue and tags, and leaves other
    functions' debts alone."""
    weight = 3
    weights = [1] * NF
    flr_func, kept_func = 1, 2
    weights[flr_func] = weights[kept_func] = weight
    env = Env(dut, weights=weights, seed=23)
    q_flr, q_kept = env.qid(flr_func, 0), env.qid(kept_func, 0)
    await env.start()
    await settle(env, 100)

    # One jumbo frame each leaves a debt and a residue after one decision.
    for qid in (q_flr, q_kept):
        env.push(qid, MAX_FRAME)
    await settle(env, 400)
    credit = {}
    residue = {}
    for qid in (q_flr, q_kept):
        grants = [g for g in env.grants if g[1] == qid]
        dones = [d for d in env.dones if d[1] == qid]
        assert len(grants) == 1 and grants[0][2] == QUANTUM, f"queue {qid} grants {grants}"
        assert len(dones) == 1 and dones[0][2] == MAX_FRAME, f"queue {qid} dones {dones}"
        credit[qid] = QUANTUM - MAX_FRAME
        residue[qid] = charge_units(weight)[1] % weight
    assert residue[q_flr] != 0 and credit[q_flr] < 0

    env.flr[flr_func] = 1
    env.drive_cfg()
    await settle(env, 4 * NC)
    tags = read_tags(dut)
    vtime0 = int(dut.u_sched.vtime.value) & ((1 << TAG_W) - 1)
    assert tags[q_flr] == vtime0, f"tag {tags[q_flr]} of the function in FLR, V {vtime0}"
    env.flr[flr_func] = 0
    env.drive_cfg()
    await settle(env, 10)

    # The cleared queue is granted a whole quantum at once, and its one decision
    # moves its tag by the charge with no residue carried.
    decided = len(env.decisions)
    tags0, _ = await quiet_tags(env)
    for _ in range(4):
        env.push(q_flr, 64)
    await settle(env, 300)
    tags1, _ = await quiet_tags(env)
    first = [g for g in env.grants if g[1] == q_flr][1]
    assert first[2] == QUANTUM, f"first grant after FLR had credit {first[2]}, model {QUANTUM}"
    count = sum(1 for _, q in env.decisions[decided:] if q == q_flr)
    quo, _ = charge_units(weight)
    moved = (tags1[q_flr] - tags0[q_flr]) % (1 << TAG_W)
    assert count == 1, f"{count} decisions of the queue after FLR"
    assert moved == quo, f"tag moved {moved}, model {quo} with the residue cleared"

    # The other queue works off its debt first, one quantum per decision.
    for _ in range(4):
        env.push(q_kept, 64)
    await settle(env, 300)
    expect = credit[q_kept]
    while expect + QUANTUM <= 0:
        expect += QUANTUM
    expect += QUANTUM
    kept = [g for g in env.grants if g[1] == q_kept][1]
    assert kept[2] == expect, f"queue without FLR granted {kept[2]}, model {expect}"
    env.check_errors()
    dut._log.info("after FLR: grant %d, other queue's grant %d after its debt, tag moved %d",
                  first[2], kept[2], moved)


async def offered(env, func, what):
    """Wait until a grant of FUNC is on offer."""
    dut = env.dut
    waited = 0
    while not (int(dut.grant_valid.value) and int(dut.grant_qid.value) // NC == func):
        await FallingEdge(dut.clk)
        waited += 1
        assert waited < 400, f"no grant of {what} function {func} offered"


async def flr_ends(env, func, offer):
    """Start an FLR of FUNC and check that its grants and decisions still in the port
    scheduler end within FLR_END cycles and stay ended for 300, while the grant on offer
    is then OFFER's."""
    dut = env.dut
    queued = int(dut.u_sched.u_grant.grant_count.value) + int(dut.u_sched.w_count.value)
    env.flr[func] = 1
    env.drive_cfg()
    start = env.cycle
    ended = None
    for _ in range(300):
        await FallingEdge(dut.clk)
        head = int(dut.grant_qid.value) // NC if int(dut.grant_valid.value) else None
        unsent = int(dut.unsent.value) >> func & 1
        if ended is None and head != func and not unsent:
            ended = env.cycle - start
        if ended is not None:
            assert head == offer and not unsent, (
                f"cycle {env.cycle - start} of the FLR of function {func}: grant of function "
                f"{head} on offer, unsent {unsent}, function {offer} expected on offer")
    assert ended is not None and ended <= FLR_END, (
        f"grants and decisions of function {func} in FLR still in the port scheduler "
        f"{'after 300 cycles' if ended is None else f'for {ended} cycles'}, at most {FLR_END} "
        f"may pass ({queued} decisions were queued for the grant port)")
    return start, ended, queued


@cocotb.test(timeout_time=SIM_LIMIT_MS, timeout_unit="ms")
async def flr_grant_end(dut):
    """The queue manager takes no grant, as with every slot held on a stalled port. When a
    function enters FLR, each of its grants and decisions still in the port scheduler ends
    with no frame within FLR_END cycles: first a grant on offer with another function's
    grant behind it, which moves up, and a decision waiting for the grant queue, then a
    grant behind another function's grant on offer, which stays. None of them is taken
    later, and the functions' queues are decided again once the FLRs are over."""
    env = Env(dut, seed=29)
    first, behind, ahead, second = 3, 4, 6, 5
    await env.start()
    await settle(env, 50)
    env.slots_full = True
    push = lambda func, tclass: [env.push(env.qid(func, tclass), 300) for _ in range(4)]  # noqa: E731

    # ON OFFER
    push(first, 0)
    await offered(env, first, "the first")
    push(behind, 1)
    await settle(env, 40)
    push(first, 2 % NC)
    await settle(env, 40)
    start_a, ended_a, queued_a = await flr_ends(env, first, behind)

    # BEHIND
    env.slots_full = False
    await settle(env, 2)
    env.slots_full = True
    push(ahead, 0)
    await offered(env, ahead, "the ahead")
    push(second, 1)
    await settle(env, 40)
    start_b, ended_b, queued_b = await flr_ends(env, second, ahead)

    # The slots free. Only the other functions' grants reach the queue manager.
    env.slots_full = False
    await settle(env, 300)
    late = [(c, q) for c, q, _ in env.grants
            if (q // NC == first and c > start_a) or (q // NC == second and c > start_b)]
    assert not late, f"grants of functions in FLR taken at {late}"
    taken = {q // NC for c, q, _ in env.grants if c > start_a}
    assert {behind, ahead} <= taken, f"only functions {sorted(taken)} granted after the FLRs"

    # After the FLRs the functions' queues are granted again.
    env.flr[first] = env.flr[second] = 0
    env.drive_cfg()
    push(first, 0)
    push(second, 1)
    await settle(env, 400)
    back = {q for c, q, _ in env.grants if c > start_b and q // NC in (first, second)}
    assert {env.qid(first, 0), env.qid(second, 1)} <= back, (
        f"after the FLRs only queues {sorted(back)} of the two functions were granted")
    env.check_errors()
    dut._log.info("grants of a function in FLR ended %d cycles after it began on offer with %d "
                  "decisions queued, and %d cycles after it began behind another grant with %d",
                  ended_a, queued_a, ended_b, queued_b)
