"""Calibration testbench entry."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [ROOT / "rtl" / name for name in ("bx_pkg.sv", "common/bx_reg_slice.sv",
                                            "common/bx_ram_sp.sv", "common/bx_time_era.sv",
                                            "bx_calib.sv")]
SOURCES.append(HERE / "tb_calib.sv")

TESTS = [
    "test_random_calibration",
    "test_energy_window_edges",
    "test_bank_swap_in_flight",
    "test_swap_expiry",
    "test_swap_completed_before_time_base",
    "test_swap_far_ahead",
    "test_reset_mid_traffic",
    "test_swap_completed_after_expiry",
    "test_floor_at_bank_selection",
    "test_late_check_step_past_expiry",
    "test_bank_after_steps_while_pending",
    "test_bank_by_era_near_wrap",
    "test_swap_completion_floor_era",
    "test_late_check_across_eras",
    "test_calibrated_era_across_wrap",
    "test_step_past_swap_after_arm",
]

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}


@pytest.mark.parametrize("testcase", [
    pytest.param(name, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[name])) if name in KNOWN_ISSUES
    else name for name in TESTS])
def test_calib(testcase):
    run("calib", "tb_calib", SOURCES, "calib_tests", HERE, testcase=testcase, seed=1)
