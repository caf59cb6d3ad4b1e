"""Calibration and bank swap tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_calib_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

# Parts of about equal serial run time, the longest first
PARTS = parts_of(MODULE, [
    [
        "test_bank_swap_in_flight",
        "test_arm_while_swap_pending",
        "test_swap_lead_limit",
        "test_table_swap_refused_while_pending",
        "test_swap_after_late_check_expiry",
        "test_energy_window_edges",
    ],
    [
        "test_swap_racing_close",
        "test_calib_reserved_bits_and_arm_error",
        "test_swap_at_exact_start",
        "test_swap_arm_ends_late_check",
        "test_swap_completes_per_lane",
        "test_heartbeat_passes_calibration",
    ],
    [
        "test_swap_then_reenable",
        "test_late_check_after_half_range",
        "test_frame_after_half_range_pause",
        "test_late_check_expiry",
        "test_swap_with_disabled_link",
        "test_calibration_staging",
    ],
    [
        "test_bank_after_steps_while_pending",
        "test_bank_after_steps_past_2_48",
        "test_step_right_after_swap_arm",
    ],
], KNOWN_ISSUES)


# One class per part, because pytest-xdist with --dist loadscope keeps a class on one worker
class TestTopCalibPart1:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_calib(self, name):
        check(name, *run_one(name, MODULE, "calib"))


class TestTopCalibPart2:
    @pytest.mark.parametrize("name", PARTS[1])
    def test_top_calib(self, name):
        check(name, *run_one(name, MODULE, "calib"))


class TestTopCalibPart3:
    @pytest.mark.parametrize("name", PARTS[2])
    def test_top_calib(self, name):
        check(name, *run_one(name, MODULE, "calib"))


class TestTopCalibPart4:
    @pytest.mark.parametrize("name", PARTS[3])
    def test_top_calib(self, name):
        check(name, *run_one(name, MODULE, "calib"))
