"""Helpers of the tests of the rules revised after the closure review."""

import sys
from pathlib import Path

from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import fairness  # noqa: E402

from hum_env import TestFailure  # noqa: E402

ALPHA_MAX = 9
LOSSLESS = 3
XOFF_BIT = 1 << LOSSLESS  # port 0 of the harness's xoff_req
ENQUEUE_MARGIN = 64  # cycles from a frame's last beat until it is surely queued


class KnownIssue(AssertionError):
    """Raised only by the check that a listed known issue breaks."""


def expect(cond, text, kind=TestFailure):
    if not cond:
        raise kind(text)


async def cycles(tb, n):
    for _ in range(n):
        await RisingEdge(tb.dut.clk)


def link_sequence(tb, host, since=0):
    """Deliveries of one host link as (end cycle, func, bytes, fid)."""
    return [(cyc, f, n, fid) for cyc, h, f, _, n, fid, _ in tb.sb.delivered[since:] if h == host]


def taken_cycles(mac):
    return {fid: times[2] for fid, times in mac.accepted.items()}


def pair_check(tb, mac, seq, weights):
    """The bound for every pair of WEIGHTS over every window of SEQ in which both were surely
    backlogged. Returns the violations, the worst spread over bound and the deliveries
    checked per pair."""
    funcs = sorted(weights)
    flags = fairness.sure_backlog(seq, taken_cycles(mac), funcs, tb.b.egress_frames,
                                  ENQUEUE_MARGIN)
    return fairness.window_check(seq, flags, weights, funcs)


def report_pairs(bad):
    return "; ".join(f"functions {i},{j} spread {float(s):.1f} > {float(lim):.1f} from delivery "
                     f"{k}" for i, j, s, lim, k in bad[:4])


def spread_text(worst):
    return f"{float(worst):.3f} of the bound"


class XoffLog:
    """Intervals of xoff_req of one pair from the wire MAC's record of its edges."""

    def __init__(self, mac, port, tclass):
        self.mac = mac
        self.pair = (port, tclass)

    def episodes(self, since, until):
        """(rise, fall) of every interval of the pair that overlaps [SINCE, UNTIL). A fall
        of None means still high at UNTIL."""
        out = []
        rise = None
        level = 0
        for when, p, c, up in self.mac.xoff_edges:
            if (p, c) != self.pair:
                continue
            if when < since:
                level = up
                rise = when if up else None
                continue
            if when >= until:
                break
            if up and not level:
                rise = when
            elif not up and level:
                out.append((rise, when))
                rise = None
            level = up
        if level:
            out.append((rise, None))
        return out


async def flr_finish(tb, limit=200000):
    """End of an FLR test: every expected copy and frame arrived, no FLR left open, the model
    idle and the counters equal to the model's. The statistics window is left to the tests
    that check it."""
    await tb.drain(limit)
    await tb.tx_drain(limit)
    expect(not tb.flr_runs, f"FLRs of functions {sorted(tb.flr_runs)} never completed")
    tb.check()
    tb.check_model_idle()
    await tb.check_counters(stats=False)
