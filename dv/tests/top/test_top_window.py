"""Window engine tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_window_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

PARTS = parts_of(MODULE, [
    [
        "test_group_depth_policies",
        "test_delayed_edges_and_class_order",
        "test_policies_sectors_and_delay",
        "test_window_edge",
        "test_e2e_point_and_line",
        "test_sector_table_asymmetric",
        "test_sector_accept_lower_bits",
    ],
], KNOWN_ISSUES)


class TestTopWindow:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_window(self, name):
        check(name, *run_one(name, MODULE, "window"))
