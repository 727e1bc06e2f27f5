"""Cover points of the test plan, sampled by the testbench."""

import os
import uuid
from pathlib import Path

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db, coverage_section

# The database of a simulation grows from test to test, so each export also replaces one
# file per simulation, which make coverage adds up without counting a hit twice.
PROCESS_FILE = (Path(__file__).resolve().parents[2] / "build" / "coverage" / "functional"
                / f"{os.getpid()}-{uuid.uuid4().hex[:8]}.yml")

POOLS = ["min", "shared", "headroom", "lossy_drop", "lossless_drop"]
SIZES = [(60, 64), (65, 128), (129, 129), (130, 1518), (1519, 9215), (9216, 9216)]
FAULTS = ["error", "long", "unterminated", "short", "length", "keep", "keep_last",
          "descriptor"]


def _size_bin(length):
    for low, high in SIZES:
        if low <= length <= high:
            return (low, high)
    return None


def _outcome(copy):
    if copy.admitted or copy.reason == "error":
        return copy.pool or "shared"
    return "lossless_drop" if copy.lossless and copy.reason != "disabled" else "lossy_drop"


_admission = coverage_section(
    CoverPoint("rx.admission.pool", xf=lambda cp, code: _outcome(cp), bins=POOLS),
    CoverPoint("rx.admission.alpha", xf=lambda cp, code: code, bins=list(range(10))),
    CoverCross("rx.admission.alpha_x_pool", items=["rx.admission.alpha", "rx.admission.pool"],
               ign_bins=[(None, "headroom"), (None, "lossless_drop")]),
    CoverPoint("rx.admission.ecn", xf=lambda cp, code: cp.ecn, bins=[True, False]),
)


@_admission
def sample_copy(cp, code):
    pass


@coverage_section(
    CoverPoint("rx.frame.size", xf=lambda length, copies: _size_bin(length), bins=SIZES),
    CoverPoint("rx.frame.copies", xf=lambda length, copies: min(copies, 9),
               bins=[0, 1, 2, 3, 4, 5, 6, 7, 8, 9]),
)
def sample_frame(length, copies):
    pass


@coverage_section(CoverPoint("rx.ingress.fault", xf=lambda kind: kind, bins=FAULTS))
def sample_fault(kind):
    pass


@coverage_section(
    CoverPoint("rx.host.delivered", xf=lambda host, backpressure: host, bins=[0, 1, 2, 3]),
    CoverPoint("rx.host.backpressure", xf=lambda host, backpressure: backpressure,
               bins=[True, False]),
)
def sample_delivery(host, backpressure):
    pass


def export(path):
    for target in (path, PROCESS_FILE):
        target.parent.mkdir(parents=True, exist_ok=True)
        coverage_db.export_to_yaml(filename=str(target))
