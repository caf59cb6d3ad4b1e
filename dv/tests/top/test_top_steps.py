"""Time base step tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_steps_tests"

# Defect behind the known issues
PAST_BUFFER = ("a held link counts more TIME_ERRORS than the payload words of its full 64-word receive buffer give, "
               "one more on every link that takes only heartbeats (63 or 64 against 62 or 63) and four more on the "
               "busy link (230 against 226 at seed 233 and 240 against 236 at seed 239), so as many singles of the "
               "held frame are lost (MERGED 261 against 265 and 232 against 236). Receive checks and Time base "
               "sampling give no word past the receive buffer that waits for the hold to end before its time check")

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {
    "test_held_frame_across_wrap": PAST_BUFFER,
    "test_held_frame_across_wrap_sparse": PAST_BUFFER,
    "test_held_busy_lane_across_time_steps": f"{PAST_BUFFER}. The model also marks 8 singles of the busy link that "
                                             "waited before the steps as timing dependent",
    "test_held_busy_lane_across_wrap": PAST_BUFFER,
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
