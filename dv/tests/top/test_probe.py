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

# Share the part helpers of the feature tests
from test_features import check, marked, split_parts  # noqa: E402

BUILD_NAME = "probe"

TESTS = (
    "test_reenable_before_arm",
    "test_reenable_random",
    "test_reenable_counters",
    "test_reenable_long_packets",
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


# Split TESTS into three parts of about equal serial run time
PART_STARTS = (
    "test_reenable_before_arm",
    "test_gate_drops_between_frames",
    "test_stress_seed_4",
)
PARTS = [marked(names, KNOWN_ISSUES) for names in split_parts(TESTS, PART_STARTS)]


# One class per part, because pytest-xdist with --dist loadscope keeps a class on one worker
class TestProbePart1:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_probe(self, name):
        check(name, *run_one(name))


class TestProbePart2:
    @pytest.mark.parametrize("name", PARTS[1])
    def test_probe(self, name):
        check(name, *run_one(name))


class TestProbePart3:
    @pytest.mark.parametrize("name", PARTS[2])
    def test_probe(self, name):
        check(name, *run_one(name))
