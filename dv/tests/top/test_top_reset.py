"""Reset tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_reset_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

PARTS = parts_of(MODULE, [
    [
        "test_stress_reset_in_close_seed_23",
        "test_reset_during_dump",
        "test_reset_mid_traffic",
        "test_reset_alone_first_access",
        "test_arm_after_reset",
        "test_reset_loads_reference",
        "test_reset_load_cycle",
    ],
], KNOWN_ISSUES)


class TestTopReset:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_reset(self, name):
        check(name, *run_one(name, MODULE, "reset"))
