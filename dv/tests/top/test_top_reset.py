"""Reset tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_reset_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

# Parts of about equal serial run time, the longest first
PARTS = parts_of(MODULE, [
    [
        "test_stress_reset_in_close_seed_23",
        "test_reset_alone_first_access",
        "test_reset_loads_reference",
        "test_reset_load_cycle",
    ],
    [
        "test_reset_pulse_and_release",
        "test_reset_during_dump",
        "test_reset_mid_traffic",
        "test_arm_after_reset",
    ],
], KNOWN_ISSUES)


# One class per part, because pytest-xdist with --dist loadscope keeps a class on one worker
class TestTopResetPart1:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_reset(self, name):
        check(name, *run_one(name, MODULE, "reset"))


class TestTopResetPart2:
    @pytest.mark.parametrize("name", PARTS[1])
    def test_top_reset(self, name):
        check(name, *run_one(name, MODULE, "reset"))
