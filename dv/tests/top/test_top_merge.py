"""Merge and frame gate tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_merge_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

PARTS = parts_of(MODULE, [
    [
        "test_arm_lead_after_enable",
        "test_gate_floor_ahead_of_timebase",
        "test_frame_with_no_link",
        "test_identical_stamps",
        "test_reenable_before_arm",
        "test_reenable_random",
        "test_between_frames_and_silent_frame",
    ],
], KNOWN_ISSUES)


class TestTopMerge:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_merge(self, name):
        check(name, *run_one(name, MODULE, "merge"))
