"""Link receive and time extension tests of bx_top at 4 links"""

import pytest

from top_parts import check, parts_of, run_one

MODULE = "top_link_tests"

# Known issues: test name -> the defect that makes it fail
KNOWN_ISSUES = {}

# Parts of about equal serial run time, the longest first
PARTS = parts_of(MODULE, [
    [
        "test_reenable_long_packets",
        "test_link_disable_and_enable",
        "test_packet_count_cycle",
        "test_late_tlast_and_heartbeat_extension",
        "test_enable_resync_cases",
        "test_watchdog_exit_and_reset_load",
        "test_bad_header_with_tlast",
        "test_epoch_before_reference",
        "test_stalled_lane_reloads_reference",
    ],
    [
        "test_epoch_rollover_in_window",
        "test_link_format_cases",
        "test_rated_load",
        "test_link_silent_frame",
        "test_time_check_boundaries",
        "test_watchdog_meets_accept",
        "test_step_near_half_range_stalls_lane",
        "test_link_stalled_register",
        "test_enable_reloads_lane_times",
        "test_energy_rejects_across_disable",
        "test_epoch_in_second_half",
        "test_epoch_taken_while_stalled",
    ],
    [
        "test_reenable_counters",
        "test_dead_link_rated_load",
        "test_time_wrap_frame",
        "test_link_errors_under_traffic",
        "test_tready_low_on_full_buffer",
        "test_disable_with_full_receive_buffer",
        "test_rejected_items_keep_reference",
        "test_stall_kept_by_rejected_items",
        "test_epoch_beside_boundary",
        "test_stall_kept_past_half_range",
    ],
    [
        "test_held_words_across_wrap",
        "test_held_words_across_wrap_and_300",
        "test_quiet_link_across_wrap",
    ],
], KNOWN_ISSUES)


# One class per part, because pytest-xdist with --dist loadscope keeps a class on one worker
class TestTopLinkPart1:
    @pytest.mark.parametrize("name", PARTS[0])
    def test_top_link(self, name):
        check(name, *run_one(name, MODULE, "link"))


class TestTopLinkPart2:
    @pytest.mark.parametrize("name", PARTS[1])
    def test_top_link(self, name):
        check(name, *run_one(name, MODULE, "link"))


class TestTopLinkPart3:
    @pytest.mark.parametrize("name", PARTS[2])
    def test_top_link(self, name):
        check(name, *run_one(name, MODULE, "link"))


class TestTopLinkPart4:
    @pytest.mark.parametrize("name", PARTS[3])
    def test_top_link(self, name):
        check(name, *run_one(name, MODULE, "link"))
