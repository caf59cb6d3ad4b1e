"""Register, frame and interrupt tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_control_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

# Parts of about equal serial run time, the longest first
PARTS = parts_of(MODULE, [
    [
        "test_stress_seed_12",
        "test_config_write_meets_frame_done",
        "test_link_enable_locked_in_frame",
        "test_host_port_and_reset_cases",
        "test_clear_meets_event",
    ],
    [
        "test_arm_meets_list_mode_error",
        "test_arm_meets_stage_event",
        "test_arm_meets_frame_done",
        "test_register_range_walk",
        "test_table_access_rules",
    ],
    [
        "test_stress_seed_5",
        "test_stress_seed_4",
        "test_lock_and_interrupt_rules",
        "test_timebase_latch_and_tags",
        "test_register_access_rules",
        "test_swap_without_arm",
    ],
], KNOWN_ISSUES)


# One class per part, because pytest-xdist with --dist loadscope keeps a class on one worker
class TestTopControlPart1:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_control(self, name):
        check(name, *run_one(name, MODULE, "control"))


class TestTopControlPart2:
    @pytest.mark.parametrize("name", PARTS[1])
    def test_top_control(self, name):
        check(name, *run_one(name, MODULE, "control"))


class TestTopControlPart3:
    @pytest.mark.parametrize("name", PARTS[2])
    def test_top_control(self, name):
        check(name, *run_one(name, MODULE, "control"))
