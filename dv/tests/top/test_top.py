"""Top-level tests of bx_top at 4 links"""

import os
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
# the cocotb runner hands sys.path to the simulator as its PYTHONPATH
for path in (ROOT / "dv" / "common", ROOT / "dv", HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import runner  # noqa: E402

BUILD_NAME = "top"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

# Three simulator invocations of one build, balanced by run time so they can go side by side
PARTS = [
    [
        "test_register_access_rules",
        "test_r4_arm_after_reset",
        "test_identical_stamps",
        "test_ring_fills_mid_frame",
        "test_r7_bank_swap_in_flight",
        "test_r8_dead_link_rated_load",
    ],
    [
        "test_e2e_point_and_line",
        "test_epoch_rollover_in_window",
        "test_window_edge",
        "test_link_silent_frame",
        "test_link_errors_under_traffic",
        "test_reset_mid_traffic",
        "test_rated_load",
    ],
    [
        "test_back_to_back_bin",
        "test_r2_two_frames_same_base",
        "test_r10_memory_stall_no_deadlock",
        "test_r4_per_crystal_dump",
        "test_gate_tags",
        "test_table_swap_refused_while_pending",
        "test_axi_error_responses",
    ],
]
TESTS = [name for part in PARTS for name in part]
PART_OF = {name: index for index, part in enumerate(PARTS) for name in part}

# Outcomes of the parts this worker has run
outcomes = {}


def run_part(index):
    """Run one part in its own folder of the shared build and return the outcome of each test in it."""
    if index in outcomes:
        return outcomes[index]
    names = PARTS[index]
    chosen = os.environ.get("BX_TOP_TESTS")
    if chosen:
        names = [name for name in names if name in chosen.split(",")]
    outcome, error = runner.run_top(BUILD_NAME, "top_tests", HERE, names, runner.BUILD / BUILD_NAME / f"part{index + 1}",
                                    f"top part {index + 1}", build_jobs="0")
    outcomes[index] = (outcome, error)
    return outcomes[index]


def params(index):
    """The tests of one part, with the known issues marked."""
    return [pytest.param(name, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[name]))
            if name in KNOWN_ISSUES else name for name in PARTS[index]]


def check(index, name):
    outcome, error = run_part(index)
    assert name in outcome, f"{name} did not run ({error})"
    assert outcome[name] is None, f"{name} failed: {outcome[name]}"


# One class per part, because pytest-xdist with --dist loadscope keeps a class on one worker
class TestTopPart1:
    @pytest.mark.parametrize("name", params(0))
    def test_top(self, name):
        check(0, name)


class TestTopPart2:
    @pytest.mark.parametrize("name", params(1))
    def test_top(self, name):
        check(1, name)


class TestTopPart3:
    @pytest.mark.parametrize("name", params(2))
    def test_top(self, name):
        check(2, name)
