"""pytest entry for the bx_lmode tests."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from runner import ROOT, run  # noqa: E402

TESTS = [
    "test_records_and_tags",
    "test_sustained_rate",
    "test_idle_completion",
    "test_ring_full_mid_frame",
    "test_close_with_full_ring",
    "test_error_responses",
    "test_stray_write_response",
    "test_stray_read_data",
    "test_reset_mid_traffic",
    "test_two_frames_new_ring",
    "test_dump_beside_records",
    "test_gate_edge_burst",
    "test_gate_edge_burst_ring_full",
    "test_gate_drops_across_arm",
    "test_gate_drops_across_stop",
    "test_gate_drops_between_frames",
    "test_gate_edges_queued_at_open",
    "test_clear_cut",
    "test_consumer_wrap",
    "test_descriptor_ignored_bits",
    "test_tags_back_to_back",
    "test_last_tag_near_full_range",
    "test_write_stall_small_buffers",
    "test_write_stall_idle_page_ends",
    "test_gate_edge_before_far_start",
    "test_gate_edge_after_early_open",
    "test_gate_edge_at_tag_time",
    "test_gate_edges_between_frames_free",
    "test_gate_edges_after_long_hold",
    "test_gate_edges_queued_across_near_wrap",
]

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

SOURCES = [
    ROOT / "rtl" / "bx_pkg.sv",
    ROOT / "rtl" / "bx_lmode_pkg.sv",
    ROOT / "rtl" / "common" / "bx_fifo.sv",
    ROOT / "rtl" / "common" / "bx_ram_1r1w.sv",
    ROOT / "rtl" / "common" / "bx_fifo_ram.sv",
    ROOT / "rtl" / "common" / "bx_reg_slice.sv",
    ROOT / "rtl" / "common" / "bx_time_era.sv",
    ROOT / "rtl" / "bx_lmode_format.sv",
    ROOT / "rtl" / "bx_lmode_place.sv",
    ROOT / "rtl" / "bx_lmode_fetch.sv",
    ROOT / "rtl" / "bx_lmode_write.sv",
    ROOT / "rtl" / "bx_lmode.sv",
    Path(__file__).parent / "tb_lmode.sv",
]


@pytest.mark.parametrize("testcase", [
    pytest.param(n, marks=pytest.mark.xfail(strict=False, reason=KNOWN_ISSUES[n])) if n in KNOWN_ISSUES else n
    for n in TESTS])
def test_lmode(testcase):
    run("lmode", "tb_lmode", SOURCES, "lmode_tests", Path(__file__).parent, testcase=testcase)
