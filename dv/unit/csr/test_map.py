"""Register map sweep of the register block with the statistics window, both builds."""

from pathlib import Path
import sys

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import BUILD, rtl, run  # noqa: E402


@pytest.mark.parametrize("build", ["large", "small"])
def test_map(build):
    sources = rtl("hum_pkg.sv", "hum_ram_1r1w.sv", "hum_stats_pkg.sv", "hum_stats_rmw.sv",
                  "hum_stats_pause.sv", "hum_stats.sv", "hum_csr_pkg.sv", "hum_csr_decode.sv", "hum_csr_shadow.sv",
                  "hum_csr_events.sv", "hum_csr_flr.sv", "hum_csr.sv") + [HERE / "hum_map_tb.sv"]
    run(
        name=f"spec/map_{build}",
        toplevel="hum_map_tb",
        sources=sources,
        test_module="tb_map",
        test_dir=BUILD / "spec" / f"map_{build}",
        extra_args=[f"-GSMALL={int(build == 'small')}"],
        extra_env={"HUM_BUILD": build},
    )
