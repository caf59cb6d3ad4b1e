"""Time base step tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_steps_tests"

# Defects behind the known issues
LANE_LAG = ("the lanes still hold their input once the time base lies about 3 * 2^46 LSB past their held items, so "
            "from step 13 of 17 the heartbeats of every link wait behind them and fail the time check (TIME_ERRORS 51 "
            "to 64 against 0 to 20 of the model, WATCHDOG 13 or 14 of 17 and LINK_STALLED 0xf after the steps), "
            "where Eras lets the steps add up without limit")
PAST_BUFFER = ("the busy link counts 7 to 9 more TIME_ERRORS than the 64 words of its full receive buffer give (230 "
               "against 223 at seed 233), so as many singles of the held frame are lost (MERGED 261 against 268), "
               "where Receive checks and Time base sampling give no word past the receive buffer that waits for the "
               "hold to end")

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {
    "test_held_frame_across_wrap": LANE_LAG,
    "test_held_frame_across_wrap_sparse": LANE_LAG,
    "test_held_busy_lane_across_time_steps": PAST_BUFFER,
    "test_held_busy_lane_across_wrap": f"{LANE_LAG}, and {PAST_BUFFER}",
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
