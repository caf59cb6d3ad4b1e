"""Time base step tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_timebase_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

# Parts of about equal serial run time
PARTS = parts_of(MODULE, [
    [
        "test_step_2_46_between_frames",
        "test_step_2_46_in_frame",
        "test_step_2_46_swap_pending",
        "test_step_2_46_gates",
        "test_step_2_47_less_2_21_between_frames",
        "test_step_2_47_less_2_21_in_frame",
    ],
    [
        "test_step_2_47_less_2_21_swap_pending",
        "test_step_2_47_less_2_21_gates",
        "test_step_2_47_less_500_between_frames",
        "test_step_2_47_less_500_in_frame",
        "test_step_2_47_less_500_swap_pending",
        "test_step_2_47_less_500_gates",
    ],
    [
        "test_step_2_47_plus_2_40_between_frames",
        "test_step_2_47_plus_2_40_in_frame",
        "test_step_2_47_plus_2_40_swap_pending",
        "test_step_2_47_plus_2_40_gates",
    ],
], KNOWN_ISSUES)


# One class per part, because pytest-xdist with --dist loadscope keeps a class on one worker
class TestTopTimebasePart1:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_timebase(self, name):
        check(name, *run_one(name, MODULE, "timebase"))


class TestTopTimebasePart2:
    @pytest.mark.parametrize("name", PARTS[1])
    def test_top_timebase(self, name):
        check(name, *run_one(name, MODULE, "timebase"))


class TestTopTimebasePart3:
    @pytest.mark.parametrize("name", PARTS[2])
    def test_top_timebase(self, name):
        check(name, *run_one(name, MODULE, "timebase"))
