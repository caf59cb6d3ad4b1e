"""Pytest entry for the delayed coincidence engine testbench."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from runner import BUILD, ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent

SOURCES = [
    ROOT / "rtl" / "bx_pkg.sv",
    ROOT / "rtl" / "common" / "bx_fifo.sv",
    ROOT / "rtl" / "common" / "bx_reg_slice.sv",
    ROOT / "rtl" / "common" / "bx_ram_sp.sv",
    ROOT / "rtl" / "bx_window.sv",
    ROOT / "rtl" / "bx_row_compare.sv",
    ROOT / "rtl" / "bx_expander.sv",
    ROOT / "rtl" / "bx_engine_tail.sv",
    ROOT / "rtl" / "bx_delay_line.sv",
    ROOT / "rtl" / "bx_delay.sv",
    HERE / "tb_delay.sv",
]

DEFAULT_TESTS = [
    "test_random_take_all",
    "test_random_discard",
    "test_random_highest",
    "test_dense_traffic",
    "test_delay_range",
    "test_time_wrap",
    "test_window_edge",
    "test_buffer_overflow",
    "test_frames",
    "test_backpressure_stall",
    "test_reset_mid_traffic",
    "test_counter_clear",
    "test_statistics",
    "test_rated_rate",
    "test_floor_tracking",
    "test_frame_after_half_range_pause",
    "test_frame_past_half_range",
    "test_partners_retire_after_floor_steps",
    "test_lone_singles_after_floor_steps",
    "test_singles_held_after_floor_steps",
]

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

SHORT_LINE_TESTS = [
    "test_delay_line_full",
    "test_line_full_output_held",
    "test_line_decided_copies_held",
    "test_line_floor_passes_all",
    "test_window_edge",
    "test_buffer_overflow",
    "test_copies_through_floor_steps",
    "test_dropped_partners_retire_after_floor_steps",
]

SMALL_WINDOW_TESTS = [
    "test_random_take_all",
    "test_random_highest",
    "test_dense_traffic",
    "test_buffer_overflow",
    "test_backpressure_stall",
    "test_window_edge",
    "test_partners_retire_after_floor_steps",
    "test_lone_singles_after_floor_steps",
    "test_singles_held_after_floor_steps",
]

SHALLOW_TESTS = [
    "test_buffer_overflow",
    "test_copies_through_floor_steps",
    "test_partners_retire_after_floor_steps",
    "test_lone_singles_after_floor_steps",
    "test_singles_held_after_floor_steps",
    "test_dropped_partners_retire_after_floor_steps",
]


def test_delay():
    """Default build: window depth 32 and a 1,024-entry delay line."""
    run("delay/default", "tb_delay", SOURCES, "delay_tests", HERE,
        parameters={"WINDOW_DEPTH": 32, "DELAY_DEPTH": 1024}, testcase=DEFAULT_TESTS)


@pytest.mark.parametrize("testcase", [
    pytest.param(n, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[n])) if n in KNOWN_ISSUES else n
    for n in SHORT_LINE_TESTS])
def test_delay_short_line(testcase):
    """A 64-entry delay line, which bursts fill, each test in its own results folder."""
    folder = BUILD / "delay" / f"line64-{testcase}"
    folder.mkdir(parents=True, exist_ok=True)
    run("delay/line64", "tb_delay", SOURCES, "delay_tests", HERE,
        parameters={"WINDOW_DEPTH": 32, "DELAY_DEPTH": 64}, testcase=[testcase], test_dir=folder)


def test_delay_small_window():
    """A window depth of 5, which is not a power of two and overflows often."""
    run("delay/depth5", "tb_delay", SOURCES, "delay_tests", HERE,
        parameters={"WINDOW_DEPTH": 5, "DELAY_DEPTH": 1024}, testcase=SMALL_WINDOW_TESTS)


@pytest.mark.parametrize("testcase", [
    pytest.param(n, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[n])) if n in KNOWN_ISSUES else n
    for n in ["test_steps_take_all", "test_steps_discard", "test_steps_highest", "test_steps_overflow",
              "test_half_step_narrow_window", "test_half_step_wide_window"]])
@pytest.mark.parametrize("depth", [32, 4])
def test_delay_steps(depth, testcase):
    """Floor steps with the output held, at the default and the smallest window depth, each in its own folder."""
    folder = BUILD / "delay" / f"depth{depth}-{testcase}"
    folder.mkdir(parents=True, exist_ok=True)
    run(f"delay/depth{depth}", "tb_delay", SOURCES, "steps_tests", HERE,
        parameters={"WINDOW_DEPTH": depth, "DELAY_DEPTH": 1024}, testcase=[testcase], test_dir=folder)


def test_delay_shallow():
    """The shallow build's window depth of 4 and 128-entry delay line, through the floor steps."""
    run("delay/shallow", "tb_delay", SOURCES, "delay_tests", HERE,
        parameters={"WINDOW_DEPTH": 4, "DELAY_DEPTH": 128}, testcase=SHALLOW_TESTS)
