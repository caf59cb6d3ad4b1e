"""Histogram cache and master tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_hist_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

# Parts of about equal serial run time, the longest first
PARTS = parts_of(MODULE, [
    [
        "test_memory_stall_no_deadlock",
        "test_stray_histogram_read_data",
        "test_addresses_above_4gib",
        "test_read_beat_before_arready",
        "test_stray_write_responses",
        "test_read_waits_for_write_back",
        "test_saturation_while_merging",
    ],
    [
        "test_two_frames_same_histogram_base",
        "test_error_responses_use_data",
        "test_back_to_back_bin",
        "test_done_waits_for_write_responses",
        "test_axi_error_responses",
        "test_mshr_limit_and_merges",
        "test_write_response_before_write_data",
    ],
], KNOWN_ISSUES)


# One class per part, because pytest-xdist with --dist loadscope keeps a class on one worker
class TestTopHistPart1:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_hist(self, name):
        check(name, *run_one(name, MODULE, "hist"))


class TestTopHistPart2:
    @pytest.mark.parametrize("name", PARTS[1])
    def test_top_hist(self, name):
        check(name, *run_one(name, MODULE, "hist"))
