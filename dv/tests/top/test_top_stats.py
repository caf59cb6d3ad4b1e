"""Statistics dump tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_stats_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

PARTS = parts_of(MODULE, [
    [
        "test_per_crystal_dump",
        "test_counters_wrap",
        "test_dump_with_disabled_link",
        "test_dump_copies_and_timing",
        "test_dump_write_errors",
        "test_lane_crosses_start_an_era_early",
    ],
], KNOWN_ISSUES)


class TestTopStats:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_stats(self, name):
        check(name, *run_one(name, MODULE, "stats"))
