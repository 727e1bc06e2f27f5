"""Statistics unit tests on the large and small builds."""

from pathlib import Path
import sys

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import BUILD, rtl, run  # noqa: E402


@pytest.mark.parametrize("build", ["large", "small"])
def test_stats(build):
    sources = rtl("hum_pkg.sv", "hum_ram_1r1w.sv", "hum_stats_pkg.sv", "hum_stats_rmw.sv",
                  "hum_stats_pause.sv", "hum_stats.sv")
    toplevel = "hum_stats"
    if build == "small":
        sources.append(HERE / "hum_stats_small.sv")
        toplevel = "hum_stats_small"
    run(
        name=f"stats/stats_{build}",
        toplevel=toplevel,
        sources=sources,
        test_module="tb_stats",
        test_dir=BUILD / "stats" / f"stats_{build}",
        extra_env={"HUM_BUILD": build},
    )
