"""pytest entry for the bx_ctrl unit tests."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [
    ROOT / "rtl" / "bx_pkg.sv",
    ROOT / "rtl" / "common" / "bx_time_era.sv",
    ROOT / "rtl" / "bx_ctrl_regs.sv",
    ROOT / "rtl" / "bx_ctrl_tables.sv",
    ROOT / "rtl" / "bx_ctrl_frame.sv",
    ROOT / "rtl" / "bx_ctrl.sv",
    HERE / "tb_ctrl.sv",
]

TESTS = ["test_arm_at_frame_done", "test_clear_meets_event", "test_arm_lead", "test_arm_at_init_done",
         "test_swap_arm_at_swap_done", "test_lock_at_arm_and_frame_done", "test_calib_write_at_swap_done",
         "test_arm_margin", "test_arm_lead_after_enable", "test_swap_arm_far_ahead",
         "test_timebase_latch", "test_start_era"]


@pytest.mark.parametrize("testcase", TESTS)
def test_ctrl(testcase):
    run(build_name="ctrl/small", toplevel="tb_ctrl", sources=SOURCES, test_module="ctrl_tests", module_dir=HERE,
        testcase=testcase, build_args=("--build-jobs", "2"))
