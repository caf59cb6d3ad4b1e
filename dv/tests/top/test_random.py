"""Constrained-random top-level tests of bx_top at 4 links"""

import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
# the cocotb runner hands sys.path to the simulator as its PYTHONPATH
for path in (ROOT / "dv" / "common", ROOT / "dv", HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb_tools.runner  # noqa: E402

import runner  # noqa: E402

BUILD_NAME = "random"

# Fixed before the first run; a seed that fails stays and is listed below
SEEDS = (3, 17, 29, 41, 58, 76)

# Keep the C++ compile to two jobs, because the machine is shared
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

# Known issues: seed -> the defect that makes it fail
KNOWN_ISSUES = {}


def cocotb_name(seed):
    return f"test_random_seed_{seed}"


def run_seed(seed):
    """Build once, run one seed in its own simulator invocation and folder, and return its outcome."""
    name = cocotb_name(seed)
    folder = runner.BUILD / BUILD_NAME / f"seed{seed}"
    folder.mkdir(parents=True, exist_ok=True)
    for stale in folder.glob("*.result.xml"):
        stale.unlink()
    xml_path = None
    error = None
    started = time.monotonic()
    print(f"random: running {name}", flush=True)
    try:
        xml_path = runner.run(BUILD_NAME, "tb_top", runner.read_filelist("bx_top.f") + [HERE / "tb_top.sv"],
                              "random_tests", HERE, testcase=name, build_args=("--build-jobs", "2", "--timing"),
                              check=False, test_dir=folder)
    except (AssertionError, RuntimeError, SystemExit) as exc:
        # cocotb leaves by sys.exit on a failed test, and the results file still tells which one
        error = exc
        xml_path = next(folder.glob("*.result.xml"), None)
    print(f"random: {name} build and run took {time.monotonic() - started:.0f} s", flush=True)
    outcome = {}
    if xml_path is not None and Path(xml_path).exists():
        for case in ET.parse(xml_path).getroot().iter("testcase"):
            failure = case.find("failure")
            if failure is None:
                failure = case.find("error")
            outcome[case.get("name")] = None if failure is None else (failure.get("message") or "failed")
    return outcome, error


@pytest.mark.parametrize("seed", [
    pytest.param(s, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[s])) if s in KNOWN_ISSUES else s
    for s in SEEDS])
def test_random(seed):
    outcome, error = run_seed(seed)
    name = cocotb_name(seed)
    assert name in outcome, f"{name} did not run ({error})"
    assert outcome[name] is None, f"{name} failed: {outcome[name]}"
