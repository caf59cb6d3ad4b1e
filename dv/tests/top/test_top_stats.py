"""Statistics dump tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_stats_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {
    "test_lane_crosses_start_an_era_early": "bx_frame_gate measures elapsed time modulo 2^48, so it merges the "
                                            "single almost 2^48 LSB before the start inside the frame and closes the "
                                            "frame at a merge floor before the start, and the close-out then comes "
                                            "ahead of the frame's singles, which the dump does not count",
}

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
