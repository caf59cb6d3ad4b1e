"""LOR and TOF binning tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_lor_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

PARTS = parts_of(MODULE, [
    [
        "test_tof_bin_edges",
        "test_drops_with_tof_ends",
        "test_plane_sum_below_zero",
        "test_module_base_beyond_n",
        "test_lor_binning_cases",
        "test_wide_sinogram_address",
        "test_span_ring_difference_tables",
    ],
], KNOWN_ISSUES)


class TestTopLor:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_lor(self, name):
        check(name, *run_one(name, MODULE, "lor"))
