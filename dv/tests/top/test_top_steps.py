"""Time base step tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_steps_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {
    "test_held_frame_across_time_steps": "FloorNotAheadOfNewest of bx_reorder fires at the eighth step of 2^44 LSB "
                                         "while singles of the frame wait behind the held histogram memory, and with "
                                         "assertions off frame done does not come after the memory answers again "
                                         "(STATUS stays ARMED and OPEN with MERGED 169 of 190)",
    "test_held_frame_across_time_steps_sparse": "FloorMonotonic of a merge tree node fires at the eighth step of "
                                                "2^44 LSB, and with assertions off the frame closes early with MERGED "
                                                "126 against 129 and two prompt pairs missing from list mode and the "
                                                "histogram, with loss totals of zero",
}

PARTS = parts_of(MODULE, [
    [
        "test_held_frame_across_time_steps",
        "test_held_frame_across_time_steps_sparse",
    ],
], KNOWN_ISSUES)


class TestTopSteps:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_steps(self, name):
        check(name, *run_one(name, MODULE, "steps"))
