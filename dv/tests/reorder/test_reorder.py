"""pytest entry for the bx_reorder testbench."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent

TESTS = [
    "test_random_disorder",
    "test_late_singles",
    "test_overflow",
    "test_reset_mid_traffic",
    "test_enable_reload",
    "test_disabled_floor_ahead",
    "test_saturated_backpressure",
    "test_disable_drops_offer",
    "test_late_behind_newest",
    "test_heartbeats_through_stall",
    "test_single_held_through_stall",
    "test_buffer_held_through_stall",
    "test_single_sorted_after_stall",
    "test_single_step_near_half_range",
    "test_input_held_at_lag_limit",
    "test_marker_held_through_steps",
    "test_floor_held_near_step_lag",
    "test_held_input_past_half_range",
    "test_held_input_past_full_range",
    "test_held_input_past_eras",
    "test_far_item_after_enable",
    "test_single_step_past_half_range",
    "test_full_range_step_held",
    "test_floor_era_across_wrap",
    "test_floor_era_disabled",
]

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}


@pytest.mark.parametrize("testcase", [
    pytest.param(n, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[n])) if n in KNOWN_ISSUES else n
    for n in TESTS])
def test_reorder(testcase):
    run(
        build_name="reorder",
        toplevel="tb_reorder",
        sources=[ROOT / "rtl" / "bx_pkg.sv", ROOT / "rtl" / "common" / "bx_time_era.sv", ROOT / "rtl" / "bx_reorder.sv",
                 HERE / "tb_reorder.sv"],
        test_module="reorder_tests",
        module_dir=HERE,
        testcase=testcase,
    )
