"""Transmit port scheduler and token bucket tests on the small build and a shorter large run."""

from pathlib import Path
import sys

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import rtl, run  # noqa: E402

SOURCES = ["hum_pkg.sv", "hum_wfq_pkg.sv", "hum_ffs.sv", "hum_fifo.sv", "hum_ram_1r1w.sv",
           "hum_wfq_selector.sv", "hum_tx_start_bound.sv", "hum_tx_port_sched_div.sv",
           "hum_tx_port_sched_class.sv",
           "hum_tx_port_sched_search.sv", "hum_tx_port_sched_charge.sv",
           "hum_tx_port_sched_grant.sv", "hum_tx_port_sched.sv",
           "hum_tx_tokens.sv"]

GROUPS = {
    "sched": ["fairness_in_class", "finish_tag_order", "ets_classes", "pause_class", "weight_commit",
              "other_port_and_stop", "flr_clear", "flr_grant_end", "credit_hold_repick",
              "join_with_debt_classes"],
    "tags": ["commit_backlogged_functions", "commit_backlogged_classes", "refill_during_decision"],
    "tokens": ["token_buckets", "token_events", "token_fetch_spacing"],
    "rate": ["decision_rate"],
}


# Groups that fail on a listed known issue, by (build, group)
GROUP_KNOWN = {
    ("small", "rate"): "known issue: the port idles 10 cycles with frames queued in the second "
                       "half at 64-byte line rate over every queue, because each class has one "
                       "decision in flight, one per 14 cycles, so four classes make at most "
                       "0.286 decisions per cycle",
}


def group_params():
    out = []
    for build in ["small", "large"]:
        for group in GROUPS:
            reason = GROUP_KNOWN.get((build, group))
            marks = [pytest.mark.xfail(strict=True, raises=(AssertionError, SystemExit),
                                       reason=reason)] if reason else []
            out.append(pytest.param(build, group, marks=marks, id=f"{build}-{group}"))
    return out


@pytest.mark.parametrize("build, group", group_params())
def test_tx_port_sched(build, group):
    large = int(build == "large")
    run(
        name=f"sched/tx_port_sched_{build}/{group}",
        build_name=f"sched/tx_port_sched_{build}",
        toplevel="hum_txp_tb",
        sources=rtl(*SOURCES) + [HERE / "hum_txp_tb.sv"],
        test_module="tb_tx_port_sched",
        test_dir=HERE,
        testcase=GROUPS[group],
        extra_args=[f"-GLARGE={large}"],
        extra_env={"TXP_LARGE": str(large), "PYTHONPATH": str(HERE)},
    )


# A join beside a queue in byte-credit debt exceeds the pair bound at the function level
# while V takes the winner's start tag. Taking the finish tag instead broke the bound of
# tx_pfc and the large decision rate, so that change is not in the design. The class
# level meets the bound in the same case.
@pytest.mark.xfail(strict=True, raises=(AssertionError, SystemExit),
                   reason="known issue: a join beside a queue in debt exceeds the bound at the "
                          "function level, 13,183.9 bytes against 12,672")
def test_tx_port_sched_known():
    run(
        name="sched/tx_port_sched_small/known",
        build_name="sched/tx_port_sched_small",
        toplevel="hum_txp_tb",
        sources=rtl(*SOURCES) + [HERE / "hum_txp_tb.sv"],
        test_module="tb_tx_port_sched",
        test_dir=HERE,
        testcase=["join_with_debt_functions"],
        extra_args=["-GLARGE=0"],
        extra_env={"TXP_LARGE": "0", "PYTHONPATH": str(HERE)},
    )
