"""Histogram cache and master tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_hist_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

PARTS = parts_of(MODULE, [
    [
        "test_two_frames_same_histogram_base",
        "test_memory_stall_no_deadlock",
        "test_stray_histogram_read_data",
        "test_addresses_above_4gib",
        "test_back_to_back_bin",
        "test_stray_write_responses",
        "test_axi_error_responses",
        "test_saturation_while_merging",
    ],
], KNOWN_ISSUES)


class TestTopHist:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_hist(self, name):
        check(name, *run_one(name, MODULE, "hist"))
