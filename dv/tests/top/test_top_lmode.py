"""List mode and host ring tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_lmode_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

# Parts of about equal serial run time, the longest first
PARTS = parts_of(MODULE, [
    [
        "test_stress_small_ring_seed_19",
        "test_ring_fills_mid_frame",
        "test_gate_edges_between_frames",
        "test_descriptor_ignored_bits",
        "test_descriptor_index_wrap",
        "test_gate_edges_dropped_outside_frame",
    ],
    [
        "test_loss_totals_saturate",
        "test_small_buffers_write_stall",
        "test_idle_timeout_meets_record",
        "test_zero_length_descriptor",
        "test_time_tag_lost_on_full_ring",
        "test_descriptor_read_errors",
        "test_tags_frame_without_links",
        "test_gate_drops_across_arm",
        "test_descriptor_wait_after_arm",
    ],
    [
        "test_time_tags",
        "test_gate_tags",
        "test_list_mode_read_ids_and_stray_data",
        "test_gate_drops_between_frames",
        "test_close_held_for_free_buffer",
        "test_idle_completion",
        "test_gate_edge_after_early_open",
        "test_loss_record_waits_for_room",
    ],
    [
        "test_ring_moved_between_frames",
        "test_full_ring_idle_timeout",
        "test_descriptor_ownership",
        "test_gate_drops_across_close",
        "test_loss_counts_wrap",
        "test_gate_edge_fifo_full",
        "test_gate_edge_before_far_start",
        "test_descriptor_wait_after_return",
        "test_gate_edges_before_arm_across_near_wrap",
    ],
], KNOWN_ISSUES)


# One class per part, because pytest-xdist with --dist loadscope keeps a class on one worker
class TestTopLmodePart1:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_lmode(self, name):
        check(name, *run_one(name, MODULE, "lmode"))


class TestTopLmodePart2:
    @pytest.mark.parametrize("name", PARTS[1])
    def test_top_lmode(self, name):
        check(name, *run_one(name, MODULE, "lmode"))


class TestTopLmodePart3:
    @pytest.mark.parametrize("name", PARTS[2])
    def test_top_lmode(self, name):
        check(name, *run_one(name, MODULE, "lmode"))


class TestTopLmodePart4:
    @pytest.mark.parametrize("name", PARTS[3])
    def test_top_lmode(self, name):
        check(name, *run_one(name, MODULE, "lmode"))
