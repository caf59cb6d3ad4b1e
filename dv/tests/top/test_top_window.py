"""Window engine tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_window_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

# Parts of about equal serial run time, the longest first. The frame past 2^47 LSB writes 1.1 million time tags
# over 2.3 million cycles, so it runs alone.
PARTS = parts_of(MODULE, [
    [
        "test_frame_past_half_range",
    ],
    [
        "test_group_depth_policies",
        "test_policies_sectors_and_delay",
        "test_window_edge",
        "test_sector_table_asymmetric",
        "test_sector_accept_lower_bits",
        "test_sector_rows_above_links",
    ],
    [
        "test_group_expansion_held_output",
        "test_delayed_edges_and_class_order",
        "test_delay_line_full",
        "test_e2e_point_and_line",
        "test_frame_edges_and_open_windows",
    ],
], KNOWN_ISSUES)


# One class per part, because pytest-xdist with --dist loadscope keeps a class on one worker
class TestTopWindowPart1:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_window(self, name):
        check(name, *run_one(name, MODULE, "window"))


class TestTopWindowPart2:
    @pytest.mark.parametrize("name", PARTS[1])
    def test_top_window(self, name):
        check(name, *run_one(name, MODULE, "window"))


class TestTopWindowPart3:
    @pytest.mark.parametrize("name", PARTS[2])
    def test_top_window(self, name):
        check(name, *run_one(name, MODULE, "window"))
