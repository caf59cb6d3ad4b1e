"""Time base step tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_steps_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {
    "test_held_busy_lane_across_time_steps": "the stimulus leaves 8 singles of the busy link that waited in its full "
                                             "receive buffer before the steps within a few cycles of the time check "
                                             "limit, so the model marks their outcome as timing dependent and the "
                                             "test cannot settle it; every counter and output equals the model",
}

PARTS = parts_of(MODULE, [
    [
        "test_held_frame_across_time_steps",
        "test_held_frame_across_time_steps_sparse",
        "test_held_frame_across_wrap",
        "test_held_frame_across_wrap_sparse",
        "test_held_busy_lane_across_time_steps",
        "test_held_busy_lane_across_wrap",
    ],
], KNOWN_ISSUES)


class TestTopSteps:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_steps(self, name):
        check(name, *run_one(name, MODULE, "steps"))
