"""Register block unit tests on the large and small builds."""

from pathlib import Path
import sys

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

from sim import BUILD, rtl, run  # noqa: E402


@pytest.mark.parametrize("build", ["large", "small"])
def test_csr(build):
    sources = rtl("hum_pkg.sv", "hum_csr_pkg.sv", "hum_csr_decode.sv", "hum_csr_shadow.sv",
                  "hum_csr_events.sv", "hum_csr_flr.sv", "hum_csr.sv")
    toplevel = "hum_csr"
    if build == "small":
        sources.append(HERE / "hum_csr_small.sv")
        toplevel = "hum_csr_small"
    run(
        name=f"spec/csr_{build}",
        toplevel=toplevel,
        sources=sources,
        test_module="tb_csr",
        test_dir=BUILD / "spec" / f"csr_{build}",
        extra_env={"HUM_BUILD": build},
    )
