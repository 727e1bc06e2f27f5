"""Unit tests of the queue manager."""

from pathlib import Path
import sys

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import BUILD, ROOT, rtl, run  # noqa: E402

SOURCES = ["hum_pkg.sv", "hum_ram_1rw.sv", "hum_ram_1r1w.sv", "hum_ffs.sv", "hum_rr_arb.sv",
           "hum_fifo.sv", "hum_qm_pd_store.sv", "hum_qm_free_list.sv", "hum_qm_tables.sv",
           "hum_qm_grant_search.sv", "hum_qm_grant_engine.sv", "hum_queue_mgr.sv"]

DIRECTED = ["test_random_traffic", "test_same_cycle_enqueue", "test_grant_ends",
            "test_pcie_wait", "test_slot_credits", "test_flush", "test_pd_exhaustion",
            "test_pcie_wide_credit", "test_nonempty_at_rest", "test_withdraw",
            "test_withdraw_at_commit", "test_withdraw_whole_turn", "test_pause", "test_func_stop", "test_dead_grants",
            "test_capped_grants", "test_random_caps",
            "test_random_stops", "test_held_grant_flush", "test_flush_yield",
            "test_flush_waiting_grant"]

# name: (queues, free PDs, outputs, egress slots, classes, tests)
BUILDS = {
    "small": (32, 96, 4, 8, 4, DIRECTED),
    "mid": (136, 4096, 4, 8, 4, ["test_turn_rate", "test_full_rate", "test_random_traffic",
                                 "test_many_queue_rate", "test_deep_queue_turns",
                                 "test_one_frame_grants"]),
    "rx_large": (2080, 32768, 4, 16, 8, ["test_full_rate", "test_random_traffic"]),
    # TX: one output per port, PCIe credit tied to its maximum
    "tx_small": (136, 2048, 1, 16, 4, ["test_tx_ports", "test_turn_rate", "test_pause"]),
    "tx_large": (2080, 8192, 2, 16, 8, ["test_tx_ports", "test_random_traffic"]),
}


# Listed known issue: with eight classes, short turns and many grants that send
# nothing, one output takes 0.71 frames per cycle against 0.8267. The offered grant is
# refused while eight grants that have not ended are held.
KNOWN = {
    "rx_large_turn": (2080, 32768, 4, 16, 8, ["test_turn_rate"]),
}


@pytest.mark.parametrize("build", list(BUILDS))
def test_queue_mgr(build):
    bench(build, *BUILDS[build])


@pytest.mark.xfail(strict=True, raises=(AssertionError, SystemExit),
                   reason="known issue: eight-class turn rate below 0.8267 frames per cycle")
@pytest.mark.parametrize("build", list(KNOWN))
def test_queue_mgr_known(build):
    bench(build, *KNOWN[build])


def bench(build, queues, free_pds, outputs, egress, classes, tests, grants=8):
    name = f"qm/{build}"
    run(
        name=name,
        build_name="qm/" + "_".join(str(n) for n in (queues, free_pds, outputs, egress, classes,
                                                     grants)),
        toplevel="hum_qm_tb",
        sources=rtl(*SOURCES) + [ROOT / "formal" / "hum_qm_check.sv", HERE / "hum_qm_tb.sv"],
        test_module="tb_queue_mgr",
        testcase=tests,
        test_dir=HERE,
        extra_args=[f"-GQUEUES={queues}", f"-GFREE_PDS={free_pds}", f"-GOUTPUTS={outputs}",
                    f"-GEGRESS={egress}", f"-GCLASSES={classes}", f"-GGRANTS={grants}"],
        extra_env={"HUM_QM_QUEUES": str(queues), "HUM_QM_FREE_PDS": str(free_pds),
                   "HUM_QM_OUTPUTS": str(outputs), "HUM_QM_EGRESS": str(egress),
                   "HUM_QM_CLASSES": str(classes), "HUM_QM_TX": str(int(build.startswith("tx"))),
                   "HUM_QM_GRANTS": str(grants)},
    )
