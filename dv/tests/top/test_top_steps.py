"""Time base step tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_steps_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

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
