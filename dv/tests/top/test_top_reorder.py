"""Reorder tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_reorder_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

PARTS = parts_of(MODULE, [
    [
        "test_reorder_overflow_order",
        "test_late_behind_new_threshold",
        "test_late_singles_and_reorder_overflow",
    ],
], KNOWN_ISSUES)


class TestTopReorder:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_reorder(self, name):
        check(name, *run_one(name, MODULE, "reorder"))
