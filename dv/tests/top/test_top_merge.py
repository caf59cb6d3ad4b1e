"""Merge and frame gate tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_merge_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

# Parts of about equal serial run time, the longest first
PARTS = parts_of(MODULE, [
    [
        "test_reenable_before_arm",
        "test_gate_floor_ahead_of_timebase",
        "test_between_frames_and_silent_frame",
        "test_frame_with_no_link",
        "test_quiet_lane_across_time_steps",
        "test_held_lanes_across_time_steps",
    ],
    [
        "test_reenable_random",
        "test_arm_lead_after_enable",
        "test_identical_stamps",
        "test_merge_waits_on_floor_at_equal_time",
        "test_quiet_lanes_across_time_steps",
        "test_arm_behind_near_wrap_step",
    ],
], KNOWN_ISSUES)


# One class per part, because pytest-xdist with --dist loadscope keeps a class on one worker
class TestTopMergePart1:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_merge(self, name):
        check(name, *run_one(name, MODULE, "merge"))


class TestTopMergePart2:
    @pytest.mark.parametrize("name", PARTS[1])
    def test_top_merge(self, name):
        check(name, *run_one(name, MODULE, "merge"))
