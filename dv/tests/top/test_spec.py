"""Specification tests of bx_top at 4 links"""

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

BUILD_NAME = "spec"

TESTS = (
    "test_link_format_cases",
    "test_delayed_edges_and_class_order",
    "test_addresses_above_4gib",
    "test_descriptor_ownership",
    "test_config_write_meets_frame_done",
    "test_timebase_latch_and_tags",
    "test_host_port_and_reset_cases",
    "test_reorder_overflow_order",
)

# Keep the C++ compile to two jobs, because the machine is shared
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}


def run_one(name):
    """Build once, run one test in its own simulator invocation and folder, and return its outcome."""
    return runner.run_top(BUILD_NAME, "spec_tests", HERE, name, runner.BUILD / BUILD_NAME / name, "spec")


@pytest.mark.parametrize("name", [
    pytest.param(n, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[n])) if n in KNOWN_ISSUES else n
    for n in TESTS])
def test_spec(name):
    outcome, error = run_one(name)
    assert name in outcome, f"{name} did not run ({error})"
    assert outcome[name] is None, f"{name} failed: {outcome[name]}"
