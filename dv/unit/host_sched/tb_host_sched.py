"""Host scheduler tests against a queue manager model and the exact WFQ reference."""

import os
import random
import sys
from collections import deque
from fractions import Fraction
from itertools import cycle as repeat
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from hs_model import (G, QUANTUM, ReferenceWfq, dwrr_classes, fairness_violations, pair_bound,
                      pair_spread, turn_bytes, worst_ratio)

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from model.fairness import bound as model_bound  # noqa: E402

LARGE = os.environ.get("HS_LARGE", "0") == "1"
NF = 65 if LARGE else 17
HOSTS = 4 if LARGE else 2
FUNCTIONS = HOSTS * NF
FUNC_LIMIT = 1 << 9  # values of the 9-bit function field
LIDX_W = (NF - 1).bit_length()
NC = 8 if LARGE else 4
TAG_FRAC = 4
SEL_LATENCY = -(-20 // 3) + 1
CELL = 128
LINK_BYTES = 128  # host link drain per cycle
EGRESS_FRAMES = 8
DESC_MAX = 0xFFFF
PCIE_MAX = 0xFFFF

CREDIT, EMPTY, DESC, ABORT, WITHDRAWN = 0, 1, 2, 3, 4
GRANT_DEPTH = 8  # grants the queue manager holds per output


def cells(length):
    return -(-length // CELL)


def signed16(value):
    return value - (1 << 16) if value & 0x8000 else value


class Env:
    """Queue manager, DMA and host link models around one scheduler."""

    def __init__(self, dut, host=0, weights=None, class_strict=0, class_weights=None,
                 instant=False, pcie_every=1, pcie_cells=255, seed=1):
        self.dut = dut
        self.host = host
        self.rng = random.Random(seed)
        self.weights = list(weights or [1] * NF)
        self.shadow = list(self.weights)
        self.class_strict = class_strict
        self.class_weights = list(class_weights or [1] * NC)
        self.instant = instant
        self.pcie_every = pcie_every
        self.pcie_cells = pcie_cells
        self.queues = {(f, c): deque() for f in range(NF) for c in range(NC)}
        self.queue_bits = [(1 << (f * NC + c), q) for (f, c), q in self.queues.items()]
        self.nonempty = 0  # q_nonempty as last driven
        self.raised = []  # strobes driven to 1 in the last cycle
        self.desc = [0] * NF
        self.desc_return = [0] * NF  # pending returns the DMA model still has to send
        self.pcie = 0  # model of the scheduler's PCIe credit
        self.pcie_reg = 0  # the scheduler's registered pcie_credit
        self.take_last = 0  # take of this cycle, registered before it is subtracted
        self.take_prev = 0
        self.ret_now = 0
        self.desc_ovf_seen = False
        self.pcie_ovf_seen = False
        self.pcie_returned = 0
        self.held = deque()  # accepted grants, the active one first
        self.dones = deque()  # results of ended grants, sent one per cycle
        self.left = (0, 0)  # credit and descriptors the last ended grant left
        self.last_func = None  # function of the last accepted grant
        self.egress = deque()  # frames on the host link, bytes left
        self.cycle = 0
        self.service = []  # (func, bytes) in dequeue order
        self.service_class = []  # (func, class, bytes)
        self.grants = []  # (cycle, func, class, credit, desc, cap)
        self.decisions = []  # cycles of accepted WFQ decisions
        self.launches = []
        self.winners = []  # local function of each accepted decision
        self.empty_seen = set()  # functions that ran empty while watched
        self.watch = set()
        self.generators = {}  # (func, class) -> iterator of frame lengths, topped up
        self.top_level = 40
        self.errors = []
        self.other_host_desc = 0
        self.stray_desc = deque()  # function numbers beyond the build, one return each
        self.eager_done = True  # a grant ends with its last frame, as the grant engine does
        self.done_hold = False  # results wait in the done FIFO
        self.arrival_rate = 0.0  # 64-byte frames per cycle spread over every queue
        self.arrival_acc = 0.0
        self.arrival_pick = None  # (func, class) of each arrival, uniform when None
        self.arrivals = 0
        self.delivered = []  # cycles of frames taken
        self.held_frames = []  # (cycle, frames queued) samples
        self.probe = None  # called every cycle with the environment
        self.stall = False  # the grant engine takes no frame
        self.link_share = 1.0  # share of cycles in which the host link takes a beat
        self.pcie_delay = 0  # cycles after which taken PCIe credit returns, when not zero
        self.pcie_owed = deque()
        self.pcie_grant = 0  # one-off return of this many cells
        self.withdraws = 0
        self.started = [False] * 16  # a grant of the turn number took a frame
        self.turn_last = None  # turn number of the last accepted grant
        self.hold_first = None  # called before a turn's first frame; False holds it
        self.turn_seq = 0  # count of turns accepted, one per run of a turn number
        self.done_log = []  # (cycle, func, turn sequence, reason, bytes)
        self.flr = 0  # FLR bits driven to the scheduler
        self.withdrawn = 0  # grants ended by a withdraw
        self.withdraw_log = []  # (cycle, mask)
        self.names = []  # cycles in which the scheduler named the turns above a joiner
        self.commits = []  # cycles of cfg_commit
        self.service_cycle = []  # (cycle, func, bytes)
        self.frame_turns = []  # (cycle, turn sequence, class) of each frame taken
        self.backlog_log = {}  # func -> [(cycle, backlogged)] transitions
        self.track = set()

    # CONFIGURATION
    def drive_cfg(self):
        dut = self.dut
        enable = 0
        weight = 0
        shadow = 0
        for f in range(NF):
            g = self.host * NF + f
            enable |= 1 << g
            weight |= (self.weights[f] & 0xFF) << (8 * g)
            shadow |= (self.shadow[f] & 0xFF) << (8 * g)
        dut.func_enable.value = enable
        dut.func_weight.value = weight
        dut.shadow_weight.value = shadow
        dut.class_strict.value = self.class_strict
        cw = 0
        for c in range(NC):
            cw |= (self.class_weights[c] & 0xFF) << (8 * c)
        dut.class_weight.value = cw

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start()
        dut.host_id.value = self.host
        self.drive_cfg()
        for name in ("cfg_commit", "commit_req", "q_nonempty", "flr", "desc_valid", "desc_func",
                     "desc_count", "pcie_ret_valid", "pcie_ret_cells", "grant_ready",
                     "done_valid", "done_qid", "done_bytes", "done_frames", "done_reason", "done_turn",
                     "pcie_take_valid", "pcie_take_cells"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        # The divider takes about 17 cycles per function after reset.
        for _ in range(17 * NF + 20):
            await FallingEdge(dut.clk)
        cocotb.start_soon(self.run())

    async def commit(self, weights):
        """Write the shadow weights, then commit them through the handshake as the
        register block does: the active table changes with the cfg_commit pulse."""
        dut = self.dut
        self.shadow = list(weights)
        self.drive_cfg()
        await FallingEdge(dut.clk)
        dut.commit_req.value = 1
        waited = 0
        while True:
            await FallingEdge(dut.clk)
            waited += 1
            if int(dut.commit_ack.value):
                break
        self.weights = list(weights)
        self.drive_cfg()
        dut.cfg_commit.value = 1
        dut.commit_req.value = 0
        self.commits.append(self.cycle + 1)
        await FallingEdge(dut.clk)
        dut.cfg_commit.value = 0
        return waited

    # TRAFFIC
    def feed(self, func, tclass, lengths):
        self.generators[(func, tclass)] = iter(lengths)

    def stop(self, func):
        for key in list(self.generators):
            if key[0] == func:
                del self.generators[key]

    def push(self, func, tclass, length):
        self.queues[(func, tclass)].append(length)

    def backlogged(self, func):
        return any(self.queues[(func, c)] for c in range(NC))

    def give_desc(self, func, count):
        self.desc_return[func] += count

    def set_flr(self, func, on):
        """Hold FUNC in FLR, with its queues flushed and its descriptors gone, or release it."""
        if on:
            self.flr |= 1 << func
            self.stop(func)
            for c in range(NC):
                self.queues[(func, c)].clear()
            self.desc[func] = 0
            self.desc_return[func] = 0
        else:
            self.flr &= ~(1 << func)
        self.dut.flr.value = self.flr

    def strobe(self, signal):
        signal.value = 1
        self.raised.append(signal)

    # ONE CYCLE
    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.step()
            total = self.pcie_reg + self.ret_now - self.take_prev
            self.pcie_reg = min(PCIE_MAX, max(0, total))

    def step(self):
        dut = self.dut
        self.cycle += 1
        # One-cycle strobes: only those raised last cycle are written back to 0.
        for strobe in self.raised:
            strobe.value = 0
        self.raised = []

        # Overflow flags are one-cycle event pulses.
        self.desc_ovf_seen |= bool(int(dut.desc_overflow.value))
        self.pcie_ovf_seen |= bool(int(dut.pcie_overflow.value))

        # Registered outputs as of the last edge. A take is registered before it is
        # subtracted, so the previous cycle's take is not in pcie_credit yet.
        pcie_seen = int(dut.pcie_credit.value)
        if pcie_seen != self.pcie_reg:
            self.errors.append(f"cycle {self.cycle}: pcie_credit {pcie_seen}, "
                               f"model {self.pcie_reg}")
        self.take_prev = self.take_last
        self.take_last = 0
        self.ret_now = 0
        self.pcie = self.pcie_reg - self.take_prev
        wfq = dut.u_sched.u_wfq
        if int(wfq.turn_push.value):
            self.decisions.append(self.cycle)
            self.winners.append(int(wfq.dec_index.value))
        if int(wfq.launch.value):
            self.launches.append(self.cycle)
        if int(wfq.name.value):
            self.names.append(self.cycle)
        mask = int(dut.withdraw_turns.value)
        if mask and int(dut.grant_valid.value):
            self.errors.append(f"cycle {self.cycle}: withdraw with a grant on offer")

        # Host link drain
        budget = LINK_BYTES if self.rng.random() < self.link_share else 0
        while self.egress and budget:
            take = min(budget, self.egress[0])
            budget -= take
            self.egress[0] -= take
            if self.egress[0] == 0:
                self.egress.popleft()

        # Active grant: one frame per cycle, or the whole grant in instant mode. The
        # next grant is taken while the active one runs. Every grant held and every
        # result not yet sent takes one of the grant engine's places.
        room = len(self.held) + len(self.dones) < GRANT_DEPTH
        if self.held and (not self.stall or self.held[0]["withdrawn"]):
            self.serve_grant()
        if self.dones and not self.done_hold:
            self.send_done(self.dones.popleft())
        if room and int(dut.grant_valid.value):
            self.accept_grant()

        # Withdraw: every held grant of a named turn that no grant of its turn has
        # taken a frame for ends withdrawn. A frame taken in this cycle counts, so
        # its turn is kept.
        if mask:
            self.withdraws += 1
            self.withdraw_log.append((self.cycle, mask))
            for g in self.held:
                if (mask >> g["turn"] & 1 and not self.started[g["turn"]]
                        and not g["withdrawn"]):
                    g["withdrawn"] = True
                    self.withdrawn += 1

        # Spread arrivals
        if self.arrival_rate:
            self.arrival_acc += self.arrival_rate
            while self.arrival_acc >= 1.0:
                self.arrival_acc -= 1.0
                if self.arrival_pick:
                    f, c = self.arrival_pick(self.rng)
                else:
                    f, c = self.rng.randrange(NF), self.rng.randrange(NC)
                self.queues[(f, c)].append(64)
                self.arrivals += 1
            if self.cycle % 16 == 0:
                self.held_frames.append((self.cycle, sum(len(q) for q in self.queues.values())))
        if self.probe:
            self.probe(self)

        # Top-ups
        for (f, c), gen in self.generators.items():
            q = self.queues[(f, c)]
            while len(q) < self.top_level:
                q.append(next(gen))

        # Descriptor returns, one per cycle
        pending = [f for f in range(NF) if self.desc_return[f]]
        if pending:
            f = pending[self.cycle % len(pending)]
            n = min(255, self.desc_return[f])
            self.desc_return[f] -= n
            self.strobe(dut.desc_valid)
            dut.desc_func.value = self.host * NF + f
            dut.desc_count.value = n
            self.desc[f] = min(DESC_MAX, self.desc[f] + n)
        elif self.other_host_desc:
            # A return for another host's function must not be counted here.
            self.other_host_desc -= 1
            other = (self.host + 1) % 2
            self.strobe(dut.desc_valid)
            dut.desc_func.value = other * NF + self.rng.randrange(NF)
            dut.desc_count.value = 200
        elif self.stray_desc:
            self.strobe(dut.desc_valid)
            dut.desc_func.value = self.stray_desc.popleft()
            dut.desc_count.value = 255

        # PCIe credit returns
        if self.pcie_delay:
            self.pcie_owed.append(self.take_prev)
            back = self.pcie_owed.popleft() if len(self.pcie_owed) > self.pcie_delay else 0
            back += self.pcie_grant
            self.pcie_grant = 0
            if back:
                self.strobe(dut.pcie_ret_valid)
                dut.pcie_ret_cells.value = back
                self.ret_now = back
        elif self.pcie_every and self.cycle % self.pcie_every == 0:
            self.strobe(dut.pcie_ret_valid)
            dut.pcie_ret_cells.value = self.pcie_cells
            self.ret_now = self.pcie_cells

        # Queue state after this cycle's dequeues and arrivals
        bits = sum(bit for bit, q in self.queue_bits if q)
        if bits != self.nonempty:
            self.nonempty = bits
            dut.q_nonempty.value = bits
        for f in self.watch:
            if not self.backlogged(f):
                self.empty_seen.add(f)
        for f in self.track:
            now = self.backlogged(f)
            log = self.backlog_log.setdefault(f, [(0, False)])
            if log[-1][1] != now:
                log.append((self.cycle, now))

    def accept_grant(self):
        dut = self.dut
        qid = int(dut.grant_qid.value)
        credit = signed16(int(dut.grant_credit.value))
        cap = int(dut.grant_cap.value)
        desc = int(dut.grant_desc.value)
        cont = int(dut.grant_cont.value)
        func_global, tclass = divmod(qid, NC)
        func = func_global - self.host * NF
        if not 0 <= func < NF:
            self.errors.append(f"cycle {self.cycle}: grant for foreign queue {qid}")
            return
        held = {(g["func"], g["class"]) for g in self.held}
        if (func, tclass) in held:
            self.errors.append(f"cycle {self.cycle}: queue {qid} granted twice")
        if not cont:
            # A grant that starts a turn or a round carries the final values.
            if any(g["func"] == func for g in self.held):
                self.errors.append(f"cycle {self.cycle}: fresh grant with the turn in flight")
            if not 0 < credit <= QUANTUM:
                self.errors.append(f"cycle {self.cycle}: grant credit {credit} outside "
                                   f"1..{QUANTUM}")
            if not 0 < desc <= self.desc[func]:
                self.errors.append(f"cycle {self.cycle}: grant desc {desc}, "
                                   f"model {self.desc[func]}")
        elif self.last_func != func:
            self.errors.append(f"cycle {self.cycle}: continuing grant without its turn")
        self.last_func = func
        self.strobe(dut.grant_ready)
        self.grants.append((self.cycle, func, tclass, credit, desc, cap))
        turn = int(dut.grant_turn.value)
        # A turn's grants are issued together, so a new number starts a new turn.
        if turn != self.turn_last:
            self.started[turn] = False
            self.turn_seq += 1
        self.turn_last = turn
        if any(g["turn"] == turn and g["func"] != func for g in self.held):
            self.errors.append(f"cycle {self.cycle}: turn {turn} in flight for two functions")
        self.held.append({"qid": qid, "turn": turn, "func": func, "class": tclass,
                          "credit": credit, "cap": cap or None,
                          "desc": desc, "cont": cont, "started": False, "bytes": 0,
                          "frames": 0, "withdrawn": False, "seq": self.turn_seq})

    def send_done(self, rec):
        dut = self.dut
        g, reason = rec
        self.strobe(dut.done_valid)
        dut.done_qid.value = g["qid"]
        dut.done_bytes.value = g["bytes"]
        dut.done_frames.value = g["frames"]
        dut.done_reason.value = reason
        dut.done_turn.value = g["turn"]
        self.done_log.append((self.cycle, g["func"], g["seq"], reason, g["bytes"]))

    def end_grant(self, reason):
        """Ends the active grant with REASON. Its result waits for the done port, and the
        grants behind it that cannot send end in the same cycle, as the grant engine's
        successor search ends them."""
        while True:
            g = self.held.popleft()
            self.dones.append((g, reason))
            if reason != WITHDRAWN:
                self.desc[g["func"]] -= g["frames"]
                self.left = (g["credit"], g["desc"] - g["frames"])
            if not self.held:
                return
            g = self.held[0]
            if g["withdrawn"]:
                reason = WITHDRAWN
                continue
            if self.stall:
                return
            self.start_grant(g)
            reason = self.end_reason(g)
            if reason is None:
                return

    def start_grant(self, g):
        if not g["started"]:
            g["started"] = True
            if g["cont"]:
                g["credit"], g["desc"] = self.left
                if g["desc"] > self.desc[g["func"]]:
                    self.errors.append(f"cycle {self.cycle}: inherited desc {g['desc']}, "
                                       f"model {self.desc[g['func']]}")

    def end_reason(self, g):
        """Why G cannot take another frame, or None. A cap that ran out counts as
        credit."""
        if g["credit"] <= 0 or (g["cap"] is not None and g["bytes"] >= g["cap"]):
            return CREDIT
        if not self.queues[(g["func"], g["class"])]:
            return EMPTY
        if g["frames"] >= g["desc"]:
            return DESC
        return None

    def serve_grant(self):
        dut = self.dut
        g = self.held[0]
        q = self.queues[(g["func"], g["class"])]
        if g["withdrawn"]:
            self.end_grant(WITHDRAWN)
            return
        self.start_grant(g)
        while True:
            reason = self.end_reason(g)
            if reason is not None:
                self.end_grant(reason)
                return
            length = q[0]
            if (not self.started[g["turn"]] and self.hold_first
                    and not self.hold_first(self, g)):
                return
            if g["frames"] == 0:
                # Strict priority holds for the frames taken. A grant queued behind a
                # strict class may only take frames once that class ran empty.
                strict = self.class_strict
                ahead = [c for c in range(NC) if strict >> c & 1 and c != g["class"]
                         and self.queues[(g["func"], c)]
                         and (not strict >> g["class"] & 1 or c > g["class"])]
                if ahead:
                    self.errors.append(f"cycle {self.cycle}: class {g['class']} served, "
                                       f"strict {ahead} backlogged")
            need = cells(length)
            if self.instant:
                q.popleft()
                self.pcie -= 0
            else:
                if len(self.egress) >= EGRESS_FRAMES or need > self.pcie:
                    return
                q.popleft()
                self.strobe(dut.pcie_take_valid)
                dut.pcie_take_cells.value = need
                self.pcie -= need
                self.take_last = need
                self.egress.append(length)
            g["credit"] -= length
            g["bytes"] += length
            g["frames"] += 1
            self.started[g["turn"]] = True
            self.service.append((g["func"], length))
            self.service_class.append((g["func"], g["class"], length))
            self.delivered.append(self.cycle)
            self.service_cycle.append((self.cycle, g["func"], length))
            self.frame_turns.append((self.cycle, g["seq"], g["class"]))
            if not self.instant:
                if self.eager_done and self.end_reason(g) is not None:
                    continue
                return

    def check_errors(self):
        assert not self.errors, "\n".join(self.errors[:10])


def mixed_frames(rng, jumbo_share):
    while True:
        yield 9216 if rng.random() < jumbo_share else 64


async def settle(env, cycles):
    for _ in range(cycles):
        await FallingEdge(env.dut.clk)
    env.check_errors()


def check_fairness(env, start, funcs, label):
    sequence = [s for s in env.service[start:] if s[0] in funcs]
    assert len(sequence) > 50, f"{label}: only {len(sequence)} frames served"
    ran_empty = env.empty_seen & set(funcs)
    assert not ran_empty, f"{label}: functions {sorted(ran_empty)} were not continuously backlogged"
    bad = fairness_violations(sequence, {f: env.weights[f] for f in funcs}, funcs)
    ratio, pair = worst_ratio(sequence, {f: env.weights[f] for f in funcs}, funcs)
    env.dut._log.info("%s: %d frames, worst spread/bound %.3f for functions %s", label,
                      len(sequence), ratio, pair)
    assert not bad, f"{label}: fairness bound exceeded {bad[:5]}"


def check_reference(env, start, funcs, patterns, label):
    """Per-function service against the exact-fraction reference at equal total bytes."""
    served = {f: 0 for f in funcs}
    for f, length in env.service[start:]:
        if f in served:
            served[f] += length
    total = sum(served.values())
    ref = ReferenceWfq({f: env.weights[f] for f in funcs}, {f: patterns[f]() for f in funcs})
    expect = ref.run_to(total)
    w_min = min(env.weights[f] for f in funcs)
    for f in funcs:
        w = env.weights[f]
        gap = abs(Fraction(served[f], w) - Fraction(expect[f], w))
        limit = 2 * (Fraction(G, w) + Fraction(G, w_min)) + Fraction(ref.total - total, w_min)
        assert gap <= limit, (f"{label}: function {f} served {served[f]}, reference {expect[f]}, "
                              f"gap {float(gap):.1f} over {float(limit):.1f}")


async def read_tags(dut):
    # Read between decisions, so the tags and the recorded winners agree.
    while int(dut.u_sched.u_wfq.turn_push.value):
        await FallingEdge(dut.clk)
    word = int(dut.u_sched.u_wfq.tag.value)
    return [word >> (20 * f) & 0xFFFFF for f in range(NF)]


def backlog_all(env, funcs, pattern_of, tclass=0):
    for f in funcs:
        env.feed(f, tclass, pattern_of(f))
        env.give_desc(f, 60000)


@cocotb.test()
async def charge_table(dut):
    """The divider's quotient and remainder for every weight after reset."""
    weights = [(7 * f + 3) % 256 for f in range(NF)]
    env = Env(dut, weights=weights)
    await env.start()
    quo = int(dut.u_sched.u_wfq.quo.value)
    rem = int(dut.u_sched.u_wfq.rem.value)
    for f in range(NF):
        w = weights[f] or 1
        q_hw = quo >> (16 * f) & 0xFFFF
        r_hw = rem >> (8 * f) & 0xFF
        assert (q_hw, r_hw) == divmod(QUANTUM << TAG_FRAC, w), (f, w, q_hw, r_hw)


@cocotb.test()
async def fairness_long_mixed(dut):
    """Weights that are not powers of two, 64- and 9,216-byte frames, a long run."""
    weights = [3, 5, 7, 10, 13, 1, 100, 255, 6, 11, 17, 2, 9, 50, 33, 71, 200]
    weights = (weights * 5)[:NF]
    env = Env(dut, weights=weights, seed=11)
    funcs = list(range(min(NF, 12)))
    shares = {f: [0.0, 0.02, 0.2, 0.6][f % 4] for f in funcs}
    patterns = {f: (lambda f=f: mixed_frames(random.Random(100 + f), shares[f])) for f in funcs}
    backlog_all(env, funcs, lambda f: patterns[f]())
    env.other_host_desc = 50
    await env.start()
    await settle(env, 2000)
    env.watch = set(funcs)
    start = len(env.service)
    tags0 = await read_tags(dut)
    won0 = len(env.winners)
    await settle(env, 120000 if not LARGE else 40000)
    check_fairness(env, start, funcs, "long mixed run")
    # Each tag must have advanced by the exact charge sum, to within one unit.
    tags1 = await read_tags(dut)
    for f in funcs:
        n = env.winners[won0:].count(f)
        exact = Fraction(n * (QUANTUM << TAG_FRAC), weights[f])
        moved = (tags1[f] - tags0[f]) % (1 << 20)
        assert n > 0 and abs(moved - exact) <= 1, (
            f"function {f} weight {weights[f]}: tag moved {moved} in {n} decisions, exact {exact}")
    # The reference sees frame sequences from the start of the run.
    check_reference(env, 0, funcs, patterns, "long mixed run")


@cocotb.test()
async def pcie_limited(dut):
    """PCIe credit trickles in at half the link rate, jumbo and small functions mixed."""
    weights = [3, 5, 7, 2, 9, 6] + [1] * (NF - 6)
    env = Env(dut, weights=weights, pcie_every=2, pcie_cells=1, seed=12)
    funcs = list(range(6))
    patterns = {f: (lambda f=f: mixed_frames(random.Random(200 + f), 1.0 if f % 2 else 0.0))
                for f in funcs}
    backlog_all(env, funcs, lambda f: patterns[f]())
    await env.start()
    await settle(env, 3000)
    env.watch = set(funcs)
    start = len(env.service)
    await settle(env, 150000 if not LARGE else 40000)
    check_fairness(env, start, funcs, "PCIe-limited host")


@cocotb.test()
async def idle_function_returns(dut):
    """A function trickles, then backlogs: no credit may have built up meanwhile."""
    weights = [4, 3, 5, 7] + [1] * (NF - 4)
    env = Env(dut, weights=weights, seed=13)
    busy = [0, 1, 2]
    back = 3
    backlog_all(env, busy, lambda f: mixed_frames(random.Random(300 + f), 0.1))
    env.give_desc(back, 60000)
    await env.start()
    env.watch = set(busy)
    for _ in range(300):
        env.push(back, 0, 64)
        await settle(env, 97)
    first = len(env.grants)
    env.feed(back, 0, mixed_frames(random.Random(399), 0.1))
    await settle(env, 10)
    start = len(env.service)
    env.watch = set(busy + [back])
    await settle(env, 60000 if not LARGE else 30000)
    assert any(g[1] == back for g in env.grants[first:]), "returning function never granted"
    check_fairness(env, start, busy + [back], "idle then backlogged")
    trickle = [g for g in env.grants[:first] if g[1] == back]
    assert len(trickle) > 100, f"trickling function granted only {len(trickle)} times"


@cocotb.test()
async def decision_rate(dut):
    """With a queue manager that answers at once, decisions come every L + 3 cycles or better."""
    env = Env(dut, weights=[1 + f % 5 for f in range(NF)], instant=True, seed=14)
    funcs = list(range(NF))
    backlog_all(env, funcs, lambda f: repeat([64]))
    await env.start()
    await settle(env, 500)
    d0, b0, c0 = len(env.decisions), sum(s[1] for s in env.service), env.cycle
    await settle(env, 4000)
    decisions = len(env.decisions) - d0
    granted = sum(s[1] for s in env.service) - b0
    cycles = env.cycle - c0
    gaps = [b - a for a, b in zip(env.decisions[len(env.decisions) // 2:],
                                   env.decisions[len(env.decisions) // 2 + 1:])]
    dut._log.info("decisions %d in %d cycles, %.1f bytes per cycle, %d searches, "
                  "decision gap min %d", decisions, cycles, granted / cycles,
                  len(env.launches), min(gaps))
    assert cycles / decisions <= SEL_LATENCY + 3, f"{cycles / decisions:.2f} cycles per decision"
    assert granted / cycles >= LINK_BYTES, f"{granted / cycles:.1f} bytes per cycle"


@cocotb.test()
async def classes_strict_and_weighted(dut):
    """Strict classes first, highest first, then weighted classes in proportion."""
    strict = 0b1000 if NC == 4 else 0b1100_0000
    class_weights = [1, 2, 3, 1] + [1] * (NC - 4)
    env = Env(dut, weights=[2, 3] + [1] * (NF - 2), class_strict=strict,
              class_weights=class_weights, seed=15)
    await env.start()
    env.give_desc(0, 60000)
    env.give_desc(1, 60000)
    for f in (0, 1):
        for c in range(3):
            env.feed(f, c, mixed_frames(random.Random(500 + 4 * f + c), 0.05))
    top_strict = max(c for c in range(NC) if strict >> c & 1)
    for _ in range(40):
        env.push(0, top_strict, 1500)
    await settle(env, 500)
    start = len(env.service_class)
    await settle(env, 60000)
    strict_left = len(env.queues[(0, top_strict)])
    assert strict_left == 0, f"{strict_left} strict frames left behind weighted traffic"
    for f in (0, 1):
        byclass = [sum(b for ff, c, b in env.service_class[start:] if ff == f and c == k)
                   for k in range(3)]
        total = sum(byclass)
        wsum = sum(class_weights[:3])
        for k in range(3):
            share = byclass[k] / total
            want = class_weights[k] / wsum
            assert abs(share - want) < 0.05, f"function {f} class {k}: share {share:.3f}, want {want:.3f}"


@cocotb.test()
async def weight_commit(dut):
    """New weights take effect after a commit at a decision boundary."""
    env = Env(dut, weights=[1] * NF, seed=16)
    funcs = [0, 1, 2]
    backlog_all(env, funcs, lambda f: mixed_frames(random.Random(600 + f), 0.05))
    await env.start()
    env.watch = set(funcs)
    await settle(env, 5000)
    new = list(env.weights)
    new[0], new[1], new[2] = 9, 3, 1
    await env.commit(new)
    await settle(env, 17 * NF + 50)
    start = len(env.service)
    await settle(env, 40000)
    check_fairness(env, start, funcs, "after commit")
    served = {f: sum(b for ff, b in env.service[start:] if ff == f) for f in funcs}
    ratio = served[0] / served[2]
    assert 8 < ratio < 10, f"weight 9 against 1 served in ratio {ratio:.2f}"


@cocotb.test()
async def weight_commit_charge(dut):
    """Decisions right after a weight commit are charged at the new weight, also for the
    function that the divider sweep reaches last."""
    last = NF - 1
    old = [4] * NF
    old[last] = 200
    env = Env(dut, weights=old, seed=18)
    funcs = [0, last]
    backlog_all(env, funcs, lambda f: repeat([1024]))
    await env.start()
    env.watch = set(funcs)
    await settle(env, 2000)
    new = list(old)
    new[last] = 1
    await env.commit(new)
    # Turns decided before the commit drain first.
    await settle(env, 100)
    start = len(env.service)
    await settle(env, 17 * NF + 2000)
    check_fairness(env, start, funcs, "right after a weight commit")


@cocotb.test()
async def descriptors_and_overflow(dut):
    """Grants stop at the descriptor count, and the counters saturate with a flag."""
    env = Env(dut, weights=[1] * NF, pcie_every=0, seed=17)
    await env.start()
    env.give_desc(0, 5)
    env.feed(0, 0, repeat([64]))
    env.pcie = 0
    dut.pcie_ret_valid.value = 0
    # 5 descriptors and no PCIe credit: one grant that waits, then credit arrives
    await settle(env, 200)
    assert sum(1 for s in env.service if s[0] == 0) == 0, "frame sent without PCIe credit"
    env.pcie_every = 1
    env.pcie_cells = 10
    await settle(env, 200)
    sent = sum(1 for s in env.service if s[0] == 0)
    assert sent == 5, f"{sent} frames sent on 5 descriptors"
    assert not env.desc_ovf_seen and not env.pcie_ovf_seen
    env.give_desc(1, 70000)
    await settle(env, 600)
    assert env.desc_ovf_seen, "descriptor count did not flag its saturation"
    env.pcie_cells = 255
    await settle(env, 400)
    assert env.pcie_ovf_seen, "PCIe credit did not flag its saturation"
    assert int(dut.pcie_credit.value) == PCIE_MAX


PORTS = 2 if LARGE else 1
LINE_RATE = Fraction(PORTS * 100_000, (64 + 20) * 8 * 360)  # 64-byte frames of every port


async def line_rate_run(dut, env, total, label, dominant=None, backlog=0):
    """Feed TOTAL 64-byte frames at the line rate of every port, after BACKLOG frames queued
    at once, and check, over the second half, that the frames held for the host come back to
    the level they had at its start during the last quarter of the run, and that by then
    every frame that arrived in between has been taken. The rate over that stretch and the
    cycles without a frame are logged, and the delivered rate is returned."""
    for f in range(NF):
        env.give_desc(f, 60000)
    await env.start()
    for _ in range(backlog):
        env.queues[env.arrival_pick(env.rng)].append(64)
        env.arrivals += 1
    stats = {"search": 0, "turns_full": 0, "turns_empty": 0, "engine_idle": 0, "no_grant": 0,
             "hold": 0, "head_blocks": 0}
    idle = {"grant_held": 0, "head_busy": 0, "picking": 0, "search": 0, "hold": 0, "other": 0}
    won = {"all": 0, "dominant": 0}

    def probe(e):
        wfq = dut.u_sched.u_wfq
        turn = dut.u_sched.u_turn
        stats["search"] += int(wfq.search_busy.value)
        stats["turns_full"] += int(wfq.turn_count.value) == 4
        stats["turns_empty"] += int(wfq.turn_count.value) == 0
        stats["engine_idle"] += int(turn.turn_state.value) == 0
        stats["no_grant"] += not e.held
        stats["hold"] += int(wfq.hold_q.value)
        stats["head_blocks"] += (int(turn.turn_valid.value) and int(turn.head_busy.value)
                                 and int(turn.turn_state.value) == 0)
        if int(wfq.turn_push.value):
            won["all"] += 1
            won["dominant"] += int(wfq.dec_index.value) == dominant
        # Why no frame was taken in this cycle, while frames wait
        if e.delivered and e.delivered[-1] == e.cycle:
            return
        if not any(e.queues.values()):
            idle["other"] += 1
        elif e.held:
            idle["grant_held"] += 1
        elif int(wfq.hold_q.value):
            idle["hold"] += 1
        elif int(turn.turn_state.value) != 0:
            idle["picking"] += 1
        elif int(turn.turn_valid.value):
            idle["head_busy"] += 1
        elif int(wfq.search_busy.value):
            idle["search"] += 1
        else:
            idle["other"] += 1
    env.probe = probe
    env.arrival_rate = float(LINE_RATE)
    arrived = []  # cycle of each arrival
    start_cycle = env.cycle
    while env.arrivals < backlog + total:
        before = env.arrivals
        await FallingEdge(dut.clk)
        arrived += [env.cycle] * (env.arrivals - before)
    env.arrival_rate = 0.0
    cycles = env.cycle - start_cycle
    taken_all = sum(1 for c in env.delivered if start_cycle < c <= env.cycle)
    dut._log.info("%s: %.4f frames per cycle taken while frames arrived, cycles without a "
                  "frame %s", label, taken_all / cycles,
                  {k: round(v / cycles, 3) for k, v in idle.items()})
    if dominant is not None:
        frames = sum(1 for f, _ in env.service if f == dominant)
        dut._log.info("%s: function %d won %d of %d decisions and took %d frames", label,
                      dominant, won["dominant"], won["all"], frames)
    sent = {seq for _, _, seq, _, n in env.done_log if n}
    dut._log.info("%s: %d turns granted, %d of them sent a frame", label, env.turn_seq, len(sent))
    await settle(env, 4000)
    dut._log.info("share of cycles %s, %d withdraws, %d decisions, %d searches, %d grants",
                  {k: round(v / cycles, 3) for k, v in stats.items()}, env.withdraws,
                  len(env.decisions), len(env.launches), len(env.grants))

    half = total // 2
    marks = [(c, n) for c, n in env.held_frames if arrived[half] <= c <= arrived[total - 1]]
    first_cycle, level = marks[0]
    back = [c for c, n in marks[3 * len(marks) // 4:] if n <= level]
    peak = max(n for _, n in marks)
    dut._log.info("%s: %d frames in %d cycles, %d held at the middle frame, at most %d after",
                  label, total, cycles, level, peak)
    assert back, f"held frames never came back to {level} in the last quarter, peak {peak}"
    assert len(env.delivered) == env.arrivals, "frames left in the queues"
    last_cycle = back[-1]
    taken = sum(1 for c in env.delivered if first_cycle < c <= last_cycle)
    came = sum(1 for c in arrived if first_cycle < c <= last_cycle)
    rate = Fraction(taken, last_cycle - first_cycle)
    # Frames taken over the exact time in which the frames that came were offered
    delivered = LINE_RATE * Fraction(taken, came)
    dut._log.info("second half: %d frames taken and %d arrived in %d cycles, %.4f frames per "
                  "cycle, delivered at %.5f (line %.5f)", taken, came,
                  last_cycle - first_cycle, float(rate), float(delivered), float(LINE_RATE))
    assert taken >= came, f"{taken} frames taken of {came} that arrived"
    return delivered


@cocotb.test()
async def host_line_rate(dut):
    """64-byte frames of every port at line rate, spread over every queue of one host, with a
    grant engine that takes one frame per cycle and ends a grant with its last frame."""
    total = int(os.environ.get("HS_RATE_FRAMES", 24000 if LARGE else 8000))
    env = Env(dut, weights=[1 + f % 7 for f in range(NF)], seed=19)
    env.eager_done = os.environ.get("HS_RATE_LAZY", "0") != "1"
    await line_rate_run(dut, env, total, "spread")


@cocotb.test()
async def host_line_rate_dominant(dut):
    """As host_line_rate, at equal weights, with three quarters of the frames to one function
    and the rest to functions of the host at random, each to a random class."""
    total = int(os.environ.get("HS_RATE_FRAMES", 24000 if LARGE else 8000))
    env = Env(dut, weights=[1] * NF, seed=23)
    dominant = 5

    def pick(rng):
        func = dominant if rng.random() < 0.75 else rng.randrange(NF)
        return func, rng.randrange(NC)
    env.arrival_pick = pick
    await line_rate_run(dut, env, total, "dominant", dominant)


@cocotb.test()
async def host_line_rate_one_function(dut):
    """64-byte frames of every port at line rate, all to one function of the host, each to
    a random weighted class of weight 1, behind a backlog of 48 frames a class. The class
    grants of a turn must not wait for each other's results, so the backlog drains and the
    function alone is delivered at the line rate over the second half."""
    total = int(os.environ.get("HS_RATE_FRAMES", 24000 if LARGE else 8000))
    backlog = int(os.environ.get("HS_BACKLOG", 48 * NC))
    env = Env(dut, weights=[1] * NF, class_weights=[1] * NC, seed=24)
    func = 7
    env.arrival_pick = lambda rng: (func, rng.randrange(NC))
    delivered = await line_rate_run(dut, env, total, "one function", backlog=backlog)
    assert delivered >= LINE_RATE, (f"delivered at {float(delivered):.5f} frames per cycle, line "
                                    f"rate {float(LINE_RATE):.5f}")
    env.check_errors()


# FAIRNESS WITH TURNS DECIDED AHEAD
def backlog_intervals(env, func, end):
    """Cycles (start, stop] over which FUNC was backlogged, from the transitions logged."""
    spans = []
    log = env.backlog_log.get(func, [(0, False)]) + [(end, False)]
    for (c0, on), (c1, _) in zip(log, log[1:]):
        if on:
            spans.append((c0, c1))
    return spans


def pair_checks(env, funcs, end, label):
    """Every pair over every stretch in which both were continuously backlogged, against
    the bound with exact fractions. Returns the worst spread over bound."""
    worst = 0.0
    spans = {f: backlog_intervals(env, f, end) for f in funcs}
    for n, f_i in enumerate(funcs):
        for f_j in funcs[n + 1:]:
            for a_i, b_i in spans[f_i]:
                for a_j, b_j in spans[f_j]:
                    a, b = max(a_i, a_j), min(b_i, b_j)
                    if b - a < 2:
                        continue
                    seq = [(f, n_b) for c, f, n_b in env.service_cycle
                           if a < c <= b and f in (f_i, f_j)]
                    weights = {f_i: env.weights[f_i], f_j: env.weights[f_j]}
                    spread = pair_spread(seq, weights, f_i, f_j)
                    bound = pair_bound(weights[f_i], weights[f_j])
                    worst = max(worst, float(spread / bound))
                    assert spread <= bound, (
                        f"{label}: functions {f_i} (w {weights[f_i]}) and {f_j} (w {weights[f_j]}) "
                        f"over cycles {a}..{b}: spread {float(spread):.1f} over bound "
                        f"{float(bound):.1f}")
    return worst


@cocotb.test()
async def turn_ahead_join(dut):
    """Turn A of function i (weight 1) is in service and turn B of i is decided when j
    (weight 8) becomes backlogged. A sends 2,048 bytes, and B would send 2,047 and then
    9,216 bytes. B must be withdrawn, so S_i before j's first byte stays within the bound."""
    f_i, f_j = 1, 3
    weights = [1] * NF
    weights[f_j] = 8
    env = Env(dut, weights=weights, seed=21)
    env.give_desc(f_i, 1000)
    env.give_desc(f_j, 1000)
    env.track = {f_i, f_j}
    await env.start()
    env.stall = True
    for length in [2048, 2047, 9216] + [2048] * 4:
        env.push(f_i, 0, length)
    await settle(env, 200)
    assert env.held and env.held[0]["func"] == f_i, "turn A is not in service"
    decided = len(env.winners)
    for _ in range(24):
        env.push(f_j, 0, 1024)
    await settle(env, 30)
    env.stall = False
    await settle(env, 2000)
    first_j = next(n for n, (_, f, _) in enumerate(env.service_cycle) if f == f_j)
    before = sum(b for _, f, b in env.service_cycle[:first_j] if f == f_i)
    bound = pair_bound(1, 8)
    dut._log.info("S_i before j's first byte %d, bound %.0f, %d decisions of i before the join, "
                  "%d names, %d withdraws", before, float(bound), decided, len(env.names),
                  env.withdraws)
    assert before <= bound, f"S_i reached {before} before j's first byte, bound {float(bound):.0f}"
    pair_checks(env, [f_i, f_j], env.cycle, "turn ahead")
    # Turn B waits in the turn queue while A holds i's entry, so it is taken back there.
    assert env.names, "no turn was named"
    env.check_errors()


@cocotb.test()
async def turn_ahead_granted_join(dut):
    """As turn_ahead_join, but turn A of i has sent its frame and finished, and turn B of i
    is granted and held by the grant engine with no frame taken when j (weight 8) becomes
    backlogged. B is then the oldest unfinished turn and j starts at B's start tag. B finishes
    later than j would, so it must be named and its grant withdrawn, and S_i before j's first
    byte stays within the bound."""
    f_i, f_j = 1, 3
    weights = [1] * NF
    weights[f_j] = 8
    env = Env(dut, weights=weights, seed=22)
    env.give_desc(f_i, 1000)
    env.give_desc(f_j, 1000)
    env.track = {f_i, f_j}

    def stall_after_first(env):
        if env.service:
            env.stall = True

    env.probe = stall_after_first
    await env.start()
    for length in [2048, 2047, 9216] + [2048] * 4:
        env.push(f_i, 0, length)
    await settle(env, 200)
    assert env.service == [(f_i, 2048)], f"turn A sent {env.service}"
    assert env.held and env.held[0]["func"] == f_i and env.held[0]["frames"] == 0, (
        "turn B is not held by the grant engine")
    env.probe = None
    for _ in range(24):
        env.push(f_j, 0, 1024)
    await settle(env, 30)
    env.stall = False
    await settle(env, 2000)
    first_j = next(n for n, (_, f, _) in enumerate(env.service_cycle) if f == f_j)
    before = sum(b for _, f, b in env.service_cycle[:first_j] if f == f_i)
    bound = pair_bound(1, 8)
    dut._log.info("S_i before j's first byte %d, bound %.0f, %d names, %d grants withdrawn",
                  before, float(bound), len(env.names), env.withdrawn)
    assert before <= bound, f"S_i reached {before} before j's first byte, bound {float(bound):.0f}"
    pair_checks(env, [f_i, f_j], env.cycle, "granted turn ahead")
    assert env.withdrawn > 0, "turn B's grant was not withdrawn"
    env.check_errors()


@cocotb.test()
async def join_leave_slow_link(dut):
    """Six functions of weights 1, 255, 216, 126, 154 and 237 go on and off every 2,000 to
    9,000 cycles with frames of 60 to 9,216 bytes, while the host link takes a beat in 60% of
    cycles. Before withdrawals, a case like this reached 1.11 of the bound at the top level."""
    rng = random.Random(203)
    funcs = [0, 2, 5, 9, 14, 16] if not LARGE else [0, 2, 5, 9, 14, 64]
    weights = [1] * NF
    for f, w in zip(funcs, [1, 255, 216, 126, 154, 237]):
        weights[f] = w
    env = Env(dut, weights=weights, seed=203)
    env.link_share = 0.6
    for f in funcs:
        env.give_desc(f, 60000)
    env.track = set(funcs)
    await env.start()
    on = set()
    for step in range(24 if not LARGE else 12):
        for f in funcs:
            if rng.random() < 0.5:
                if f in on:
                    env.stop(f)
                    on.discard(f)
                else:
                    r = random.Random(50 * step + f)
                    env.feed(f, rng.randrange(NC), iter(lambda r=r: r.randint(60, 9216), None))
                    on.add(f)
        await settle(env, rng.randint(2000, 9000))
    worst = pair_checks(env, funcs, env.cycle, "joins and leaves on a slow link")
    dut._log.info("worst spread over bound %.3f, %d withdraws", worst, env.withdraws)
    env.check_errors()


@cocotb.test()
async def join_leave_random(dut):
    """Six functions with random weights from 1 to 255 join and leave at random, with frames
    of 60 to 9,216 bytes, checked pair by pair against the bound with exact fractions."""
    rng = random.Random(23)
    funcs = [0, 2, 5, 7, 9, NF - 1]
    weights = [1] * NF
    for f in funcs:
        weights[f] = rng.randint(1, 255)
    weights[funcs[0]] = 1
    weights[funcs[1]] = 255
    env = Env(dut, weights=weights, seed=23)
    for f in funcs:
        env.give_desc(f, 60000)
    env.track = set(funcs)
    await env.start()
    on = set()

    def sizes(seed):
        r = random.Random(seed)
        while True:
            yield r.choice([60, 64, 1500, 9216, r.randint(60, 9216)])

    for step in range(60 if not LARGE else 25):
        f = rng.choice(funcs)
        if f in on:
            env.stop(f)
            on.discard(f)
        else:
            env.feed(f, rng.randrange(NC), sizes(1000 * step + f))
            on.add(f)
        await settle(env, rng.randint(500, 4000))
    worst = pair_checks(env, funcs, env.cycle, "random joins and leaves")
    dut._log.info("worst spread over bound %.3f, %d withdraws, weights %s", worst, env.withdraws,
                  {f: weights[f] for f in funcs})
    env.check_errors()


def served_before_first(env, f_i, f_j, since):
    """Bytes of F_I sent after cycle SINCE and before the first byte of F_J."""
    total = 0
    for c, f, n in env.service_cycle:
        if c <= since:
            continue
        if f == f_j:
            return total
        if f == f_i:
            total += n
    raise AssertionError(f"function {f_j} sent nothing after cycle {since}")


@cocotb.test()
async def join_behind_granted_turns(dut):
    """Functions a (weight 8) and i (weight 1) are backlogged with 2,048, 2,047 and 9,216-byte
    frames, so that i's turns alternate between one short and one long run. The grant engine
    stalls with a's turn in service and i's turn granted behind it, and j (weight 8) joins at
    the service virtual time. Every turn that finishes above j's next turn must be named, the
    grants of those that sent nothing withdrawn and refunded. Eight stall points, each checked
    pair by pair against the bound with exact fractions from the project's model."""
    f_a, f_i, f_j = 0, 1, 3
    weights = [1] * NF
    weights[f_a] = 8
    weights[f_j] = 8
    env = Env(dut, weights=weights, seed=31)
    for f in (f_a, f_i, f_j):
        env.give_desc(f, 60000)
    env.track = {f_a, f_i, f_j}
    await env.start()
    env.feed(f_a, 0, repeat([2048, 2047, 9216]))
    env.feed(f_i, 1, repeat([2048, 2047, 9216]))
    worst = 0.0
    for trial in range(8):
        await settle(env, 400 + 37 * trial)
        env.stall = True
        await settle(env, 40)
        since = env.cycle
        env.feed(f_j, 2, repeat([1024]))
        await settle(env, 20)
        env.stall = False
        await settle(env, 1500)
        before = served_before_first(env, f_i, f_j, since)
        bound = model_bound(weights[f_i], weights[f_j])
        assert before <= bound, (f"trial {trial}: i sent {before} bytes before j's first, "
                                 f"bound {float(bound):.1f}")
        env.stop(f_j)
        env.queues[(f_j, 2)].clear()
        await settle(env, 300)
    worst = pair_checks(env, [f_a, f_i, f_j], env.cycle, "join behind granted turns")
    dut._log.info("worst spread over bound %.3f, %d names, %d withdraws, %d grants withdrawn",
                  worst, len(env.names), env.withdraws, env.withdrawn)
    assert env.names, "no join named a turn"
    env.check_errors()


@cocotb.test()
async def join_every_cycle_of_decision(dut):
    """Function i (weight 1) is backlogged alone with 2,048, 2,047 and 9,216-byte frames on a
    host link at full rate, so searches for i run all the time. Function j (weight 8) joins
    once in every cycle of one decision interval, counted from a decision, takes 6 KiB and
    leaves. A decision made by a search that never saw j must be dropped and searched again,
    so i never sends more before j's first byte than the bound allows."""
    f_i, f_j = 1, 3
    weights = [1] * NF
    weights[f_j] = 8
    env = Env(dut, weights=weights, seed=32)
    env.give_desc(f_i, 60000)
    env.give_desc(f_j, 60000)
    env.track = {f_i, f_j}
    await env.start()
    env.feed(f_i, 0, repeat([2048, 2047, 9216]))
    await settle(env, 600)
    gaps = [b - a for a, b in zip(env.decisions, env.decisions[1:])]
    interval = max(gaps[-8:])
    bound = model_bound(weights[f_i], weights[f_j])
    worst = 0
    for offset in range(interval + 1):
        count = len(env.decisions)
        while len(env.decisions) == count:
            await FallingEdge(dut.clk)
        await settle(env, offset)
        since = env.cycle
        for _ in range(6):
            env.push(f_j, 0, 1024)
        await settle(env, 1200)
        before = served_before_first(env, f_i, f_j, since)
        worst = max(worst, before)
        assert before <= bound, (f"join {offset} cycles after a decision: i sent {before} bytes "
                                 f"before j's first, bound {float(bound):.1f}")
        assert not env.backlogged(f_j), "j still backlogged"
    pair_checks(env, [f_i, f_j], env.cycle, "join in every cycle of a decision interval")
    dut._log.info("interval %d cycles, at most %d bytes of i before j, bound %.1f, %d names",
                  interval, worst, float(bound), len(env.names))
    env.check_errors()


# WEIGHT COMMIT UNDER LOAD
@cocotb.test()
async def commit_under_load(dut):
    """New weights for every function of the host while all are backlogged. Decisions go on
    during the division with no gap longer than in steady state, the bound holds with the old
    weights before the switch and with the new ones after it."""
    rng = random.Random(24)
    old = [rng.randint(1, 255) for _ in range(NF)]
    new = [rng.randint(1, 255) for _ in range(NF)]
    env = Env(dut, weights=old, seed=24)
    funcs = list(range(NF))
    backlog_all(env, funcs, lambda f: repeat([1024]))
    await env.start()
    env.watch = set(funcs)
    await settle(env, 3000)
    steady_from, start = env.cycle, len(env.service)
    await settle(env, 20000 if not LARGE else 12000)
    steady = [b - a for a, b in zip(env.decisions, env.decisions[1:]) if a >= steady_from]
    check_fairness(env, start, funcs, "old weights before the commit")
    request = env.cycle
    waited = await env.commit(new)
    switch = env.commits[-1]
    during = [b - a for a, b in zip(env.decisions, env.decisions[1:]) if request <= a < switch]
    dut._log.info("commit acknowledged after %d cycles, %d decisions meanwhile, longest gap %d "
                  "against %d in steady state", waited, len(during) + 1, max(during),
                  max(steady))
    assert len(during) > waited // (2 * max(steady)), "decisions stopped during the commit"
    assert max(during) <= max(steady), f"gap of {max(during)} cycles during the commit"
    await settle(env, 500)
    start = len(env.service)
    await settle(env, 20000 if not LARGE else 12000)
    check_fairness(env, start, funcs, "new weights after the commit")
    env.check_errors()


@cocotb.test()
async def pcie_pool_fairness(dut):
    """Five functions of weights 3, 5, 7, 11 and 19 are loaded with 64- and 9,216-byte frames
    on random classes before the host has PCIe credit. The host then gets a pool of 120 cells
    that returns 300 cycles after use. The bound holds from the first frame sent until the
    first function runs out."""
    rng = random.Random(22)
    funcs = [0, 2, 5, 9, NF - 1] if not LARGE else [0, 7, 21, 63, 64]
    weights = [1] * NF
    for f, w in zip(funcs, (3, 5, 7, 11, 19)):
        weights[f] = w
    env = Env(dut, weights=weights, pcie_every=0, seed=22)
    env.pcie_delay = 300
    await env.start()
    for f in funcs:
        env.give_desc(f, 1000)
    frames = []
    for f in funcs:
        budget = 150 * weights[f]
        while budget > 0:
            length = rng.choice((64, 9216))
            frames.append((f, rng.randrange(NC), length))
            budget -= cells(length)
    rng.shuffle(frames)
    for f, c, length in frames:
        env.push(f, c, length)
        await settle(env, 3)
    await settle(env, 200)
    assert not env.service, "a frame left before the host had PCIe credit"
    env.pcie_grant = 120
    for _ in range(100):
        if not any(env.backlogged(f) for f in funcs):
            break
        await settle(env, 1000)
    seq = []
    left = {f: sum(1 for g, _, _ in frames if g == f) for f in funcs}
    for f, length in env.service:
        seq.append((f, length))
        left[f] -= 1
        if left[f] == 0:
            break
    bad = fairness_violations(seq, {f: weights[f] for f in funcs}, funcs)
    ratio, pair = worst_ratio(seq, {f: weights[f] for f in funcs}, funcs)
    dut._log.info("%d frames until the first function ran out, worst pair %s at %.3f of the "
                  "bound, %d withdraws", len(seq), pair, ratio, env.withdraws)
    assert not bad, f"fairness bound exceeded {bad[:4]}"


@cocotb.test()
async def residue_across_commit(dut):
    """Function f (weight 3, so its charge leaves a remainder of 2) has turns decided ahead
    while the grant engine stalls. A commit then changes its weight to 200, and j joins, so
    the turns of f decided under weight 3 are refunded. A residue counted in thirds must not
    come back as a count of two-hundredths: as at a commit, it restarts from zero. Three trials
    give the refunded record each residue a weight of 3 can leave."""
    f, f_j = 2, 5
    weights = [1] * NF
    weights[f] = 3
    weights[f_j] = 8
    env = Env(dut, weights=weights, seed=34)
    env.give_desc(f, 60000)
    env.give_desc(f_j, 60000)
    await env.start()
    wfq = dut.u_sched.u_wfq
    try:
        pulse = wfq.name
    except AttributeError:
        pulse = wfq.withdraw
    seen = []

    def probe(e):
        if seen and seen[-1] is None:
            seen[-1] = (int(wfq.residue.value) >> (8 * f)) & 0xFF
        if int(pulse.value):
            seen.append(None)
    env.probe = probe
    results = []
    for trial in range(3):
        for _ in range(trial + 1):
            env.push(f, 0, 2048)
        await settle(env, 300)
        env.stall = True
        for _ in range(12):
            env.push(f, 0, 2048)
        await settle(env, 200)
        weights[f] = 200
        await env.commit(list(weights))
        await settle(env, 10)
        seen.clear()
        for _ in range(4):
            env.push(f_j, 0, 1024)
        await settle(env, 40)
        env.stall = False
        assert seen and seen[0] is not None, f"trial {trial}: no withdraw after j joined"
        results.append(seen[0])
        await settle(env, 2000)
        weights[f] = 3
        await env.commit(list(weights))
        await settle(env, 100)
    dut._log.info("residue of f after each refund: %s", results)
    assert results == [0, 0, 0], f"residues in units of the old weight came back: {results}"
    env.check_errors()


# WHOLE-TURN WITHDRAW
def turn_sent(env, seq):
    return sum(n for _, _, s, _, n in env.done_log if s == seq)


def turn_withdrawn(env, seq):
    return sum(1 for _, _, s, reason, _ in env.done_log if s == seq and reason == WITHDRAWN)


@cocotb.test()
async def withdraw_at_first_dequeue(dut):
    """Turn T of i (weight 1) has a 64-byte frame on class 0 and 1,024-byte frames on class 1.
    Function j (weight 8) joins in the cycle in which T issues its class 0 grant, so T is named
    before it can issue the class 1 grant. The grant engine takes T's first frame one cycle
    before the withdraw, in its cycle, or one cycle after it. In the first two cases T is kept,
    goes on with its class 1 grant and sends what a turn never named sends with its 2,048 bytes
    of credit. In the third every grant of T is withdrawn, T sends nothing and is refunded,
    and j is served first."""
    f_i, f_j = 1, 3
    weights = [1] * NF
    weights[f_j] = 8
    env = Env(dut, weights=weights, seed=41)
    env.give_desc(f_i, 1000)
    env.give_desc(f_j, 1000)
    await env.start()
    turn = dut.u_sched.u_turn
    frames = [64, 1024, 1024, 1024]
    for delta, case in enumerate(("a cycle before the withdraw", "in the withdraw cycle",
                                  "a cycle after the withdraw")):
        state = {"join": None, "seq": None}

        # The name is logged ahead of the grant engine in each cycle, and the withdraw
        # follows it by one cycle.
        def hold_first(e, g):
            if g["seq"] != state["seq"]:
                return True
            named = [c for c in e.names if c >= state["join"]]
            return bool(named) and e.cycle >= named[0] + delta

        def join_at_issue(e):
            if (state["join"] is None and int(turn.pick_issue.value)
                    and int(turn.turn_func.value) == f_i and not int(turn.turn_opened.value)):
                state["join"] = e.cycle
                state["seq"] = e.turn_seq + 1
                for _ in range(4):
                    e.push(f_j, 0, 1024)

        env.hold_first = hold_first
        env.probe = join_at_issue
        env.push(f_i, 0, frames[0])
        for length in frames[1:]:
            env.push(f_i, 1, length)
        await settle(env, 800)
        assert state["join"] is not None, f"{case}: T issued no grant"
        assert any(c >= state["join"] for c in env.names), f"{case}: j's join named nothing"
        sent = turn_sent(env, state["seq"])
        if delta < 2:
            expect = turn_bytes(QUANTUM, frames)
            assert turn_withdrawn(env, state["seq"]) == 0, (
                f"{case}: a grant of the kept turn was withdrawn")
        else:
            expect = 0
            first_j = next(c for c, f, _ in env.service_cycle if f == f_j and c > state["join"])
            first_i = next(c for c, f, _ in env.service_cycle if f == f_i and c > state["join"])
            assert first_j < first_i, f"{case}: i was served before j after the refund"
        dut._log.info("%s: joined at %d, T sent %d bytes, model %d", case, state["join"], sent,
                      expect)
        assert sent == expect, f"{case}: T sent {sent} bytes, model {expect}"
        env.hold_first = None
        env.probe = None
        assert not env.backlogged(f_i) and not env.backlogged(f_j), f"{case}: frames left"
    env.check_errors()


@cocotb.test()
async def kept_turns_beside_joins(dut):
    """Functions i and k (weight 1) stay backlogged, i with 1,024-byte frames on class 1 and
    four 64-byte frames on class 0 refilled when they are gone, k with 1,024-byte frames. A
    weight-255 function j joins 24 times with 4 KiB, each time in the cycle in which a turn of
    i issues its class 0 grant, so that turn is named after its first frame and before its
    class 1 grant. A kept turn goes on with the credit it has and is charged as if never
    named, so i keeps pace with k: every pair is checked against the bound of self-clocked
    fair queuing over every stretch both were backlogged."""
    f_i, f_k, f_j = 1, 2, 4
    weights = [1] * NF
    weights[f_j] = 255
    env = Env(dut, weights=weights, seed=42)
    for f in (f_i, f_k, f_j):
        env.give_desc(f, 60000)
    env.track = {f_i, f_k, f_j}
    await env.start()
    turn = dut.u_sched.u_turn
    state = {"joins": 0, "due": 0}

    def step(e):
        if not e.queues[(f_i, 0)]:
            for _ in range(4):
                e.push(f_i, 0, 64)
        if (state["joins"] < 24 and e.cycle >= state["due"] and not e.backlogged(f_j)
                and int(turn.pick_issue.value) and int(turn.turn_func.value) == f_i
                and not int(turn.turn_opened.value)):
            state["joins"] += 1
            state["due"] = e.cycle + 300
            for _ in range(4):
                e.push(f_j, 0, 1024)
    env.probe = step
    env.feed(f_i, 1, repeat([1024]))
    env.feed(f_k, 0, repeat([1024]))
    names = len(env.names)
    for _ in range(100):
        if state["joins"] >= 24:
            break
        await settle(env, 200)
    await settle(env, 400)
    worst = pair_checks(env, [f_i, f_k, f_j], env.cycle, "kept turns beside joins")
    dut._log.info("%d joins, %d names, %d grants withdrawn, worst spread over bound %.3f",
                  state["joins"], len(env.names) - names, env.withdrawn, worst)
    assert state["joins"] >= 20, f"only {state['joins']} joins"
    assert len(env.names) - names >= 20, "fewer than 20 joins named a turn"
    env.check_errors()


@cocotb.test()
async def refund_after_flr(dut):
    """Functions b (weight 1) and f (weight 8) are backlogged. The grant engine stops in the
    middle of a grant of b, with a grant of f held behind it that has sent nothing. j (weight
    255) joins, so f's turn is named and withdrawn, and its done waits behind b's grant while
    the FLR of f runs and completes. When b's grant goes on, f's turn is refunded, and it must
    give nothing back: f's tag stays at the service virtual time the FLR left, and the next
    tenant of f starts there."""
    f_b, f_f, f_j = 0, 2, 5
    weights = [1] * NF
    weights[f_f] = 8
    weights[f_j] = 255
    env = Env(dut, weights=weights, seed=43)
    for f in (f_b, f_f, f_j):
        env.give_desc(f, 60000)
    await env.start()
    wfq = dut.u_sched.u_wfq
    env.feed(f_b, 0, repeat([1024]))
    env.feed(f_f, 0, repeat([1024]))

    def stop_mid_grant(e):
        if (e.held and e.held[0]["func"] == f_b and e.held[0]["frames"] >= 1
                and any(g["func"] == f_f and g["frames"] == 0 for g in list(e.held)[1:])):
            e.stall = True
    env.probe = stop_mid_grant
    await settle(env, 600)
    env.probe = None
    assert env.stall, "no grant of f was held behind a started grant of b"
    for _ in range(4):
        env.push(f_j, 0, 1024)
    await settle(env, 30)
    held_f = [g for g in env.held if g["func"] == f_f]
    assert held_f and all(g["withdrawn"] for g in held_f), "f's held grant was not withdrawn"
    env.set_flr(f_f, True)
    await settle(env, 40)
    env.set_flr(f_f, False)
    await settle(env, 4)
    # From here f is idle, so its tag only rises, and only to the virtual time that the
    # idle sweep raises tags to.
    turn = dut.u_sched.u_turn
    try:
        sweep_to = wfq.vname
    except AttributeError:
        sweep_to = wfq.vserve
    trace = []  # (cycle, f's tag, service virtual time, refund of f)

    def tag_of_f():
        return int(wfq.tag.value) >> (20 * f_f) & 0xFFFFF

    def follow(e):
        slot = int(turn.retire_slot.value)
        func = int(turn.ent_func.value) >> (LIDX_W * slot) & ((1 << LIDX_W) - 1)
        refund = bool(int(turn.refund_valid.value)) and func == f_f
        trace.append((e.cycle, tag_of_f(), int(sweep_to.value), refund))
    env.probe = follow
    refunds = len([d for d in env.done_log if d[1] == f_f and d[3] == WITHDRAWN])
    env.stall = False
    while len([d for d in env.done_log if d[1] == f_f and d[3] == WITHDRAWN]) == refunds:
        await settle(env, 1)
    await settle(env, 20)
    env.probe = None
    for (c0, t0, v0, _), (c1, t1, v1, r) in zip(trace, trace[1:]):
        drop = (t0 - t1) & 0xFFFFF
        assert drop == 0 or drop >= 1 << 19, (
            f"cycle {c1}: f's tag fell from {t0} to {t1} (refund {r})")
        assert t1 in (t0, v0), (f"cycle {c1}: f's tag moved from {t0} to {t1}, sweep virtual "
                                f"time {v0} (refund {r})")
    dut._log.info("f's tag %d after the FLR, %d after the refund, service virtual time %d",
                  trace[0][1], trace[-1][1], trace[-1][2])
    env.give_desc(f_f, 100)
    env.push(f_f, 0, 1024)
    starts = []

    def watch(e):
        if int(wfq.turn_push.value) and int(wfq.dec_index.value) == f_f:
            starts.append((int(wfq.win_start.value), int(wfq.vserve.value)))
    env.probe = watch
    await settle(env, 200)
    assert starts, "the next tenant of f was never decided"
    assert starts[0][0] == starts[0][1], (f"the next tenant of f started at {starts[0][0]}, "
                                          f"service virtual time {starts[0][1]}")
    env.check_errors()


@cocotb.test()
async def join_inside_a_search(dut):
    """Function i (weight 1) is backlogged with 2,048-byte frames, one frame a turn. Function
    j (weight 8) sends a burst of 2,048-byte frames beside it and runs empty, so that its tag
    ends between the start and the finish of i's next turn, and it comes back in some cycle of
    a search for i. The turn finishes above j's next turn, so a decision for it made
    after j joined is dropped and searched again: no turn of i decided after j joined may
    finish above j's first turn. Bursts of 9 to 12 frames, joins in every cycle of one
    decision interval, and every stretch in which both were backlogged is checked against the
    bound of self-clocked fair queuing."""
    f_i, f_j = 1, 3
    weights = [1] * NF
    weights[f_j] = 8
    env = Env(dut, weights=weights, seed=44)
    env.give_desc(f_i, 60000)
    env.give_desc(f_j, 60000)
    env.track = {f_i, f_j}
    await env.start()
    wfq = dut.u_sched.u_wfq
    pushes = []  # (cycle, func, finish)

    def watch(e):
        if int(wfq.turn_push.value):
            pushes.append((e.cycle, int(wfq.dec_index.value), int(wfq.win_finish.value)))
    env.probe = watch
    turn = dut.u_sched.u_turn
    record_w = len(wfq.turn_q.value) // 4  # four records in the turn queue

    # A turn of j decided before it ran empty would serve its next frame.
    def j_pending():
        queue = int(wfq.turn_q.value)
        for k in range(int(wfq.turn_count.value)):
            if (queue >> (record_w * k + record_w - 7)) & 0x7F == f_j:
                return True
        valid = int(turn.ent_valid.value)
        funcs = int(turn.ent_func.value)
        return any(valid >> e & 1 and (funcs >> (LIDX_W * e)) & ((1 << LIDX_W) - 1) == f_j
                   for e in range(GRANT_DEPTH + 1))

    env.feed(f_i, 0, repeat([2048]))
    await settle(env, 400)
    interval = SEL_LATENCY + 3
    worst = 0
    checked = 0
    for burst in range(9, 13):
        for offset in range(interval):
            for _ in range(burst):
                env.push(f_j, 0, 2048)
            while env.backlogged(f_j) or j_pending():
                await FallingEdge(dut.clk)
            launched = len(env.launches)
            while len(env.launches) == launched:
                await FallingEdge(dut.clk)
            await settle(env, offset)
            joined = env.cycle
            env.push(f_j, 0, 2048)
            await settle(env, 300)
            after = [(c, f, fin) for c, f, fin in pushes if c > joined + 1]
            found = [n for n, (_, f, _) in enumerate(after) if f == f_j]
            if not found:
                continue  # a turn of j decided before it ran empty served the frame
            checked += 1
            first_j = found[0]
            finish_j = after[first_j][2]
            ahead = [fin for _, f, fin in after[:first_j] if ((fin - finish_j) & 0xFFFFF)
                     and not (fin - finish_j) & 0x80000]
            worst = max(worst, len(ahead))
            assert not ahead, (f"burst {burst}, join {offset} cycles after j's last decision: "
                               f"i was decided with finish {ahead} above j's {finish_j}")
            assert not env.backlogged(f_j), "j still backlogged"
    dut._log.info("%d of %d joins led to a decision of j", checked, 4 * interval)
    assert checked >= 2 * interval, f"only {checked} joins led to a decision of j"
    pair_checks(env, [f_i, f_j], env.cycle, "join inside a search")
    env.check_errors()



@cocotb.test()
async def join_at_equal_virtual_times(dut):
    """Function i (weight 1) has one turn, of 2,047 and 9,216 bytes, granted and held, while
    the grant engine stops. Function j (weight 8) then becomes backlogged at the service
    virtual time, which is the start of i's turn. Its next turn finishes first, so i's turn is
    named, its grant withdrawn and refunded, and j is served before any byte of i."""
    f_i, f_j = 1, 3
    weights = [1] * NF
    weights[f_j] = 8
    env = Env(dut, weights=weights, seed=45)
    env.give_desc(f_i, 1000)
    env.give_desc(f_j, 1000)
    env.track = {f_i, f_j}
    await env.start()
    env.stall = True
    env.push(f_i, 0, 2047)
    env.push(f_i, 0, 9216)
    await settle(env, 100)
    assert env.held and env.held[0]["func"] == f_i, "i's turn is not held"
    dut._log.info("%d decisions of i before the join", len(env.winners))
    joined = env.cycle
    for _ in range(4):
        env.push(f_j, 0, 1024)
    await settle(env, 40)
    env.stall = False
    await settle(env, 600)
    before = served_before_first(env, f_i, f_j, joined)
    dut._log.info("i sent %d bytes before j's first, %d names, %d grants withdrawn", before,
                  len(env.names), env.withdrawn)
    assert env.withdrawn == 1, f"{env.withdrawn} grants withdrawn, expected i's one"
    assert before == 0, f"i sent {before} bytes before j's first byte"
    pair_checks(env, [f_i, f_j], env.cycle, "join at equal virtual times")
    env.check_errors()


@cocotb.test()
async def desc_beyond_functions(dut):
    """Returns of 255 descriptors for every function number from functions up to 511, one per
    cycle, on the scheduler of the last host, to which the host decode gives those numbers.
    They name no function, so with every function of the host backlogged and PCIe credit
    plentiful no grant may follow. Three descriptors for one function afterwards give it
    exactly three frames and nobody else any."""
    host = HOSTS - 1
    env = Env(dut, host=host, seed=46)
    env.stray_desc.extend(range(FUNCTIONS, FUNC_LIMIT))
    await env.start()
    while env.stray_desc:
        await FallingEdge(dut.clk)
    await settle(env, 20)
    for f in range(NF):
        env.feed(f, 0, repeat([64]))
    for _ in range(400):
        await FallingEdge(dut.clk)
    granted = sorted({host * NF + g[1] for g in env.grants})
    assert not granted, (f"returns beyond the build's {FUNCTIONS} functions made functions "
                         f"{granted} of host {host} eligible")
    assert not env.desc_ovf_seen, "returns beyond the build raised the descriptor overflow"
    env.check_errors()
    chosen = NF // 2
    env.give_desc(chosen, 3)
    await settle(env, 300)
    served = {}
    for f, _ in env.service:
        served[f] = served.get(f, 0) + 1
    assert served == {chosen: 3}, f"frames per local function {served}, expected {{{chosen}: 3}}"


# WEIGHT COMMITS AND CLASS GRANTS
def frames_between(rng, low, high):
    while True:
        yield rng.randint(low, high)


@cocotb.test()
async def commit_behind_tag(dut):
    """Functions of weights 1, 25 and 148 stay backlogged with frames of 60 to 1,500 bytes
    while PCIe credit paces the link at one cell every other cycle. The first one's weight is
    then committed to 255 and back to 1, three times each. A backlogged tag trails the virtual
    time by up to one charge at the old weight, and the bound must hold over the 6,000 cycles
    after each commit, checked with exact fractions."""
    funcs = [0, 1, 2]
    weights = [1] * NF
    weights[1], weights[2] = 25, 148
    env = Env(dut, weights=weights, pcie_every=2, pcie_cells=1, seed=51)
    env.top_level = 24
    backlog_all(env, funcs, lambda f: frames_between(random.Random(510 + f), 60, 1500))
    await env.start()
    env.watch = set(funcs)
    await settle(env, 5000)
    ratios = []
    for n in range(6):
        new = list(env.weights)
        new[0] = 255 if n % 2 == 0 else 1
        await env.commit(new)
        since = env.commits[-1]
        await settle(env, 6000)
        seq = [(f, b) for c, f, b in env.service_cycle if since <= c < since + 6000]
        assert len(seq) > 50, f"commit {n}: only {len(seq)} frames served"
        weight = {f: env.weights[f] for f in funcs}
        ratios.append(worst_ratio(seq, weight, funcs))
        bad = fairness_violations(seq, weight, funcs)
        dut._log.info("commit %d to weight %d: worst spread/bound %.3f for functions %s", n,
                      new[0], *ratios[-1])
        assert not bad, f"commit {n} to weight {new[0]}: fairness bound exceeded {bad}"
    assert not env.empty_seen, f"functions {sorted(env.empty_seen)} ran empty"
    env.check_errors()


@cocotb.test()
async def dwrr_grant_size(dut):
    """One function alone on its host link with two to four weighted classes of weights 1 to
    6, every class backlogged with frames of 60 to 4,000 bytes, descriptors and PCIe credit
    never short. A class is granted min(C, D), so the class of every frame follows the rule's
    order."""
    cases = [[3, 1, 6, 2], [1, 2], [5, 4, 1]]
    cases = [w[:NC] for w in cases]
    f = 4
    env = Env(dut, weights=[1] * NF, class_weights=[1] * NC, seed=52)
    await env.start()
    for n, class_weights in enumerate(cases):
        env.class_weights = list(class_weights) + [1] * (NC - len(class_weights))
        env.drive_cfg()
        await settle(env, 20)
        func = f + n
        env.give_desc(func, 60000)
        seeds = {c: 520 + 10 * n + c for c in range(len(class_weights))}
        for c in seeds:
            env.feed(func, c, frames_between(random.Random(seeds[c]), 60, 4000))
        start = len(env.service_class)
        await settle(env, 12000)
        env.stop(func)
        seen = [(c, b) for g, c, b in env.service_class[start:] if g == func]
        frames = {c: frames_between(random.Random(seeds[c]), 60, 4000) for c in seeds}
        expect = dwrr_classes(dict(enumerate(class_weights)), frames, len(seen))
        wrong = sum(1 for a, b in zip(seen, expect) if a != b)
        first = next((k for k, (a, b) in enumerate(zip(seen, expect)) if a != b), None)
        dut._log.info("class weights %s: %d frames, %d in another class than the rule gives",
                      class_weights, len(seen), wrong)
        assert len(seen) > 500, f"class weights {class_weights}: only {len(seen)} frames"
        assert first is None, (f"class weights {class_weights}: frame {first} is {seen[first]}, "
                               f"the rule gives {expect[first]} ({wrong} of {len(seen)} differ)")
        while env.backlogged(func):
            await settle(env, 100)
    env.check_errors()


@cocotb.test()
async def dwrr_capped_back_to_back(dut):
    """One function alone on its host link with every weighted class of weight 1 backlogged
    with 64-byte frames, after a first class of 8 frames. Each turn then grants the class at
    the pointer the 512 bytes of deficit it has left, below the credit, and the next class
    the rest of the credit. The next class's grant is issued behind the capped one, so the
    frames of every turn leave one per cycle."""
    f = 6
    env = Env(dut, weights=[1] * NF, class_weights=[1] * NC, seed=56)
    await env.start()
    env.give_desc(f, 60000)
    for _ in range(8):
        env.push(f, 0, 64)
    for c in range(1, NC):
        env.feed(f, c, repeat([64]))
    await settle(env, 200)
    start = len(env.frame_turns)
    await settle(env, 6000)
    env.stop(f)
    frames = env.frame_turns[start:]
    classes = {}
    for _, turn, c in frames:
        classes.setdefault(turn, set()).add(c)
    split = sum(1 for seen in classes.values() if len(seen) > 1)
    gaps = [(b[0] - a[0], a[0]) for a, b in zip(frames, frames[1:]) if a[1] == b[1]]
    late = [(gap, cycle) for gap, cycle in gaps if gap > 1]
    dut._log.info("%d frames in %d turns, %d of them over two classes, %d gaps inside a turn, "
                  "the first %s", len(frames), len(classes), split, len(late), late[:3])
    assert split > len(classes) // 2, f"setup: {split} of {len(classes)} turns over two classes"
    assert not late, f"{len(late)} gaps between frames of one turn, the first {late[0]}"
    while env.backlogged(f):
        await settle(env, 100)
    env.check_errors()


@cocotb.test()
async def commit_at_name(dut):
    """Functions a (weight 1, 64-byte frames) and k (weight 255, 1,024-byte frames) stay
    backlogged. Function j (weight 255) is held in FLR, so its tag follows the start of the
    turn in service, and leaves it with 4 KiB when the first frame of a turn of a is sent.
    That turn is named and kept, so the decision virtual time goes back to j's finish, one
    charge of weight 255 above the kept turn's start, while a, k and j keep tags at the kept
    turn's finish. The weight of a is committed to 255 in the naming cycle, before any
    decision moves the virtual time up again. Every tag is then level, so a and k meet the
    bound of self-clocked fair queuing over the 6,000 cycles after the commit, checked with
    exact fractions."""
    f_a, f_k, f_j = 1, 2, 4
    weights = [1] * NF
    weights[f_k] = weights[f_j] = 255
    env = Env(dut, weights=weights, seed=55)
    for f in (f_a, f_k):
        env.give_desc(f, 60000)
    await env.start()
    env.set_flr(f_j, True)
    wfq = dut.u_sched.u_wfq
    new = list(env.weights)
    new[f_a] = 255
    state = {"joined": None, "served": 0, "lead": None}

    def join_then_commit(e):
        if state["joined"] is None and any(f == f_a for f, _ in e.service[state["served"]:]):
            state["joined"] = e.cycle
            e.set_flr(f_j, False)
            e.give_desc(f_j, 1000)
            for _ in range(4):
                e.push(f_j, 0, 1024)
        elif state["joined"] is not None and not e.commits and int(wfq.name.value):
            word = int(wfq.tag.value)
            state["lead"] = ((word >> (20 * f_a) & 0xFFFFF) - int(wfq.join_finish.value)) % (1 << 20)
            e.weights = list(new)
            e.drive_cfg()
            e.strobe(dut.cfg_commit)
            dut.commit_req.value = 0
            e.commits.append(e.cycle + 1)
    env.feed(f_a, 0, repeat([64]))
    env.feed(f_k, 0, repeat([1024]))
    env.watch = {f_a, f_k}
    await settle(env, 2000)
    # The shadow charge is divided and the commit acknowledged ahead of the naming cycle.
    env.shadow = list(new)
    env.drive_cfg()
    await settle(env, 100)
    dut.commit_req.value = 1
    while not int(dut.commit_ack.value):
        await FallingEdge(dut.clk)
    state["served"] = len(env.service)
    env.probe = join_then_commit
    for _ in range(200):
        if env.commits:
            break
        await settle(env, 100)
    assert env.commits, "no turn of a was named"
    since = env.commits[-1]
    await settle(env, 6000)
    kept = [c for c, f, _, reason, _ in env.done_log
            if f == f_a and state["joined"] <= c < since + 200 and reason != WITHDRAWN]
    seq = [(f, b) for c, f, b in env.service_cycle if since <= c < since + 6000]
    weight = {f: env.weights[f] for f in (f_a, f_k)}
    spread = pair_spread(seq, weight, f_a, f_k)
    bound = pair_bound(weight[f_a], weight[f_k])
    dut._log.info("a's tag %d units above j's finish at the name, %d dones of a kept; after the "
                  "commit spread %.1f, bound %.1f (%.2f of it)", state["lead"], len(kept),
                  float(spread), float(bound), float(spread / bound))
    assert kept, "a's named turn was not kept"
    assert (QUANTUM << TAG_FRAC) // 2 < state["lead"] < (1 << 19), (
        f"a's tag {state['lead']} units above j's finish")
    assert not env.empty_seen, f"functions {sorted(env.empty_seen)} ran empty"
    assert spread <= bound, (f"a and k after the commit: spread {float(spread):.1f} over bound "
                             f"{float(bound):.1f}")
    env.check_errors()


def bursts_of(rng):
    while True:
        yield [rng.randint(60, 300) for _ in range(rng.randint(2, 12))]


@cocotb.test()
async def dwrr_class_refills(dut):
    """One function alone on its host link with two weighted classes. Class 0 stays
    backlogged with frames of 60 to 4,000 bytes. Class 1 holds one burst of 2 to 12 frames of
    60 to 300 bytes at a time and gets the next burst in the cycle its grant runs it empty, so
    it runs empty inside turns and is backlogged again before the next visit. A capped grant of
    class 0 that ends on its deficit with credit left must be followed by class 1, the next
    backlogged class at the pointer, and the class of every frame follows the rule's order."""
    cases = [[1, 1], [1, 3], [2, 1]]
    f = 8
    env = Env(dut, weights=[1] * NF, class_weights=[1] * NC, seed=54)
    await env.start()
    for n, class_weights in enumerate(cases):
        env.class_weights = list(class_weights) + [1] * (NC - len(class_weights))
        env.drive_cfg()
        await settle(env, 20)
        func = f + n
        env.give_desc(func, 60000)
        seed = 540 + 10 * n
        source = bursts_of(random.Random(seed + 1))
        for length in next(source):
            env.push(func, 1, length)

        def refill(e, func=func, source=source):
            if not e.queues[(func, 1)]:
                for length in next(source):
                    e.push(func, 1, length)
        env.probe = refill
        env.feed(func, 0, frames_between(random.Random(seed), 60, 4000))
        start = len(env.service_class)
        await settle(env, 12000)
        env.stop(func)
        env.probe = None
        seen = [(c, b) for g, c, b in env.service_class[start:] if g == func]
        expect = dwrr_classes(dict(enumerate(class_weights)),
                              {0: frames_between(random.Random(seed), 60, 4000)}, len(seen),
                              bursts={1: bursts_of(random.Random(seed + 1))})
        wrong = sum(1 for a, b in zip(seen, expect) if a != b)
        first = next((k for k, (a, b) in enumerate(zip(seen, expect)) if a != b), None)
        dut._log.info("class weights %s: %d frames, %d in another class than the rule gives",
                      class_weights, len(seen), wrong)
        assert len(seen) > 500, f"class weights {class_weights}: only {len(seen)} frames"
        assert first is None, (f"class weights {class_weights}: frame {first} is {seen[first]}, "
                               f"the rule gives {expect[first]} ({wrong} of {len(seen)} differ)")
        while env.backlogged(func):
            await settle(env, 100)
    env.check_errors()


@cocotb.test()
async def join_as_service_moves(dut):
    """Function a (weight 1) is backlogged alone with 2,048-byte frames, one frame a turn, so
    its k-th turn finishes at 32,768 k and the service virtual time moves by a whole charge
    when a turn of a enters service. Function b (weight 255) becomes backlogged in exactly
    such a cycle. Its first turn must start at the service virtual time after that move, the
    finish of a's turn that entered service, and the bound of a and b holds over every
    stretch in which both are backlogged."""
    f_a, f_b = 1, 3
    charge_a = QUANTUM << TAG_FRAC
    weights = [1] * NF
    weights[f_b] = 255
    env = Env(dut, weights=weights, seed=53)
    for f in (f_a, f_b):
        env.give_desc(f, 60000)
    env.track = {f_a, f_b}
    env.feed(f_a, 0, repeat([2048]))
    await env.start()
    wfq = dut.u_sched.u_wfq
    joins = []  # cycles in which b became backlogged
    starts = []  # start tag of b's first turn after each join

    # The service virtual time moving is only the trigger of the join.
    def join_at_move(e):
        decided_b = int(wfq.turn_push.value) and int(wfq.dec_index.value) == f_b
        if decided_b and len(starts) < len(joins):
            starts.append(int(wfq.win_start.value))
        moves = int(wfq.vserve_next.value) != int(wfq.vserve.value)
        if armed and moves and not e.backlogged(f_b):
            for _ in range(12):
                e.push(f_b, 0, 2048)
            joins.append(e.cycle)
            armed.clear()
    armed = []
    await settle(env, 2000)
    env.probe = join_at_move
    for _ in range(4):
        armed.append(True)
        while armed:
            await FallingEdge(dut.clk)
        while env.backlogged(f_b):
            await settle(env, 100)
        await settle(env, 3000)
    assert len(starts) == len(joins), "b was not decided after every join"
    for cycle, start in zip(joins, starts):
        finished = {seq for c, f, seq, reason, _ in env.done_log
                    if f == f_a and c < cycle and reason != WITHDRAWN}
        expect = (charge_a * (len(finished) + 1)) % (1 << 20)
        dut._log.info("b joined in cycle %d after %d turns of a, first start %d, expected %d",
                      cycle, len(finished), start, expect)
        assert start == expect, (f"b joined in cycle {cycle} and started at {start}, not at the "
                                 f"finish {expect} of a's turn in service")
    worst = pair_checks(env, [f_a, f_b], env.cycle, "join as the service moves")
    dut._log.info("worst spread over bound %.3f", worst)
    env.check_errors()


@cocotb.test()
async def flush_abort_mid_turn(dut):
    """One function alone on its host link with weighted classes 0, 1 and 2 backlogged (eight
    256-byte frames, two 256-byte frames and 300-byte frames), so its first turn of 2,048 bytes
    issues one uncapped grant per class. After the class 0 grant has taken three frames a
    flush of that queue, as the watchdog's drop mode makes it, ends the grant with
    GRANT_ABORT. Classes 1 and 2 stay backlogged, so the credit is not cleared: class 1 takes
    its two frames and class 2 the 768 bytes left, three frames. The turn leaves
    2,048 - 768 - 512 - 900 = -132, and the function's next turn starts with 1,916."""
    f = 5
    frame_c2 = 300
    env = Env(dut, weights=[1] * NF, class_weights=[1] * NC, seed=57)
    await env.start()
    env.give_desc(f, 60000)
    await settle(env, 50)
    state = {"at": None, "grants": None}

    def flush_class0(e):
        if state["at"] is None and e.held and e.held[0]["func"] == f and e.held[0]["class"] == 0 \
                and e.held[0]["frames"] >= 3:
            state["at"] = e.cycle
            state["grants"] = len(e.grants)
            state["held"] = [(g["func"], g["class"]) for g in e.held]
            e.queues[(f, 0)].clear()
            e.end_grant(ABORT)
    env.probe = flush_class0
    for _ in range(8):
        env.push(f, 0, 256)
    for _ in range(2):
        env.push(f, 1, 256)
    env.feed(f, 2, repeat([frame_c2]))
    await settle(env, 400)
    env.stop(f)
    assert state["at"] is not None, "setup: the class 0 grant was not flushed"
    assert state["held"] == [(f, 0), (f, 1), (f, 2)], f"setup: grants held {state['held']}"
    taken = sum(b for c, g, b in env.service_cycle if g == f)
    first_turn = 768 + 512 + 3 * frame_c2
    later = [credit for _, g, _, credit, _, _ in env.grants[state["grants"]:] if g == f]
    dut._log.info("flush in cycle %d, %d bytes taken, next turn's credit %s", state["at"], taken,
                  later[:1])
    assert later, "no turn of the function after the flush"
    expect = QUANTUM + (QUANTUM - first_turn)
    assert later[0] == expect, (f"the turn after the flush started with credit {later[0]}, "
                                f"the rule gives {expect}")
    while env.backlogged(f):
        await settle(env, 100)
    env.check_errors()


@cocotb.test()
async def flr_in_a_chain(dut):
    """One function alone with weighted classes 0, 1 and 2 backlogged with four 256-byte frames
    each, so its first turn of 2,048 bytes issues one grant per class. The class 0 grant runs
    its queue empty and its result waits in the done FIFO while the class 1 grant takes a frame.
    The function then enters FLR, which ends that grant at its frame boundary and the class 2
    grant with no frame (GRANT_ABORT), and the results come back while it is in FLR. A result that reaches the cleared row must not count as one that spent the
    credit. After the FLR the function's next turn starts from a zero row with 2,048 bytes."""
    f = 7
    env = Env(dut, weights=[1] * NF, class_weights=[1] * NC, seed=58)
    await env.start()
    env.give_desc(f, 1000)
    await settle(env, 50)
    state = {"flr": None, "grants": None}

    def flr_after_second(e):
        if (state["flr"] is None and e.held and e.held[0]["func"] == f
                and e.held[0]["class"] == 1 and e.held[0]["frames"] >= 1):
            state["flr"] = e.cycle
            state["held"] = [(g["func"], g["class"]) for g in e.held]
            e.end_grant(ABORT)
            e.end_grant(ABORT)
            e.set_flr(f, True)
    env.probe = flr_after_second
    env.done_hold = True
    for c in range(3):
        for _ in range(4):
            env.push(f, c, 256)
    await settle(env, 200)
    assert state["flr"] is not None, "setup: the class 1 grant took no frame"
    assert state["held"] == [(f, 1), (f, 2)], f"setup: grants held {state['held']}"
    env.done_hold = False
    await settle(env, 100)
    env.set_flr(f, False)
    await settle(env, 50)
    state["grants"] = len(env.grants)
    env.give_desc(f, 1000)
    env.push(f, 2, 256)
    await settle(env, 200)
    later = [credit for _, g, _, credit, _, _ in env.grants[state["grants"]:] if g == f]
    dut._log.info("FLR in cycle %d, credit after it %s", state["flr"], later[:1])
    assert later == [QUANTUM], f"grant credits after the FLR {later}, the rule gives [{QUANTUM}]"
    env.check_errors()


@cocotb.test()
async def dwrr_passed_class_restarts(dut):
    """One function alone with weighted classes of weight 1. Class 2 takes two 1,500-byte
    frames in the first turn and runs empty with a deficit of -952 that the grant's result
    keeps, because the credit ran out on the same frame. Class 0 and then class 3 are served
    alone, so the pointer goes from class 1 past the empty class 2 to class 3, and class 2
    restarts from zero. Classes 2 and 3 are then backlogged with 1,000-byte frames and are
    served as from a zero state."""
    f = 8
    env = Env(dut, weights=[1] * NF, class_weights=[1] * NC, seed=59)
    await env.start()
    env.give_desc(f, 60000)
    await settle(env, 50)
    for c, frames in ((2, [1500, 1500]), (0, [100]), (3, [100])):
        for length in frames:
            env.push(f, c, length)
        await settle(env, 300)
        assert not env.backlogged(f), f"setup: class {c} not served"
    start = len(env.service_class)
    env.feed(f, 2, repeat([1000]))
    env.feed(f, 3, repeat([1000]))
    await settle(env, 2000)
    env.stop(f)
    seen = [(c, b) for g, c, b in env.service_class[start:] if g == f]
    expect = dwrr_classes({2: 1, 3: 1}, {2: repeat([1000]), 3: repeat([1000])}, len(seen))
    first = next((k for k, (a, b) in enumerate(zip(seen, expect)) if a != b), None)
    dut._log.info("%d frames, the first classes %s", len(seen), [c for c, _ in seen[:8]])
    assert len(seen) > 20, f"setup: only {len(seen)} frames"
    assert first is None, f"frame {first} is {seen[first]}, the rule gives {expect[first]}"
    while env.backlogged(f):
        await settle(env, 100)
    env.check_errors()


@cocotb.test()
async def withdraw_kept_after_flush(dut):
    """Turn T of i (weight 1) holds grants for weighted classes 0, 1 and 2. Its class 0 queue
    is flushed before any frame is taken, so that grant ends with GRANT_ABORT, and in the same
    cycle j (weight 8) joins and names T. The grants of classes 1 and 2 are withdrawn and the
    class 0 result keeps T, which goes on from its 2,048 bytes as a turn never named, with no
    new decision of i and under a new turn number. Class 0 is backlogged again, but the
    pointer passed it when its queue was flushed and classes 1 and 2 were never served, so the
    next frame of i is of class 1."""
    f_i, f_j = 1, 3
    weights = [1] * NF
    weights[f_j] = 8
    env = Env(dut, weights=weights, class_weights=[1] * NC, seed=60)
    env.give_desc(f_i, 1000)
    env.give_desc(f_j, 1000)
    await env.start()
    state = {"at": None, "seq": None, "start": None, "turn": None}
    later = []  # (cycle, turn, class, credit) of grants of i accepted after the flush
    engine = []  # (cycle, event) of the turn engine for i after the flush
    turn = dut.u_sched.u_turn

    def withdrawn_since_flush(e):
        return state["at"] is not None and any(c >= state["at"] for c, _ in e.withdraw_log)

    def hold_first(e, g):
        return g["seq"] != state["seq"] or withdrawn_since_flush(e)

    def flush_and_join(e):
        if (state["at"] is None and len(e.held) == 3
                and [(g["func"], g["class"]) for g in e.held] == [(f_i, 0), (f_i, 1), (f_i, 2)]):
            state["at"] = e.cycle
            state["start"] = len(e.service_class)
            state["turn"] = e.held[0]["turn"]
            for g in e.held:
                g["listed"] = True
            e.queues[(f_i, 0)].clear()
            e.end_grant(ABORT)
            for _ in range(4):
                e.push(f_i, 0, 256)
                e.push(f_j, 0, 1024)
        if state["at"] is not None:
            if int(turn.resume_go.value):
                engine.append((e.cycle, "went on"))
            if int(turn.turn_pop.value) and int(turn.head_onehot.value) >> f_i & 1:
                engine.append((e.cycle, "decided"))
            for g in e.held:
                if g["func"] == f_i and not g.get("listed"):
                    g["listed"] = True
                    later.append((e.cycle, g["turn"], g["class"], g["credit"]))
    env.hold_first = hold_first
    env.probe = flush_and_join
    state["seq"] = env.turn_seq + 1
    for c in range(3):
        for _ in range(4):
            env.push(f_i, c, 256)
    await settle(env, 600)
    assert state["at"] is not None, "setup: T never held three grants"
    assert any(c >= state["at"] for c in env.names), "setup: j's join named nothing"
    reasons = [(r, b) for _, g, s, r, b in env.done_log if s == state["seq"] and g == f_i][:3]
    assert reasons == [(ABORT, 0), (WITHDRAWN, 0), (WITHDRAWN, 0)], (
        f"setup: T's first results {reasons}, not one flushed and two withdrawn with no frame")
    after = [c for g, c, _ in env.service_class[state["start"]:] if g == f_i]
    dut._log.info("flush and join in cycle %d, T is turn %d, grants of i after it %s, turns "
                  "of i started %s, classes of i after T %s", state["at"], state["turn"],
                  later[:4], engine[:3], after[:6])
    assert later, "no grant of i after the flush"
    began = [event for c, event in engine if c < later[0][0]]
    assert began == ["went on"], (
        f"turns of i started before its first grant after the flush {began}, the kept turn "
        f"goes on with no new decision")
    assert later[0][1] != state["turn"], (
        f"the kept turn goes on under its old number {state['turn']}, a closed turn that goes "
        f"on takes a new one")
    assert later[0][2:] == (1, QUANTUM), (
        f"the first grant of i after the flush is {later[0][2:]} (class, credit), the kept "
        f"turn goes on with class 1 and its {QUANTUM} bytes")
    assert after, "i sent nothing after T"
    assert after[0] == 1, f"the first frame of i after T is of class {after[0]}, the rule gives 1"
    env.check_errors()


@cocotb.test()
async def close_at_last_done(dut):
    """Function 0 of host 1 with weighted classes of weight 1. A 3,072-byte frame of class 1
    leaves a credit of -1,024. Eight 200-byte frames of class 0 then give a turn of 1,024 bytes
    that takes six frames, leaving a credit of -176 and a class 0 deficit of 848, with the
    pointer on class 0. A 700-byte frame of class 2 comes meanwhile, so the next turn, of 1,872
    bytes, grants class 0 capped at 848 and class 2 behind it. Both grants run their queues
    empty, in consecutive cycles, and the turn ends with 772 bytes left. That credit is cleared,
    so the function's next turn, for a frame of class 3, starts with 2,048."""
    f = 0
    env = Env(dut, host=1, weights=[1] * NF, class_weights=[1] * NC, seed=61)
    await env.start()
    env.give_desc(f, 1000)
    await settle(env, 50)
    env.push(f, 1, 3072)
    await settle(env, 200)
    state = {"pushed": None}

    def class2_behind(e):
        if state["pushed"] is None and len(e.queues[(f, 0)]) == 2:
            state["pushed"] = e.cycle
            e.push(f, 2, 700)
    env.probe = class2_behind
    start = len(env.grants)
    done_start = len(env.done_log)
    for _ in range(8):
        env.push(f, 0, 200)
    await settle(env, 300)
    env.probe = None
    assert not env.backlogged(f), "setup: frames of the function left"
    grants = [(c, credit, cap) for _, g, c, credit, _, cap in env.grants[start:] if g == f]
    dut._log.info("grants %s, dones %s", grants, env.done_log[done_start:])
    assert grants[:2] == [(0, 1024, 0), (0, 1872, 848)], (
        f"setup: class 0 grants {grants[:2]}, the rule gives 1,024 and then 1,872 capped at 848")
    assert len(grants) == 3 and grants[2][0] == 2, "setup: no class 2 grant behind the capped one"
    dones = [(cycle, reason, taken) for cycle, g, _, reason, taken in env.done_log[done_start:]
             if g == f]
    assert [(r, b) for _, r, b in dones[-2:]] == [(EMPTY, 400), (EMPTY, 700)], (
        f"setup: the turn's dones {dones[-2:]}")
    assert dones[-1][0] == dones[-2][0] + 1, f"setup: the turn's dones {dones[-2:]} not consecutive"
    start = len(env.grants)
    env.push(f, 3, 64)
    await settle(env, 100)
    later = [credit for _, g, _, credit, _, _ in env.grants[start:] if g == f]
    dut._log.info("next turn's credit %s", later[:1])
    assert later, "no turn of the function for the class 3 frame"
    assert later[0] == QUANTUM, (f"the turn after the emptied one started with credit {later[0]}, "
                                 f"the rule gives {QUANTUM}")
    env.check_errors()


ROW_CIDX_W = max(1, (NC - 1).bit_length())
ROW_W = 16 + NC * (8 + 11 + 2) + ROW_CIDX_W


def writeback_probe(env, func, log):
    """Log every write-back of FUNC's row: cycle, the entry's credit before the clear, and
    the frames FUNC has queued, with the cycle the newest of them arrived."""
    turn = env.dut.u_sched.u_turn
    if not (int(turn.ram_we.value) and int(turn.ram_waddr.value) == func):
        return
    slot = int(turn.retire_slot.value)
    rows = int(turn.ent_row.value)
    row = (rows >> (slot * ROW_W)) & ((1 << ROW_W) - 1)
    credit = signed16(row >> (ROW_W - 16))
    queued = {c: len(env.queues[(func, c)]) for c in range(NC) if env.queues[(func, c)]}
    log.append((env.cycle, credit, queued))


def hold_with_late_arrival(env, func, extra):
    """Hold the first grant of FUNC for 30 cycles, as for PCIe credit, and push a 64-byte frame
    of class 1 five cycles after the grant is first held. EXTRA runs in every cycle's probe.
    Returns the cycles seen and pushed."""
    state = {"seen": None, "pushed": None}

    def hold_first(e, g):
        return g["func"] != func or e.cycle >= state["seen"] + 30

    def probe(e):
        if state["seen"] is None and e.held and e.held[0]["func"] == func:
            state["seen"] = e.cycle
        if state["seen"] is not None and state["pushed"] is None and e.cycle == state["seen"] + 5:
            state["pushed"] = e.cycle
            e.push(func, 1, 64)
        extra(e)
    env.hold_first = hold_first
    env.probe = probe
    return state


@cocotb.test()
async def late_arrival_keeps_credit(dut):
    """Function 2 alone with weighted classes of weight 1. A 64-byte frame of class 0 gets a
    turn of 2,048 bytes. Its grant waits, as for PCIe credit, for 30 cycles, and a 64-byte
    frame of class 1 arrives 25 cycles before the class 0 frame is taken. When class 0 runs
    empty, class 1 is backlogged, so by the Byte credit rule the 1,984 bytes left are not
    cleared and the function is served on them: the class 1 grant carries 1,984."""
    f = 2
    env = Env(dut, weights=[1] * NF, class_weights=[1] * NC, seed=71)
    await env.start()
    env.give_desc(f, 1000)
    await settle(env, 50)
    log = []
    state = hold_with_late_arrival(env, f, lambda e: writeback_probe(e, f, log))
    start = len(env.grants)
    env.push(f, 0, 64)
    await settle(env, 300)
    grants = [(c, credit) for _, g, c, credit, _, _ in env.grants[start:] if g == f]
    dut._log.info("grants %s, write-backs (cycle, credit before clear, queued) %s, class 1 "
                  "frame at %s, dones %s", grants, log, state["pushed"], env.done_log[-3:])
    assert not env.backlogged(f), "setup: frames left"
    assert grants[0] == (0, QUANTUM), f"setup: first grant {grants[0]}"
    assert len(grants) == 2 and grants[1][0] == 1, f"setup: grants {grants}"
    assert grants[1][1] == QUANTUM - 64, (
        f"the class 1 grant carries {grants[1][1]}, the rule gives {QUANTUM - 64}: class 1 was "
        f"backlogged when class 0 ran empty, so the credit left is not cleared")
    env.check_errors()


@cocotb.test()
async def late_arrivals_fairness(dut):
    """Functions 2 and 5 of weight 1 on a host link with little PCIe credit (one cell every
    30 cycles). Function 5 is backlogged with 1,024-byte frames. Function 2 holds one 64-byte
    frame, and while the grant for it waits for PCIe credit a 64-byte frame of its other class
    arrives, so function 2 is never empty. The two are continuously backlogged, so
    |S_2 - S_5| stays within the fairness bound of 2 * (2,048 + 9,216)."""
    f_i, f_j = 2, 5
    env = Env(dut, weights=[1] * NF, class_weights=[1] * NC, pcie_every=30, pcie_cells=1,
              seed=72)
    env.give_desc(f_i, 60000)
    env.give_desc(f_j, 60000)
    await env.start()
    env.track = {f_i}
    log = []

    def probe(e):
        for g in e.held:
            if g["func"] == f_i and g["frames"] == 0 and not g.get("answered"):
                queued = [c for c in range(NC) if e.queues[(f_i, c)]]
                if queued == [g["class"]] and len(e.queues[(f_i, g["class"])]) == 1:
                    g["answered"] = True
                    e.push(f_i, 1 - g["class"], 64)
        writeback_probe(e, f_i, log)
    env.probe = probe
    env.feed(f_j, 0, repeat([1024]))
    env.push(f_i, 0, 64)
    start = len(env.service)
    await settle(env, 20000)
    seq = env.service[start:]
    spread = pair_spread(seq, env.weights, f_i, f_j)
    bound = pair_bound(1, 1)
    s_i = sum(b for g, b in seq if g == f_i)
    s_j = sum(b for g, b in seq if g == f_j)
    lost = [(c, cr, q) for c, cr, q in log if cr > 0 and q]
    dut._log.info("S_i %d, S_j %d, spread %s, bound %s, backlog of i %s, write-backs with "
                  "credit and frames queued %d of %d, first %s", s_i, s_j, float(spread),
                  float(bound), env.backlog_log.get(f_i), len(lost), len(log), lost[:3])
    assert len(env.backlog_log.get(f_i, [])) == 2, "setup: function 2 ran empty"
    assert spread <= bound, f"spread {float(spread)} above the bound {float(bound)}"
    env.check_errors()


@cocotb.test()
async def kept_turn_keeps_credit(dut):
    """The case of withdraw_kept_after_flush: turn T of i holds grants for weighted classes
    0, 1 and 2, class 0 is flushed before any frame (GRANT_ABORT) and j's join withdraws the
    grants of classes 1 and 2. The class 0 result keeps T, and a kept turn is credited as one
    never named, so the withdraw clears no credit. Classes 1 and 2 never ran empty and i has
    descriptors, so T's 2,048 bytes may not be cleared when its entry is written back. T's
    first frame is held until the withdraw."""
    f_i, f_j = 1, 3
    weights = [1] * NF
    weights[f_j] = 8
    env = Env(dut, weights=weights, class_weights=[1] * NC, seed=60)
    env.give_desc(f_i, 1000)
    env.give_desc(f_j, 1000)
    await env.start()
    state = {"at": None, "seq": None}
    log = []

    def hold_first(e, g):
        return g["seq"] != state["seq"] or (
            state["at"] is not None and any(c >= state["at"] for c, _ in e.withdraw_log))

    def flush_and_join(e):
        if (state["at"] is None and len(e.held) == 3
                and [(g["func"], g["class"]) for g in e.held] == [(f_i, 0), (f_i, 1), (f_i, 2)]):
            state["at"] = e.cycle
            e.queues[(f_i, 0)].clear()
            e.end_grant(ABORT)
            for _ in range(4):
                e.push(f_i, 0, 256)
                e.push(f_j, 0, 1024)
        writeback_probe(e, f_i, log)
    env.hold_first = hold_first
    env.probe = flush_and_join
    state["seq"] = env.turn_seq + 1
    for c in range(3):
        for _ in range(4):
            env.push(f_i, c, 256)
    await settle(env, 600)
    assert state["at"] is not None, "setup: T never held three grants"
    reasons = [(r, b) for _, g, s, r, b in env.done_log if s == state["seq"] and g == f_i][:3]
    assert reasons == [(ABORT, 0), (WITHDRAWN, 0), (WITHDRAWN, 0)], (
        f"setup: T's first results {reasons}, not one flushed and two withdrawn with no frame")
    first = [(c, credit, q) for c, credit, q in log if c > state["at"]][0]

    dut._log.info("flush and join in cycle %d, T's write-back (cycle, credit, queued) %s, "
                  "write-backs %s", state["at"], first, log[:4])
    assert not (first[1] > 0 and set(first[2]) & {1, 2}), (
        f"T's entry written back in cycle {first[0]} with credit {first[1]} cleared while "
        f"classes {first[2]} are queued; the withdraw clears no credit")
    env.check_errors()


@cocotb.test()
async def turn_numbers_behind_turns_going_on(dut):
    """64-byte frames at 0.8 a cycle, half to function 0 and half to the other functions at
    random, each to a random class. The turns of function 0 close while its frames keep
    arriving, so they go on from their own credit while many turns of light functions take
    numbers. Turn numbers in flight stay distinct: no grant shares its number with a grant
    held for another turn."""
    heavy = 0
    env = Env(dut, weights=[1] * NF, seed=1)
    for f in range(NF):
        env.give_desc(f, 60000)
    await env.start()
    turn = dut.u_sched.u_turn
    state = {"numbers": 0, "resumes": 0, "span": 0, "first": {}}
    clashes = []

    def probe(e):
        # numbers taken since each unfinished turn took its first one
        if int(turn.resume_go.value):
            state["resumes"] += 1
        if int(turn.turn_pop.value):
            state["first"][int(turn.alloc.value)] = None
        valid = int(turn.ent_valid.value)
        cur = int(turn.cur.value)
        if int(turn.pick_issue.value) and not int(turn.ent_open.value) >> cur & 1:
            if state["first"].get(cur) is None:
                state["first"][cur] = state["numbers"]
            for slot, first in state["first"].items():
                if valid >> slot & 1 and first is not None:
                    state["span"] = max(state["span"], state["numbers"] - first)
            state["numbers"] += 1
        owners = {}
        for g in e.held:
            owners.setdefault(g["turn"], set()).add(g["seq"])
        clashes.extend((e.cycle, n) for n, seqs in owners.items() if len(seqs) > 1)
    env.probe = probe
    env.arrival_pick = lambda rng: ((heavy if rng.random() < 0.5 else rng.randrange(1, NF)),
                                    rng.randrange(NC))
    env.arrival_rate = 0.8
    await settle(env, 4000)
    env.arrival_rate = 0.0
    await settle(env, 2000)
    dut._log.info("%d turn numbers taken, %d turns went on, a turn lasted over %d numbers",
                  state["numbers"], state["resumes"], state["span"])
    assert state["resumes"] > 0, "setup: no turn went on"
    assert state["span"] >= 16, f"setup: no turn lasted over 16 numbers ({state['span']})"
    assert not clashes, f"turn numbers held for two turns (cycle, number) {clashes[:4]}"
    assert not any(env.queues.values()), "frames left"


async def desc_zero_case(dut, delay):
    """Function 2 alone with one descriptor and two 64-byte frames of class 0. The turn's one
    grant takes the first frame with that descriptor and ends GRANT_DESC with 1,984 bytes left,
    so the descriptor count reaches zero and the credit is cleared. A descriptor returned DELAY
    cycles after that done makes the function eligible again, and its next grant is of a new
    decision with 2,048 bytes."""
    f = 2
    env = Env(dut, weights=[1] * NF, class_weights=[1] * NC, seed=81)
    await env.start()
    env.give_desc(f, 1)
    await settle(env, 50)
    state = {"done": None, "given": False}

    def probe(e):
        if state["done"] is None and e.done_log and e.done_log[-1][0] == e.cycle:
            _, g, _, reason, _ = e.done_log[-1]
            if g == f and reason == DESC:
                state["done"] = e.cycle
        if state["done"] is not None and not state["given"] and e.cycle >= state["done"] + delay:
            state["given"] = True
            e.give_desc(f, 1)
    env.probe = probe
    start = len(env.grants)
    env.push(f, 0, 64)
    env.push(f, 0, 64)
    await settle(env, 300)
    grants = [(c, credit, desc) for _, g, c, credit, desc, _ in env.grants[start:] if g == f]
    dut._log.info("delay %d: grants %s, dones %s", delay, grants,
                  [d for d in env.done_log if d[1] == f])
    assert state["done"] is not None, "setup: no GRANT_DESC done"
    assert grants[0] == (0, QUANTUM, 1), f"setup: first grant {grants[0]}"
    assert len(grants) >= 2, f"setup: grants {grants}"
    assert grants[1][1] == QUANTUM, (
        f"the grant after the descriptor count reached zero carries {grants[1][1]}; the Byte "
        f"credit rule clears the {QUANTUM - 64} bytes left, so it is of a new turn with {QUANTUM}")
    env.check_errors()


@cocotb.test()
async def desc_zero_then_return(dut):
    await desc_zero_case(dut, 0)


@cocotb.test()
async def desc_zero_then_late_return(dut):
    await desc_zero_case(dut, 1)


@cocotb.test()
async def arrival_in_emptied_queue(dut):
    """Function 2 alone with one 64-byte frame in each of weighted classes 0 and 1. Its turn
    of 2,048 bytes grants both, and they run empty in consecutive cycles. A 64-byte frame of
    class 0 arrives in the cycle in which the class 0 grant ends, so class 0 is not empty when
    the class 1 grant ends with 1,920 bytes left. Not all the function's queues have run empty,
    so by the Byte credit rule the credit is kept and the class 0 frame is granted on it."""
    f = 2
    env = Env(dut, weights=[1] * NF, class_weights=[1] * NC, seed=82)
    await env.start()
    env.give_desc(f, 1000)
    await settle(env, 50)
    state = {"pushed": None}

    def probe(e):
        if state["pushed"] is None and e.done_log and e.done_log[-1][0] == e.cycle:
            _, g, _, reason, _ = e.done_log[-1]
            if g == f and reason == EMPTY and e.queues[(f, 1)]:
                state["pushed"] = e.cycle
                e.push(f, 0, 64)
    env.probe = probe
    start = len(env.grants)
    env.push(f, 0, 64)
    env.push(f, 1, 64)
    await settle(env, 300)
    grants = [(c, credit) for _, g, c, credit, _, _ in env.grants[start:] if g == f]
    dones = [d for d in env.done_log if d[1] == f]
    dut._log.info("grants %s, dones %s, class 0 frame pushed in cycle %s", grants, dones,
                  state["pushed"])
    assert state["pushed"] is not None, "setup: the class 0 grant did not end first"
    assert grants[:2] == [(0, QUANTUM), (1, QUANTUM)], f"setup: grants {grants}"
    assert [(r, b) for _, _, _, r, b in dones[:2]] == [(EMPTY, 64), (EMPTY, 64)], (
        f"setup: dones {dones[:2]}")
    assert len(grants) == 3 and grants[2][0] == 0, f"setup: grants {grants}"
    assert grants[2][1] == QUANTUM - 128, (
        f"the class 0 grant carries {grants[2][1]}; class 0 was not empty when the turn's last "
        f"grant ended, so the {QUANTUM - 128} bytes left are kept")
    env.check_errors()


@cocotb.test()
async def arrival_in_emptied_queue_fairness(dut):
    """Functions 2 and 5 of weight 1. Function 5 is backlogged with 1,024-byte frames. Function
    2 holds one 64-byte frame in each of classes 0 and 1, and each of its queues gets a new
    frame in the cycle in which a grant runs it empty, so function 2 is never empty and each of
    its turns sends 128 bytes. Both are continuously backlogged, so |S_2 - S_5| stays within
    the fairness bound of 2 * (2,048 + 9,216)."""
    f_i, f_j = 2, 5
    env = Env(dut, weights=[1] * NF, class_weights=[1] * NC, seed=83)
    env.give_desc(f_i, 60000)
    env.give_desc(f_j, 60000)
    await env.start()
    env.track = {f_i}
    seen = set()

    def probe(e):
        for cycle, g, seq, reason, _ in e.done_log[-2:]:
            if cycle == e.cycle and g == f_i and reason == EMPTY and (cycle, seq) not in seen:
                seen.add((cycle, seq))
                for c in (0, 1):
                    if not e.queues[(f_i, c)]:
                        e.push(f_i, c, 64)
    env.probe = probe
    env.feed(f_j, 0, repeat([1024]))
    env.push(f_i, 0, 64)
    env.push(f_i, 1, 64)
    start = len(env.service)
    await settle(env, 20000)
    seq = env.service[start:]
    spread = pair_spread(seq, env.weights, f_i, f_j)
    bound = pair_bound(1, 1)
    s_i = sum(b for g, b in seq if g == f_i)
    s_j = sum(b for g, b in seq if g == f_j)
    dut._log.info("S_i %d, S_j %d, spread %s, bound %s, backlog of i %s", s_i, s_j,
                  float(spread), float(bound), env.backlog_log.get(f_i))
    assert len(env.backlog_log.get(f_i, [])) == 2, "setup: function 2 ran empty"
    assert spread <= bound, f"spread {float(spread)} above the bound {float(bound)}"
    env.check_errors()


@cocotb.test()
async def resume_stress(dut):
    """Eight functions with random weights on a slow host link receive 64- to 1,500-byte frames
    spread over their weighted classes at random, so queues run empty and refill around the
    ends of grants and closed turns go on from their credit. Descriptors are returned in small
    batches, PCIe credit comes back late, a weight commit and FLRs of one function fall in the
    traffic. The scheduler's assertions and the testbench checks must hold throughout."""
    rng = random.Random(91)
    funcs = [0, 1, 3, 4, 6, 8, 10, NF - 1]
    weights = [1] * NF
    for f in funcs:
        weights[f] = rng.choice([1, 2, 5, 17, 255])
    env = Env(dut, weights=weights, class_weights=[1, 2, 1, 3][:NC] + [1] * (NC - 4),
              seed=91)
    env.pcie_delay = 40
    env.pcie_grant = 200
    env.link_share = 0.7
    await env.start()
    sizes = [64, 64, 64, 256, 1500]

    def arrivals(e):
        if e.rng.random() < 0.12:
            f = e.rng.choice(funcs)
            if not e.flr >> f & 1:
                e.push(f, e.rng.randrange(NC), e.rng.choice(sizes))
        for f in funcs:
            if not e.flr >> f & 1 and e.desc[f] + e.desc_return[f] < 3 and e.rng.random() < 0.05:
                e.give_desc(f, e.rng.randint(1, 4))
    env.probe = arrivals
    for step in range(12):
        await settle(env, 2000)
        if step == 4:
            await env.commit([w if f not in funcs else rng.choice([1, 3, 200])
                              for f, w in enumerate(env.weights)])
        if step in (6, 9):
            victim = funcs[step % len(funcs)]
            env.set_flr(victim, True)
            await settle(env, 300)
            env.set_flr(victim, False)
    dut._log.info("%d grants, %d frames, %d withdraws", len(env.grants), len(env.service),
                  env.withdraws)
    env.check_errors()


@cocotb.test()
async def late_arrival_last_descriptor(dut):
    """The case of late_arrival_keeps_credit with one descriptor. Function 2 holds one 64-byte
    frame of class 0 and a turn of 2,048 bytes grants it. A 64-byte frame of class 1 arrives
    while the grant waits, and the grant then takes the class 0 frame with the function's only
    descriptor and runs the queue empty. The descriptor count has reached zero, so the credit
    is cleared and no grant is issued until a descriptor returns. The testbench returns one
    200 cycles later, and the class 1 grant that follows is of a new turn with 2,048 bytes."""
    f = 2
    env = Env(dut, weights=[1] * NF, class_weights=[1] * NC, seed=84)
    await env.start()
    env.give_desc(f, 1)
    await settle(env, 50)
    done = {"cycle": None}

    def first_done(e):
        if done["cycle"] is None and e.done_log and e.done_log[-1][1] == f:
            done["cycle"] = e.cycle
    hold_with_late_arrival(env, f, first_done)
    start = len(env.grants)
    env.push(f, 0, 64)
    await settle(env, 150)
    early = [(c, credit, desc) for cyc, g, c, credit, desc, _ in env.grants[start:] if g == f]
    dut._log.info("grants before the return %s, dones %s", early,
                  [d for d in env.done_log if d[1] == f])
    assert done["cycle"] is not None, "setup: the class 0 grant never ended"
    assert early[0] == (0, QUANTUM, 1), f"setup: first grant {early[0]}"
    assert len(early) == 1, f"grants {early[1:]} issued with the descriptor count at zero"
    env.give_desc(f, 1)
    await settle(env, 100)
    later = [(c, credit) for _, g, c, credit, _, _ in env.grants[start:] if g == f]
    assert later[1:] == [(1, QUANTUM)], (
        f"grants after the return {later[1:]}, the rule gives one class 1 grant of {QUANTUM}")
    env.check_errors()


@cocotb.test()
async def round_behind_grant_takes_last_descriptor(dut):
    """Function 0 alone with weighted classes of weight 1 and exactly 15 descriptors. A
    3,000-byte frame of class 0 leaves a credit of -952, and a turn of 1,096 bytes then takes six
    200-byte frames of class 1, leaving a credit of -104 with the class 1 deficit at 848 and the
    pointer on class 1. The next turn, of 1,944 bytes, grants class 1 capped at 848 and class 2
    (three 64-byte frames) behind it. Class 1 stops on its cap with frames left, and the class 2
    grant runs its queue empty with the last descriptor. The descriptor count is then zero, so
    no further grant may be issued, and the scheduler's a_grant_desc must hold."""
    f = 0
    env = Env(dut, weights=[1] * NF, class_weights=[1] * NC, seed=85)
    await env.start()
    env.give_desc(f, 15)
    await settle(env, 50)
    env.push(f, 0, 3000)
    await settle(env, 100)
    for _ in range(20):
        env.push(f, 1, 200)
    for _ in range(3):
        env.push(f, 2, 64)
    start = len(env.grants)
    await settle(env, 200)
    grants = [(c, credit, cap) for _, g, c, credit, _, cap in env.grants[start:] if g == f]
    dones = [(r, b) for _, g, _, r, b in env.done_log if g == f]
    dut._log.info("grants %s, dones %s, descriptors left %d", grants, dones, env.desc[f])
    assert env.desc[f] == 0, f"setup: {env.desc[f]} descriptors left"
    env.check_errors()


@cocotb.test()
async def class_commit_cycle(dut):
    """Function 0 alone, with two classes always backlogged and the strict bit moved from one
    to the other by a commit every few cycles. The class fields take effect from the cycle
    after cfg_commit, together with the function weights, so the first grant of a turn
    picked in the cycle of cfg_commit still follows the strict bit before the commit, and
    one picked in the cycle after follows the new one. The pick of a grant is the cycle
    before it is first offered."""
    low, high = 0, NC - 1
    strict_of = [high, low]  # strict class before the first commit, then after each
    env = Env(dut, seed=87)
    await env.start()
    rng = random.Random(8700)
    dut.class_strict.value = 1 << strict_of[0]
    env.give_desc(0, 60000)
    env.feed(0, low, repeat([64]))
    env.feed(0, high, repeat([64]))
    commits = []  # cycles with cfg_commit high
    firsts = []  # (pick cycle, class) of the grants that start a turn
    seen = {"valid": 0, "accepted": False, "grants": 0, "next": 200}

    def drive(e):
        valid = int(dut.grant_valid.value)
        fresh = valid and (not seen["valid"] or seen["accepted"])
        if fresh and not int(dut.grant_cont.value):
            firsts.append((e.cycle - 1, int(dut.grant_qid.value) % NC))
        seen["accepted"] = len(e.grants) > seen["grants"]
        seen["grants"] = len(e.grants)
        seen["valid"] = valid
        if e.cycle == seen["next"]:
            commits.append(e.cycle)
            dut.class_strict.value = 1 << strict_of[len(commits) % 2]
            e.strobe(dut.cfg_commit)
            seen["next"] = e.cycle + rng.randrange(3, 10)

    env.probe = drive
    await settle(env, 5000)
    env.probe = None
    at_commit = set(commits)
    hits = sum(1 for pick, _ in firsts if pick in at_commit)
    wrong = []
    for pick, tclass in firsts:
        if pick < commits[0]:
            continue
        before = sum(1 for t in commits if t < pick)
        want = strict_of[before % 2]
        if tclass != want:
            wrong.append((pick, tclass, want, pick in at_commit))
    dut._log.info("%d turns, %d commits, %d turns picked in a commit cycle", len(firsts),
                  len(commits), hits)
    assert hits >= 3, f"setup: only {hits} turns picked in the cycle of a commit"
    assert not wrong, f"(pick cycle, class, class wanted, in the commit cycle): {wrong[:8]}"
    env.check_errors()
