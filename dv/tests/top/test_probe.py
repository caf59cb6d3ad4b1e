"""Probe tests of bx_top at 4 links"""

import sys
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

BUILD_NAME = "probe"

TESTS = (
    "test_reenable_before_arm",
    "test_reenable_random",
    "test_gate_drops_across_close",
    "test_gate_drops_across_arm",
    "test_gate_drops_between_frames",
    "test_gate_floor_ahead_of_timebase",
    "test_swap_then_reenable",
    "test_stress_seed_5",
    "test_stress_seed_12",
    "test_stress_seed_4",
    "test_stress_small_ring_seed_19",
    "test_stress_reset_in_close_seed_23",
)

# Keep the C++ compile to two jobs, because the machine is shared
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}


def run_one(name):
    """Build once, run one test in its own simulator invocation and folder, and return its outcome."""
    return runner.run_top(BUILD_NAME, "probe_tests", HERE, name, runner.BUILD / BUILD_NAME / name, "probe")


@pytest.mark.parametrize("name", [
    pytest.param(n, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[n])) if n in KNOWN_ISSUES else n
    for n in TESTS])
def test_probe(name):
    outcome, error = run_one(name)
    assert name in outcome, f"{name} did not run ({error})"
    assert outcome[name] is None, f"{name} failed: {outcome[name]}"
