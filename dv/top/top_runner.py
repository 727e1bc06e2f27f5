"""Runner of the top-level test modules. Each test runs in its own simulation over the shared
build of its configuration, so that the tests spread over the pytest workers."""

import os
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv" / "common"))
sys.path.insert(0, str(HERE))

import cocotb_tools.runner as cocotb_runner  # noqa: E402
from sim import BUILD, run  # noqa: E402


class KnownIssue(AssertionError):
    """The test failed on the check that a listed known issue breaks, and on nothing else."""


def sources():
    """The RTL in the order of rtl/hum.f, then the harness."""
    files = []
    for line in (ROOT / "rtl" / "hum.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.endswith(".sv"):
            files.append(ROOT / line)
    if not files:
        raise RuntimeError("rtl/hum.f lists no source file")
    return files + [HERE / "hum_tb_top.sv"]


class TopSuite:
    """The tests of one cocotb module. KNOWN maps (build, test) to the known issue that
    makes the test fail; ONLY names an environment variable that narrows a run to some
    tests while debugging, and a test left out then fails instead of passing."""

    def __init__(self, module, known=None, only=None):
        self.module = module
        self.known = known or {}
        self.only = only
        self.found = {}

    def outcomes(self, build, testcase):
        """Outcome of each test by name, as (kind, message), from one simulation."""
        if (build, testcase) not in self.found:
            name = f"{self.module}/top_{build}/{testcase}"
            args = ["-GSMALL=1"] if build == "small" else []
            # the machine is shared, so the C++ build runs two jobs, as make is given them
            cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("HUM_SIM_JOBS", "2"))
            try:
                run(name, "hum_tb_top", sources(), self.module, HERE, testcase=[testcase],
                    seed=1, extra_args=args, extra_env={"HUM_BUILD": build},
                    build_name=f"top/{build}")
            except (AssertionError, SystemExit, RuntimeError):
                pass  # each test reports its own outcome below
            found = {}
            xml = BUILD / name / "results.xml"
            if xml.exists():
                for case in ET.parse(xml).getroot().iter("testcase"):
                    failure = case.find("failure")
                    if failure is None:
                        failure = case.find("error")
                    found[case.get("name")] = ("passed", "") if failure is None else (
                        failure.get("type") or "failed", failure.get("message") or "")
            self.found[(build, testcase)] = found
        return self.found[(build, testcase)]

    def check(self, build, testcase):
        only = os.environ.get(self.only) if self.only else None
        if only and testcase not in only.split(","):
            pytest.fail(f"{testcase} left out by {self.only}, so it did not run")
        outcome = self.outcomes(build, testcase).get(testcase)
        assert outcome is not None, f"{testcase} did not run in the {build} build"
        kind, message = outcome
        if kind.endswith("KnownIssue"):
            raise KnownIssue(message)
        assert kind == "passed", f"{testcase}: {kind}: {message}"

    def marked(self, build, names):
        """Tests of a known issue must fail on it, and their pass is reported as a failure."""
        return [pytest.param(name, marks=pytest.mark.xfail(
            strict=True, raises=KnownIssue, reason=self.known[(build, name)]))
            if (build, name) in self.known else name for name in names]
