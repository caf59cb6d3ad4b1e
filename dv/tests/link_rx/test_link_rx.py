"""Link receiver testbench entry."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [ROOT / "rtl" / name for name in (
    "bx_pkg.sv", "bx_link_rx_pkg.sv", "common/bx_time_era.sv", "common/bx_reg_slice.sv", "common/bx_ram_1r1w.sv", "bx_crc32.sv",
    "bx_link_rx_frame.sv", "bx_link_rx_buffer.sv", "bx_link_rx_time.sv", "bx_link_rx_watchdog.sv",
    "bx_link_rx_counters.sv", "bx_link_rx.sv")] + [HERE / "tb_link_rx.sv"]

TESTS = [
    "test_random_traffic",
    "test_error_cases",
    "test_epoch_rollover_in_window",
    "test_reset_timebase_above_2_47",
    "test_silent_link_watchdog_resume",
    "test_tready_full_backpressure",
    "test_reset_mid_traffic",
    "test_back_to_back_full_packets",
    "test_disable_mid_packet",
    "test_disable_with_source_running",
    "test_limit_edges_and_ignored_bits",
    "test_sequence_steps",
    "test_enable_while_skipping",
    "test_disable_after_trailer",
    "test_time_check_cycles",
    "test_synthetic_heartbeat_meets_item",
    "test_epoch_late_in_epoch",
    "test_epoch_after_reference",
    "test_epoch_before_reference",
    "test_epoch_repeated",
    "test_epoch_between_heartbeats",
    "test_epoch_while_stalled",
    "test_step_past_half_range",
    "test_step_past_half_range_epoch",
    "test_lag_edges_either_way",
    "test_hold_across_whole_era",
    "test_hold_across_whole_era_and_more",
    "test_quiet_whole_era_steps",
    "test_eras_across_wrap",
    "test_synthetic_heartbeat_eras_across_wrap",
    "test_epoch_across_wrap",
    "test_epoch_walk_whole_era",
    "test_held_output_waits_on_a_full_buffer",
]

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}


def marked(name):
    if name in KNOWN_ISSUES:
        return pytest.param(name, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[name]))
    return name


@pytest.mark.parametrize("testcase", [marked(name) for name in TESTS])
def test_link_rx(testcase):
    run("link_rx", "tb_link_rx", SOURCES, "link_rx_tests", HERE, testcase=testcase, seed=1)
