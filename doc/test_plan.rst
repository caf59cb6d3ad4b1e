======================
Borax-CP test plan
======================

Borax-CP is verified in simulation by one cocotb testbench for each unit and by the top-level testbench at four links,
both checked against the reference model or an independent model in the test. A second top-level build at 24 links
runs the rated load and the customer's three targets, four more builds cover the ranges of the build
configuration, and a shallow 4-link build repeats the two merge tests that step the time base and the six held-frame step tests. Every test runs on Verilator with assertions on, so the concurrent assertions at the end of each module
are checked in every test.

The top-level testbench places bx_top in ``dv/tests/top/tb_top.sv``, which adds the port protocol checkers. ``Env``
in ``env.py`` drives the clock, the time base, the links and the host port, and serves both AXI4 masters from a memory
model with a set read latency and gaps on its channels. ``Bench`` in ``scenario.py`` programs the block, sends the
phantom traffic, predicts each frame with the model in ``dv/model`` and compares what the block wrote with the
prediction. The random tests whose timing limits the model cannot follow use the timing-free rules of
``invariants.py`` instead. The top-level tests are grouped by area of the specification, one test file per area.

Coverage is measured on the same runs. The target is 90% of the RTL's lines and branches after the exclusions in
``dv/coverage_exclusions.txt``, each of which carries its reason. On top of that, each feature and corner case below has
one or more cover points. A cover point is a named ``cover property`` (``CoverXxx``) placed in the module's assertion
block, and it is hit when its expression holds in at least one clock cycle of any test.

Running the plan
================

You collect coverage by running the tests with ``BX_COVERAGE=1`` and then merging the runs::

    BX_COVERAGE=1 BX_BUILD=build python3 -m pytest dv/tests -q
    python3 dv/coverage.py --build build --out build/coverage

The merge prints the line and branch figures for each RTL file, the number of cover points hit, and writes annotated
sources to ``build/coverage/annotated`` (points never reached are marked ``%00``). ``make test coverage`` does the
same. The 24-link build runs without coverage, so its folder only records the reason.

Every test file named below lies in ``dv/tests/<unit>/``. A unit's tests are named as
``<file>::<test>``. A cover point is named as ``<module>.<cover>``, and a module holds each cover name only once.
A unit test that fails for a known reason is listed with that reason in the ``KNOWN_ISSUES`` of its pytest wrapper.
It runs in a simulation of its own and is reported as an expected failure, so the other tests of its bench still
have to pass.

Customer corner cases
=====================

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Corner case
     - Cover points
     - Tests
   * - A link silent for a whole frame
     - ``bx_merge.CoverSilentLaneFrame``, ``bx_link_rx_watchdog.CoverWatchdogStall``, ``bx_link_rx_watchdog.CoverStalledMarker``
     - ``top_link_tests.py::test_link_silent_frame``, ``top_link_tests.py::test_dead_link_rated_load``,
       ``link_rx_tests.py::test_silent_link_watchdog_resume``, ``merge_tests.py::test_silent_frame``
   * - An epoch rollover inside an open window
     - ``bx_link_rx_time.CoverEpochMarker``, ``bx_link_rx_time.CoverEpochNextInWindow``,
       ``bx_link_rx_time.CoverEpochPreviousInWindow``, ``bx_link_rx_time.CoverEpochKeep``,
       ``bx_link_rx_time.CoverEpochStart``, ``bx_link_rx_time.CoverEpochEnd``, ``bx_row_compare.CoverEpochInWindow``
     - ``top_link_tests.py::test_epoch_rollover_in_window``, ``top_link_tests.py::test_epoch_beside_boundary``,
       ``link_rx_tests.py::test_epoch_rollover_in_window``, ``link_rx_tests.py::test_epoch_after_reference``,
       ``link_rx_tests.py::test_epoch_late_in_epoch``, ``link_rx_tests.py::test_epoch_before_reference``,
       ``link_rx_tests.py::test_epoch_repeated``, ``link_rx_tests.py::test_epoch_between_heartbeats``,
       ``link_rx_tests.py::test_epoch_while_stalled``
   * - Identical time stamps on different links
     - ``bx_merge_node.CoverEqualHeads``, ``bx_row_compare.CoverIdenticalStamps``
     - ``top_merge_tests.py::test_identical_stamps``, ``coinc_tests.py::test_identical_times``,
       ``merge_tests.py::test_random_lanes``, and the tasks ``tree``, ``fifo_tree`` and ``full`` of
       ``formal/merge/merge.sby``
   * - A single exactly on the window edge
     - ``bx_row_compare.CoverWindowEdge``, ``bx_row_compare.CoverJustBeyondEdge``
     - ``top_window_tests.py::test_window_edge``, ``coinc_tests.py::test_window_edge``, ``delay_tests.py::test_window_edge``
   * - Back-to-back increments to one bin
     - ``bx_hist_access.CoverBackToBackLine``, ``bx_hist_access.CoverBackToBackDelta``, ``bx_hist_lookup.CoverMissMerged``,
       ``bx_stats_bank.CoverBackToBackWord``
     - ``top_hist_tests.py::test_back_to_back_bin``, ``cocotb_hist.py::test_back_to_back_forwarding``,
       ``stats_tests.py::test_back_to_back``
   * - The host ring filling mid-frame
     - ``bx_lmode_place.CoverRingFullDrop``, ``bx_lmode_place.CoverDescriptorWait``,
       ``bx_lmode_place.CoverLossRecord``, ``bx_lmode_fetch.CoverRingEmpty``
     - ``top_lmode_tests.py::test_ring_fills_mid_frame``, ``lmode_tests.py::test_ring_full_mid_frame``,
       ``lmode_tests.py::test_close_with_full_ring``
   * - A table bank swap with singles in flight
     - ``bx_calib.CoverSwapWithSinglesInFlight``, ``bx_calib.CoverSwapComplete``, ``bx_calib.CoverLateDrop``,
       ``bx_calib.CoverLateCheckExpiry``, ``bx_ctrl_frame.CoverSwapArm``
     - ``top_calib_tests.py::test_bank_swap_in_flight``, ``calib_tests.py::test_bank_swap_in_flight``,
       ``calib_tests.py::test_swap_expiry``, ``calib_tests.py::test_swap_completed_after_expiry``

Features and error cases
========================

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Feature or case
     - Cover points
     - Tests
   * - Reset in mid-traffic
     - ``CoverResetMidTraffic`` in ``bx_link_rx_frame``, ``bx_reorder``, ``bx_merge``, ``bx_calib``, ``bx_coinc``,
       ``bx_delay``, ``bx_lor``, ``bx_hist``, ``bx_lmode`` and ``bx_top``, and ``bx_stats.CoverResetMidDump``
     - ``test_reset_mid_traffic`` in ``link_rx_tests.py``, ``reorder_tests.py``, ``merge_tests.py``,
       ``calib_tests.py``, ``coinc_tests.py``, ``delay_tests.py``, ``lor_tests.py``, ``cocotb_hist.py``,
       ``lmode_tests.py`` and ``top_reset_tests.py``, and ``stats_tests.py::test_reset_mid_dump``
   * - Link receive errors
     - ``bx_link_rx_frame.CoverCrcError``, ``bx_link_rx_frame.CoverFramingError``, ``bx_link_rx_frame.CoverSequenceGap``,
       ``bx_link_rx_time.CoverRangeError``, ``bx_link_rx_time.CoverTimeError``
     - ``link_rx_tests.py::test_error_cases``, ``top_link_tests.py::test_link_errors_under_traffic``
   * - Link receive buffer full
     - ``bx_link_rx_frame.CoverBufferFull``
     - ``link_rx_tests.py::test_tready_full_backpressure``
   * - Link disabled in the middle of a packet
     - ``bx_link_rx_frame.CoverDisableMidPacket``
     - ``link_rx_tests.py::test_disable_mid_packet``, ``link_rx_tests.py::test_disable_with_source_running``,
       ``top_link_tests.py::test_link_disable_and_enable``
   * - Error responses on the memory masters
     - ``bx_hist.CoverReadError``, ``bx_hist.CoverWriteError``, ``bx_hist.CoverUnexpectedReadData``,
       ``bx_lmode_fetch.CoverFetchError``, ``bx_lmode_write.CoverWriteError``,
       ``bx_lmode_write.CoverStrayResponse``, ``bx_lmode_write.CoverStrayBesideAddress``
     - ``cocotb_hist.py::test_error_responses``, ``cocotb_hist.py::test_unexpected_read_data``,
       ``cocotb_hist.py::test_stray_beside_reads``, ``cocotb_hist.py::test_read_data_before_address``,
       ``cocotb_hist.py::test_duplicate_read_data``, ``lmode_tests.py::test_error_responses``,
       ``lmode_tests.py::test_stray_write_response``, ``top_hist_tests.py::test_axi_error_responses``
   * - Histogram write response with no write outstanding, between frames and repeated while write-backs wait to be
       sent
     - ``bx_hist.CoverStrayWriteResponse``
     - ``cocotb_hist.py::test_stray_write_response``, ``cocotb_hist.py::test_duplicate_write_response``
   * - List-mode read data with no descriptor read outstanding, before the first arm, repeated after the last read
       and of an unknown ID while a read address waits for ``arready``
     - ``bx_lmode_fetch.CoverStrayData``, ``bx_lmode_fetch.CoverStrayBesideAddress``
     - ``lmode_tests.py::test_stray_read_data``
   * - Error responses on the host port
     - ``bx_ctrl_regs.CoverWriteSlverr``, ``bx_ctrl_regs.CoverReadSlverr``, ``bx_ctrl_regs.CoverLockedWrite``,
       ``bx_ctrl_tables.CoverCalibWriteRefused``, ``bx_ctrl_frame.CoverArmRefused``, ``bx_ctrl_frame.CoverInterrupt``
     - ``top_control_tests.py::test_register_access_rules``, ``top_reset_tests.py::test_arm_after_reset``,
       ``top_calib_tests.py::test_table_swap_refused_while_pending``
   * - Host writes in the cycle of a block event (W1C, arm reasons, lock, calibration refusal, arm at frame done)
     - none
     - ``ctrl_tests.py::test_arm_at_frame_done``, ``ctrl_tests.py::test_clear_meets_event``,
       ``ctrl_tests.py::test_arm_lead``, ``ctrl_tests.py::test_arm_at_init_done``,
       ``ctrl_tests.py::test_swap_arm_at_swap_done``, ``ctrl_tests.py::test_lock_at_arm_and_frame_done``,
       ``ctrl_tests.py::test_calib_write_at_swap_done``, ``ctrl_tests.py::test_timebase_latch``
   * - Frame arm time rule (lead plus length plus the margin at 2^48 - 1, 2^48 and 2^48 + 1, a lead past 2^47, a
       frame longer than 2^47 LSB)
     - ``bx_ctrl_frame.CoverArmRefused``
     - ``ctrl_tests.py::test_arm_margin``, ``ctrl_tests.py::test_arm_lead``,
       ``top_calib_tests.py::test_arm_while_swap_pending``
   * - A lead of 0 and one below, at and one above 2^10 LSB, long after any link enable and four cycles after a
       ``LINK_ENABLE`` write that enables a link, with and without ``CONTROL.SWAP``
     - ``bx_ctrl_frame.CoverLeadShort``
     - ``ctrl_tests.py::test_arm_lead``, ``ctrl_tests.py::test_arm_lead_after_enable``,
       ``top_merge_tests.py::test_arm_lead_after_enable``
   * - A swap armed near or past half the time range ahead of the time base
     - ``bx_ctrl_frame.CoverSwapTooFar``
     - ``ctrl_tests.py::test_swap_arm_far_ahead``, ``calib_tests.py::test_swap_far_ahead``
   * - Singles on both sides of ``S`` judged in the cycles around the one in which the lane floor reaches ``S``, one
       held in calibration stage 1 while the floor moves, and the late check expired before the swap completes
     - ``bx_calib.CoverLateAtCompletion``, ``bx_calib.CoverSwapComplete``
     - ``calib_tests.py::test_floor_at_bank_selection``
   * - A plane sum below zero, which wraps modulo 2^18 (sums of -1, 0 and -2^17 and up to 2^17 + 252, at 202
       transaxial positions with 13 TOF bins and at 4,094 with 41)
     - none
     - ``lor_tests.py::test_plane_wrap``, ``top_lor_tests.py::test_plane_sum_below_zero``
   * - ``RING_CONSUMER`` from 2^32 - 3 wrapping past zero, every descriptor read checked for ownership modulo 2^32
     - none
     - ``lmode_tests.py::test_consumer_wrap``
   * - Descriptor address bits 63:40, length bits 31:24 and 4:0 set, and lengths below 32
     - none
     - ``lmode_tests.py::test_descriptor_ignored_bits``
   * - Loss totals of the frame close record saturating at 2^24 - 1, with the loss record and ``LOST_*`` holding
       the full counts (2^24 + 999 prompt and 2^24 - 2 delayed events lost, run by ``make lmode-long``)
     - none
     - ``lmode_tests.py::test_close_loss_saturation``, ``top_lmode_tests.py::test_loss_totals_saturate``
   * - MSHR exhaustion
     - ``bx_hist_lookup.CoverMshrExhausted``, ``bx_hist_mshr.CoverAllBusy``
     - ``cocotb_hist.py::test_mshr_exhaustion``, ``top_hist_tests.py::test_memory_stall_no_deadlock``
   * - Write-back pending when a miss to the same line arrives
     - ``bx_hist_lookup.CoverMissOnPendingWriteBack``, ``bx_hist_mshr.CoverAllocateHeld``,
       ``bx_hist_pending.CoverLookupMatch``
     - ``cocotb_hist.py::test_set_thrash_short_latency``
   * - Write-back queue and pending table full
     - ``bx_hist_lookup.CoverWriteCreditStall``, ``bx_hist_lookup.CoverPendingCreditStall``, ``bx_hist_pending.CoverPendingFull``,
       ``bx_hist_tags.CoverEvictValid``
     - ``cocotb_hist.py::test_write_backpressure``, ``cocotb_hist.py::test_set_thrash_short_latency``
   * - Histogram saturation and frame flush
     - ``bx_hist.CoverSaturation``, ``bx_hist.CoverFrameFlush``, ``bx_hist_tags.CoverFlushValid``
     - ``cocotb_hist.py::test_saturation``, ``cocotb_hist.py::test_random_two_frames``
   * - Delay line full
     - ``bx_delay_line.CoverLineFull``, ``bx_delay.CoverLineDrop``, ``bx_delay_line.CoverBankConflict``,
       ``bx_delay_line.CoverDecidedBehindHeld``
     - ``delay_tests.py::test_delay_line_full`` (64-entry line), ``delay_tests.py::test_dense_traffic``,
       ``delay_tests.py::test_line_full_output_held``, ``delay_tests.py::test_line_decided_copies_held`` and
       ``delay_tests.py::test_line_floor_passes_all`` (64-entry line), the tasks ``prove``, ``lag`` and ``cover`` of
       ``formal/delay/delay.sby`` (8-entry line), and ``top_window_tests.py::test_delay_line_full`` (1,024-entry line)
   * - Window overflow
     - ``bx_coinc.CoverWindowOverflow``, ``bx_coinc.CoverWindowFull``, ``bx_delay.CoverDelayOverflow``,
       ``bx_expander.CoverGroupOverflow``, ``bx_window.CoverFull``
     - ``coinc_tests.py::test_group_sizes``, ``coinc_tests.py::test_backpressure_stall``,
       ``delay_tests.py::test_buffer_overflow``
   * - Reorder overflow and late singles
     - ``bx_reorder.CoverOverflowRelease``, ``bx_reorder.CoverLateSingle``, ``bx_reorder.CoverFullStall``
     - ``reorder_tests.py::test_overflow``, ``reorder_tests.py::test_late_singles``,
       ``reorder_tests.py::test_saturated_backpressure``, ``reorder_tests.py::test_late_behind_newest``
   * - Watchdog stall and recovery
     - ``bx_link_rx_watchdog.CoverWatchdogStall``, ``bx_link_rx_watchdog.CoverStalledMarker``, ``bx_link_rx_watchdog.CoverStallRecovery``
     - ``link_rx_tests.py::test_silent_link_watchdog_resume``, ``top_link_tests.py::test_link_silent_frame``,
       ``top_link_tests.py::test_stalled_lane_reloads_reference``, ``top_link_tests.py::test_stall_kept_past_half_range``
   * - A forward step of the time base that leaves it 2^47 or more past ``N``, with singles and with an epoch packet
       after it, and ``N`` on the limit and one LSB past it ahead of a held time base
     - ``bx_link_rx_watchdog.CoverStallNewestAhead``
     - ``link_rx_tests.py::test_step_past_half_range``, ``link_rx_tests.py::test_step_past_half_range_epoch``,
       ``link_rx_tests.py::test_lag_edges_either_way``, ``top_link_tests.py::test_step_near_half_range_stalls_lane``
   * - A synthetic heartbeat due in the cycle a single leaves the time extension stage, the packet sent 0 to 23
       cycles after the lane reports the stall, with the output always ready and with holds of up to three cycles
     - none
     - ``link_rx_tests.py::test_synthetic_heartbeat_meets_item``
   * - Each multiples policy with a multiple
     - ``bx_expander.CoverTakeAllMultiple``, ``bx_expander.CoverDiscardMultiple``,
       ``bx_expander.CoverHighestMultiple``
     - ``coinc_tests.py::test_random_take_all``, ``coinc_tests.py::test_random_discard``,
       ``coinc_tests.py::test_random_highest``, ``coinc_tests.py::test_highest_ties``, and the same three random
       tests in ``delay_tests.py``
   * - Sector acceptance
     - ``bx_expander.CoverSectorReject``
     - ``coinc_tests.py::test_acceptance_table``
   * - Time wrap at 2^48 inside a window
     - ``bx_row_compare.CoverTimeWrapInWindow``
     - ``coinc_tests.py::test_time_wrap``, ``delay_tests.py::test_time_wrap``
   * - TOF clamped at both outer bins
     - ``bx_lor_geometry.CoverTofClampLow``, ``bx_lor_geometry.CoverTofClampHigh``
     - ``lor_tests.py::test_tof_edges``
   * - Ring-difference and radial drops
     - ``bx_lor.CoverRingDrop``, ``bx_lor.CoverRadialDrop``, ``bx_lor_geometry.CoverViewWrap``
     - ``lor_tests.py::test_random_geometry``, ``lor_tests.py::test_backpressure``
   * - Prompt and delayed interleave
     - ``bx_lor_merge.CoverDelayedFirst``, ``bx_lor_merge.CoverPairsHeld``, ``bx_lor_merge.CoverFrameClose``
     - ``lor_tests.py::test_interleave``
   * - Host table access during lookups
     - ``bx_lor_tables.CoverHostBehindLookup``, ``bx_calib.CoverHostBehindSingles``
     - ``lor_tests.py::test_backpressure``, ``calib_tests.py::test_random_calibration``
   * - Energy window
     - ``bx_calib.CoverEnergyReject``
     - ``calib_tests.py::test_energy_window_edges``
   * - List-mode loss
     - ``bx_lmode_place.CoverRingFullDrop``, ``bx_lmode_place.CoverLossRecord``, ``bx_lmode_format.CoverGateDrop``,
       ``bx_lmode_format.CoverDropOutsideFrame``, ``bx_lmode_format.CoverReportAheadOfTail``,
       ``bx_lmode_format.CoverOpenHeldForEarlyEdge``, ``bx_lmode_format.CoverEarlyPastHalfRange``,
       ``bx_lmode_format.CoverEarlyEdgeInOpenFrame``
     - ``lmode_tests.py::test_ring_full_mid_frame``, ``lmode_tests.py::test_close_with_full_ring``,
       ``lmode_tests.py::test_gate_edge_burst``, ``lmode_tests.py::test_gate_edge_burst_ring_full``,
       ``lmode_tests.py::test_gate_drops_across_arm``, ``lmode_tests.py::test_gate_drops_across_stop``,
       ``lmode_tests.py::test_gate_drops_between_frames``, ``lmode_tests.py::test_gate_edges_queued_at_open``,
       ``lmode_tests.py::test_gate_edge_before_far_start``, ``lmode_tests.py::test_gate_edge_after_early_open``,
       ``lmode_tests.py::test_gate_edges_between_frames_free``, ``top_lmode_tests.py::test_ring_fills_mid_frame``
   * - Write addresses held while buffers of one beat fill, and while buffers that start on the last beat of a 4 KiB
       page go idle after it, so up to two burst commands wait for every record queue beat. No record is lost while
       the ring and the 64-record queue have room.
     - ``bx_lmode_place.CoverCommandsPastBeats``, ``bx_lmode_place.CoverPageEnd``,
       ``bx_lmode_place.CoverIdleCompletion``
     - ``lmode_tests.py::test_write_stall_small_buffers``, ``lmode_tests.py::test_write_stall_idle_page_ends``
   * - Descriptor idle completion
     - ``bx_lmode_place.CoverIdleCompletion``
     - ``lmode_tests.py::test_idle_completion``
   * - List-mode records, tags and buffer ends
     - ``bx_lmode_format.CoverGateEdge``, ``bx_lmode_format.CoverTimeTag``, ``bx_lmode_format.CoverGateRecord``,
       ``bx_lmode_place.CoverCloseRecord``, ``bx_lmode_place.CoverPageEnd``, ``bx_lmode_write.CoverOutstandingLimit``
     - ``lmode_tests.py::test_records_and_tags``, ``lmode_tests.py::test_sustained_rate``,
       ``lmode_tests.py::test_dump_beside_records``, ``lmode_tests.py::test_gate_edge_at_tag_time``,
       ``top_lmode_tests.py::test_gate_tags``
   * - New ring between frames
     - ``bx_lmode_fetch.CoverFlushDiscard``, ``bx_lmode.CoverCounterFlush``
     - ``lmode_tests.py::test_two_frames_new_ring``
   * - Statistics dump
     - ``bx_stats.CoverDumpStart``, ``bx_stats.CoverDumpBackpressure``, ``bx_stats.CoverLaneHeld``,
       ``bx_stats_bank.CoverRoomLow``, ``bx_stats_burst.CoverPageSplit``, ``bx_lmode_write.CoverDumpIssue``,
       ``bx_lmode_write.CoverDumpBesideRecords``, ``bx_ctrl_frame.CoverStatsDumpDone``
     - ``stats_tests.py::test_counts_and_dump``, ``stats_tests.py::test_dump_duration``,
       ``lmode_tests.py::test_dump_beside_records``, ``top_stats_tests.py::test_per_crystal_dump``
   * - Frame gate
     - ``bx_frame_gate.CoverFrameOpen``, ``bx_frame_gate.CoverFrameClose``, ``bx_frame_gate.CoverSingleBeforeStart``,
       ``bx_frame_gate.CoverSingleAfterStop``, ``bx_frame_gate.CoverSingleBetweenFrames``,
       ``bx_frame_gate.CoverOpenPastStop``
     - ``merge_tests.py::test_frame_sequence``, ``merge_tests.py::test_long_frame_near_wrap``,
       ``merge_tests.py::test_frame_between_floors``, ``top_stats_tests.py::test_per_crystal_dump``
   * - Frame items in the window engines
     - ``bx_coinc.CoverFrameFlush``, ``bx_delay.CoverDelayFrameFlush``, ``bx_delay.CoverOutsideFrame``
     - ``coinc_tests.py::test_frame_open_close``, ``delay_tests.py::test_frames``
   * - First marker of a frame equal to the last one sent
     - ``bx_engine_tail.CoverRepeatedFirstMarker``
     - ``coinc_tests.py::test_first_marker_of_frame``
   * - First marker of a frame armed more than 2^47 LSB after the previous one
     - ``bx_engine_tail.CoverFirstMarkerBehind``
     - ``coinc_tests.py::test_frame_after_half_range_pause``, ``delay_tests.py::test_frame_after_half_range_pause``
   * - A frame longer than 2^47 LSB whose floor steps forward while prompt groups and delayed copies are open, and
       pairs of singles more than 2^47 LSB after the start
     - none
     - ``coinc_tests.py::test_frame_past_half_range``, ``delay_tests.py::test_frame_past_half_range``,
       ``top_window_tests.py::test_frame_past_half_range``
   * - A lane, or every lane, sending heartbeats only while the time advances 2^47 + 2^44 LSB, then singles on
       every lane in a new frame
     - ``bx_merge_tree.CoverLaneTimeAged``
     - ``merge_tests.py::test_quiet_lane_past_half_range``, ``merge_tests.py::test_quiet_lanes_past_half_range``
   * - Link enable reload, and a lane enabled again before its FIFO drained
     - ``bx_reorder.CoverEnableReload``, ``bx_merge.CoverFlushAfterEnable``
     - ``reorder_tests.py::test_enable_reload``, ``reorder_tests.py::test_disable_drops_offer``,
       ``merge_tests.py::test_reenable_discards_queued``, ``r1_tests.py::test_r1_reenable_drops_queued``, and the
       tasks ``flush``, ``flush_cover``, ``flush_tree`` and ``flush_tree_cover`` of ``formal/merge/merge.sby``
   * - Floor moved 2^47 LSB or more past the last item sent while the output is held
     - none
     - ``reorder_tests.py::test_heartbeats_through_stall``, ``coinc_tests.py::test_floor_through_output_stall``
   * - Singles and markers held on the reorder output while heartbeats move the newest time 2^47 and 2^48 LSB past
       them, the floor stepping 2^46 LSB from the last item sent, the input held at the lag limit, and a single
       inserted after the stall
     - ``bx_reorder.CoverFloorStep``, ``bx_reorder.CoverLagHold``
     - ``reorder_tests.py::test_single_held_through_stall``, ``reorder_tests.py::test_buffer_held_through_stall``,
       ``reorder_tests.py::test_single_sorted_after_stall``, ``reorder_tests.py::test_single_step_near_half_range``,
       ``reorder_tests.py::test_input_held_at_lag_limit``, ``reorder_tests.py::test_marker_held_through_steps``,
       ``reorder_tests.py::test_floor_held_near_step_lag``
   * - Lane floors and singles that reach the merge 2^47 LSB or more past the lane's last item, while other lanes
       still hold singles near the old time, in a frame longer than 2^47 LSB and in a short one, with the output
       flowing and held, and lane floors raised to the lane limit inside an open frame
     - ``bx_merge_lane.CoverFloorRaised``, ``bx_frame_gate.CoverRaisedFloorInFrame``
     - ``merge_tests.py::test_floor_jump_past_half_range``, ``merge_tests.py::test_floor_jump_with_output_held``,
       ``merge_tests.py::test_floor_jump_after_short_frame``, ``merge_tests.py::test_floor_jump_inside_open_frame``,
       ``merge_tests.py::test_steps_with_output_held``
   * - A frame armed 2^46 LSB ahead of the merge floor that every lane passes in one move of 2^47 + 2^44 LSB behind
       a held output, then a normal frame
     - none
     - ``merge_tests.py::test_frame_jumped_past_half_range``
   * - Prompt openers closed while markers move the floor 2^47 LSB or more past them with the output held, a step
       that leaves the floor 2^47 + W - 1 LSB past an opener, and singles 2^48 LSB past held closed openers
     - ``bx_coinc.CoverClosedRunCut``, ``bx_coinc.CoverClosedRunsQueued``
     - ``coinc_tests.py::test_group_open_through_output_stall``, ``coinc_tests.py::test_floor_step_just_under_half_range``,
       ``coinc_tests.py::test_closed_openers_skip_later_singles``
   * - Delayed copies passed by 2^47 LSB or more of floor steps with the output held, their partners retired, lone
       and dropped partners, and singles held while the engine's bound walks up to the input floor plus ``DELAY``
     - ``bx_delay_line.CoverFloorPassesLine``, ``bx_delay.CoverBoundSteps``, ``bx_delay.CoverSingleHeldBehindBound``
     - ``delay_tests.py::test_copies_through_floor_steps`` (64-entry line),
       ``delay_tests.py::test_partners_retire_after_floor_steps``, ``delay_tests.py::test_lone_singles_after_floor_steps``,
       ``delay_tests.py::test_singles_held_after_floor_steps``,
       ``delay_tests.py::test_dropped_partners_retire_after_floor_steps``
   * - Random floor steps below 2^47 LSB adding past 2^48, with the output held for long stretches, under the three
       multiples policies at window depths 32 and 4, each pair, counter and marker against the bench model
     - none
     - ``steps_tests.py::test_steps_take_all``, ``test_steps_discard``, ``test_steps_highest`` and
       ``test_steps_overflow`` of the coinc and delay benches
   * - One step of the delayed engine's input floor by 2^47 - ``W`` to 2^47 - 1 LSB while copies have their windows
       open, with partners up to the floor and singles within 2 ``W`` after the step, at ``W`` of 62 and 1000,
       ``DELAY`` of 2500 and 125000, a marker or a single making the step, the three policies in turn and the output
       held across the step in half the cases, each frame's pairs, counters and markers against the bench model at
       window depths 32 and 4
     - none
     - ``steps_tests.py::test_half_step_narrow_window`` and ``test_half_step_wide_window`` of the delay bench
   * - bx_lor with the record output held while one input's floor moves 2^47 LSB or more past the other input's
       waiting pair, while both floors move past the last marker, and with a prompt input that steps 2^47 LSB or
       more between two items
     - none
     - ``lor_tests.py::test_floor_through_record_stall``, ``lor_tests.py::test_head_through_record_stall``,
       ``lor_tests.py::test_steps_with_record_stalls``, ``steps_tests.py::test_steps_seed_1`` to ``_3`` and
       ``steps_tests.py::test_far_prompt_steps`` of the lor bench
   * - A calibration late check that one step takes 2^47 LSB past ``S``, and a bank choice after steps while a swap
       is pending, also at the top level and past 2^48
     - none
     - ``calib_tests.py::test_late_check_step_past_expiry``, ``calib_tests.py::test_bank_after_steps_while_pending``,
       ``top_calib_tests.py::test_bank_after_steps_while_pending``,
       ``top_calib_tests.py::test_bank_after_steps_past_2_48``
   * - The era of ``S`` from the time base of the arm handshake, at the frame control and in bank selection, with a
       step past ``S`` in the cycle after the handshake
     - none
     - ``ctrl_tests.py::test_start_era``, ``calib_tests.py::test_step_past_swap_after_arm``,
       ``top_calib_tests.py::test_step_right_after_swap_arm``
   * - The frame gate, the statistics and the gate edges on long times: an item or edge of the era before ``S``, and
       the era of the first item after a cycle with no lane
     - ``CoverSingleAnEraBeforeStart``, ``CoverEraFromTimebase``, ``CoverEarlyEraBehind``
     - ``merge_tests.py::test_single_an_era_before_start``, ``merge_tests.py::test_era_from_timebase_after_no_lane``,
       ``stats_tests.py::test_eras_either_side``, ``lmode_tests.py::test_gate_edges_queued_across_near_wrap``,
       ``top_merge_tests.py::test_arm_behind_near_wrap_step``, ``top_stats_tests.py::test_lane_crosses_start_an_era_early``,
       ``top_lmode_tests.py::test_gate_edges_before_arm_across_near_wrap``
   * - Exactly the last 64 payload words of a link wait for a held lane
     - none
     - ``link_rx_tests.py::test_held_output_waits_on_a_full_buffer``
   * - Words that wait in a receive buffer while the time base steps 2^48 and 2^48 + 300 LSB, a quiet link across
       2^48 LSB of steps, and one step of 2^47 + 2^40 LSB between two singles of busy lanes, at the top level
     - none
     - ``top_link_tests.py::test_held_words_across_wrap``, ``top_link_tests.py::test_held_words_across_wrap_and_300``,
       ``top_link_tests.py::test_quiet_link_across_wrap``, ``top_timebase_tests.py::test_step_2_47_plus_2_40_in_frame``
       and the other three states of that step
   * - Per-crystal counts of a lane that runs 2^48 LSB past ``S`` before the close-out, of frames armed 2^47 + 2^40 and
       about 2^48 - 2^24 LSB ahead, and of a lane whose first item after the arm jumps over a short frame
     - none
     - ``stats_tests.py::test_lanes_past_wrap``, ``stats_tests.py::test_start_far_ahead``,
       ``stats_tests.py::test_jump_over_frame``
   * - Gate edges stamped 2^47 and 2^48 LSB past ``S`` while the list-mode stream is held
     - none
     - ``lmode_tests.py::test_gate_edges_after_long_hold``
   * - A frame armed right after a forward step of the time base by nearly 2^48 LSB, with a single waiting in the
       merge or in its reorder buffer and gate edges still in the gate-edge FIFO (known issues)
     - none
     - ``top_merge_tests.py::test_arm_behind_near_wrap_step``,
       ``top_stats_tests.py::test_lane_crosses_start_an_era_early``,
       ``top_lmode_tests.py::test_gate_edges_before_arm_across_near_wrap``
   * - Backpressure and stalls
     - ``bx_engine_tail.CoverOutputStall``, ``bx_row_compare.CoverGroupStall``, ``bx_lor.CoverOutputStall``,
       ``bx_merge.CoverLaneFull``, ``bx_merge_node.CoverRightBeforeLeft``, ``bx_window.CoverPointerWrap``,
       ``bx_fifo.CoverFull``, ``bx_fifo.CoverBypass``,
       ``bx_fifo_ram.CoverStreaming``, ``bx_fifo_ram.CoverTwoEntering``, ``bx_reg_slice.CoverSkid``
     - ``coinc_tests.py::test_backpressure_stall``, ``lor_tests.py::test_backpressure``,
       ``merge_tests.py::test_throughput``, ``merge_tests.py::test_random_lanes``,
       ``bench_stream.py::random_traffic``, ``test_common.py::test_fifo_ram``

Top-level tests
===============

The top-level tests drive the features of the specification through the ports of bx_top at four links. They are
grouped by area of the specification, with one file of cocotb tests per area in ``dv/tests/top`` and a pytest wrapper
beside it that builds the bench and runs the tests. A test is named below by its bare name in the section of its area,
and as ``<file>::<test>`` elsewhere.

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 20 20

   * - Area
     - Tests
     - Test file
     - Run by
     - Sections of the specification
   * - Link receive and time extension
     - 31
     - ``top_link_tests.py``
     - ``test_top_link.py``
     - Link format, Receive checks, Time extension, Link watchdog
   * - Calibration and bank swap
     - 18
     - ``top_calib_tests.py``
     - ``test_top_calib.py``
     - Calibration, Bank selection
   * - Reorder
     - 3
     - ``top_reorder_tests.py``
     - ``test_top_reorder.py``
     - Reorder
   * - Merge and frame gate
     - 11
     - ``top_merge_tests.py``
     - ``test_top_merge.py``
     - Merge and frame gate, Frames
   * - Window engines
     - 12
     - ``top_window_tests.py``
     - ``test_top_window.py``
     - Coincidence engines
   * - LOR and TOF binning
     - 7
     - ``top_lor_tests.py``
     - ``test_top_lor.py``
     - Binning
   * - Histogram cache and its master
     - 14
     - ``top_hist_tests.py``
     - ``test_top_hist.py``
     - Histogram
   * - List mode and the host ring
     - 31
     - ``top_lmode_tests.py``
     - ``test_top_lmode.py``
     - List mode
   * - Statistics dump
     - 5
     - ``top_stats_tests.py``
     - ``test_top_stats.py``
     - Statistics
   * - Registers, frames and interrupt
     - 16
     - ``top_control_tests.py``
     - ``test_top_control.py``
     - Registers, Frame arm, Interrupts, Meeting requests
   * - Resets
     - 8
     - ``top_reset_tests.py``
     - ``test_top_reset.py``
     - Reset
   * - Time base steps
     - 12
     - ``top_timebase_tests.py``
     - ``test_top_timebase.py``
     - Ports, Time extension, Link watchdog, Bank selection, Frames, List mode
   * - Time base steps with a held frame
     - 6
     - ``top_steps_tests.py``
     - ``test_top_steps.py``
     - Time extension, Reorder, Merge and frame gate, Coincidence engines, Binning, List mode
   * - Constrained-random time base steps
     - 8
     - ``top_stepsrandom_tests.py``
     - ``test_top_stepsrandom.py``
     - Time extension, Time base sampling, Reorder, Merge and frame gate, Frames, Frame arm

Every wrapper runs each of its tests in its own simulator invocation and folder of one 4-link build named ``top``,
which the random seeds share, so the bench is built once for all areas (``top_parts.py``). A wrapper splits its tests
into parts of about equal run time, one test class each, and ``--dist loadscope`` keeps each class on one worker. You
run the parts of one area side by side with::

    BX_BUILD=build python3 -m pytest dv/tests/top/test_top_link.py -q -n 3 --dist loadscope

A wrapper fails at collection when its parts do not list every cocotb test of its file exactly once. A test that fails
for a known reason is listed with that reason in the ``KNOWN_ISSUES`` of its wrapper.

The 24-link targets, the configuration ranges and the random tests have sections of their own below.

Frame checks
------------

Most tests end each frame with a frame check. It compares list mode, both histograms, the per-crystal dump and the
per-link and per-stage counters with the model, and it fails when the stimulus leaves a single whose outcome depends
on timing. The model takes a single that precedes ``T - HORIZON`` by more than 60,000 LSB as late, and also one that
precedes it while every single the lane took since its last enable is later, because the lane floor then lies after
it. A single that meets a full reorder buffer is an overflow. The model leaves other singles closer to the horizon,
and overflows while a release may still be under way, as timing dependent, so a test that needs late singles or
overflows places them well clear of those limits.

The four re-enable tests, the three tests of dropped gate edge runs, ``test_gate_floor_ahead_of_timebase``,
``test_swap_then_reenable`` and the five stress seeds also check event time order and stop on a cycle watchdog. In
these tests a frame that lost records is checked as an ordered subset of the model's records, with its loss records
equal to ``LOST_*`` and the close record's totals.
Sixteen tests place their singles at calibrated times and energies and, next to the frame check, count what the
rules of the specification give from those placements alone: ``test_group_depth_policies``,
``test_sector_table_asymmetric``, ``test_sector_rows_above_links``, ``test_frame_edges_and_open_windows``,
``test_delay_line_full``, ``test_group_expansion_held_output``, ``test_merge_waits_on_floor_at_equal_time``,
``test_energy_window_edges``, ``test_drops_with_tof_ends``, ``test_span_ring_difference_tables``,
``test_saturation_while_merging``, ``test_mshr_limit_and_merges``, ``test_dump_with_disabled_link``,
``test_swap_racing_close``, ``test_lock_and_interrupt_rules`` and ``test_full_ring_idle_timeout``. The areas below give the details.

These checks run in every top-level test or every frame check, beside the tests named:

.. list-table::
   :header-rows: 1
   :widths: 40 16 44

   * - Feature
     - Sections
     - Checked by
   * - AXI4 attributes of both masters (32-byte beats, INCR, cache and prot 0, IDs, single-beat histogram reads and
       writes with full strobes, no burst across 4 KiB, no read of a line whose write waits for its response)
     - Ports, Histogram
     - every top-level test, through the checks of Port protocol checks; ``top_hist_tests.py::test_addresses_above_4gib``
   * - No burst longer than 16 beats on either master
     - Ports, List mode, Statistics
     - every top-level test, through the checks of Port protocol checks and because the testbench memory stops the
       test at such a burst; the memory model itself is checked by ``test_memory_model.py`` in ``dv/tests/model``
   * - Record, status, producer and dump write bursts of at most 16 beats
     - Descriptor ring, Statistics
     - every top-level test, through the checks of Port protocol checks;
       ``top_lmode_tests.py::test_list_mode_read_ids_and_stray_data``
   * - Every output low while ``rst_ni`` is low
     - Reset
     - every test that brings the block up; ``top_reset_tests.py::test_reset_mid_traffic``
   * - The sum rule of each class
     - Histogram
     - every frame check
   * - Event, frame open and frame close records
     - Records
     - every frame check
   * - Buffers completed when full and at frame close, status words and the producer index
     - Descriptor ring
     - every frame check
   * - Every per-stage counter, and every per-link counter but ``PACKETS``, ``WATCHDOG``, ``TREADY_LOW`` and
       ``OVERFLOWS``
     - Counters
     - every frame check
   * - ``ENERGY_REJECTS``
     - Calibration
     - every frame check
   * - The per-crystal dump and the per-link and per-stage copies
     - Statistics
     - every frame check; ``top_stats_tests.py::test_per_crystal_dump`` and the stress seeds of
       ``top_control_tests.py``, ``top_lmode_tests.py`` and ``top_reset_tests.py``

Independent checks
------------------

Some checks do not call the model but recompute part of it from the rules of the specification, so that a fault
shared by the model and the RTL cannot pass both. They are kept together in ``dv/model/checks.py`` beside the model,
each with a line giving the reason its test does not use the model. The timing-free rules of the random tests in
``invariants.py`` are of the same kind and stay beside those tests.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Check
     - What it recomputes
     - Used by
   * - ``accepted``
     - The ``SECTOR_ACCEPT`` lookup of a sector pair (bit ``max(a, b)`` of row ``min(a, b)``)
     - ``test_group_depth_policies``, ``test_sector_table_asymmetric``
   * - ``decide``
     - The window grouping of one opener: ``GROUPS``, ``OVERFLOWS`` at window depth M, ``MULTIPLES``, the discard and
       highest policies, ``REJECTS`` by the sector table and ``PAIRS``
     - ``test_group_depth_policies``, ``test_sector_table_asymmetric``
   * - ``expected_engines``
     - The prompt and delayed engine counters and pairs from the placed singles, in merge order (time, link), with
       the ``DELAY`` copy for the delayed engine
     - ``test_group_depth_policies``, ``test_sector_table_asymmetric``
   * - ``spec_drop``
     - The ring-difference and radial drop decision of a pair from the crystal positions and the geometry rules
     - ``test_drops_with_tof_ends``, ``test_sector_table_asymmetric``
   * - ``spec_bin``
     - The TOF bin of a pair, ``min((2 TOF + B W) / 2W, B - 1)`` clamped at 0
     - ``test_drops_with_tof_ends``
   * - ``spec_index``
     - The sinogram index of a canonical pair from the crystal positions, the plane (from ``RING_DIFF`` or given by
       the test), the folded view and radial offset and the TOF bin, or the ring or radial drop
     - ``test_wide_sinogram_address``, ``test_span_ring_difference_tables``
   * - ``plane_sums``
     - The signed plane sum of binned pairs, the ring-difference offset (sign-extended from 18 bits) plus both ring
       indices, before the modulo
     - ``test_plane_sum_below_zero``
   * - ``calibrated_energy``
     - The calibrated energy ``(raw * gain >> 10) + offset`` clamped to 0 and 1023, and the energy window decision
     - ``test_energy_window_edges``
   * - ``stamped_for_swap``
     - The inverse time calibration of each event, choosing the active or the shadow bank by whether the new-bank
       time reaches the swap time ``S``
     - ``test_swap_then_reenable``, the stress seeds
   * - ``crossing_cycle``
     - The cycle in which a lane enters the watchdog stall (time base more than ``WATCHDOG_LIMIT`` past its newest
       time)
     - ``test_watchdog_meets_accept``, ``test_watchdog_exit_and_reset_load``
   * - ``buffer_size``
     - The bytes the block takes from a descriptor length field (bits 23:5, zero meaning 32 bytes)
     - ``test_descriptor_ignored_bits``
   * - ``with_losses``
     - The list-mode records of a frame that lost events, with a loss record and a gate state record ahead of the
       first record after each lost run, and the loss totals of the frame close record
     - ``test_loss_counts_wrap``, ``test_descriptor_ownership``, ``test_gate_edges_dropped_outside_frame``
   * - ``lost_tail``
     - The loss, gate state and frame close records of a frame whose ring runs full at a given capacity, with the
       losses by class
     - ``test_close_held_for_free_buffer``
   * - ``delayed_by_crystal``
     - The inverse time calibration of an event, with the bank chosen at the swap time as ``stamped_for_swap`` does
     - random tests
   * - ``watchdog_bounds``
     - The fewest and most watchdog stalls of a link, from the items the receive model accepts and the stall rule
       with its latency
     - random tests
   * - ``histogram_counters``
     - The histogram size in counters (planes x N/2 x R x TOF bins)
     - random tests
   * - ``check_true_pairs``
     - The list-mode event fields of a true pair (crystals in index order and TOF as the time difference in that
       order)
     - ``test_sustained_coincidences_24``, ``test_soak_coincidences_24``

Three checks of this kind stay in their test modules. ``format_cases`` in ``top_link_tests.py`` gives ``LINK_ERROR``
and the link counter moves of each hand-made packet from the link format rules, but it builds each packet from the
bench's sequence numbers and time base at the moment it is sent, so the expected values stay with that stimulus.
``source_counters`` in ``top_random_tests.py`` traces how the stimulus places the pairs of a point source (seed 223),
and ``radial_bins`` in ``top_ranges_tests.py`` sizes the histograms of a range build to fit their spans. Both depend
on the bench's memory map in ``scenario.py``, which the model package does not import.

Link receive and time extension
-------------------------------

The 34 tests of ``top_link_tests.py`` cover the link format, the receive checks and their counters, time extension
and the link watchdog.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - What it checks
     - Sections
   * - ``test_link_format_cases``
     - Packet formats, every framing rule, CRC errors on each packet type, ignored header and trailer bits, empty and
       30-single packets, a single of another link, sequence numbers across their wrap and one repeated, and a
       heartbeat too far from the time base, each with its counter and ``LINK_ERROR``. Then an epoch that leaves two
       singles exactly 2^35 from ``R``, one LSB apart. The one at 2^35 extends downwards and is used, and the other
       extends upwards and fails the time check.
     - Link format, Receive checks, Time extension, Interrupts
   * - ``test_link_errors_under_traffic``
     - CRC, framing, sequence, range and time errors mixed into traffic, with their counters and every output equal
       to the model.
     - Receive checks
   * - ``test_packet_count_cycle``
     - The cycles in which ``PACKETS``, ``SINGLES``, ``TIME_ERRORS`` and ``CALIB_LATE`` count, and ``PACKETS``
       exactly. Good heartbeat and singles packets on a quiet link are read from zero to four cycles after their
       trailer handshake. A good packet counts in the second cycle after that handshake and a read returns the value
       of the cycle after its address handshake, so the first read to see it samples three cycles after the trailer.
       A single that fails the time check and one before a completed swap time count in ``TIME_ERRORS`` and
       ``CALIB_LATE`` six and eight cycles after the trailer handshake.
     - Receive checks, Time base sampling, Counters
   * - ``test_late_tlast_and_heartbeat_extension``
     - On link 2 inside a frame, packets whose ``tlast`` comes one and two words after the counted trailer. Then an
       epoch far ahead of the time base, singles that extend from it and fail the time check, and a heartbeat near
       the time base that is used without extension and brings the singles after it back. The link counters,
       ``LINK_ERROR`` and the frame equal the model.
     - Receive checks, Time extension
   * - ``test_epoch_rollover_in_window``
     - Time extension across epochs, in a frame across a 2^36 epoch boundary with pairs whose windows straddle it.
     - Time extension
   * - ``test_epoch_in_second_half``
     - An epoch packet of the current epoch on link 1 in an open frame, with the time base in the second half of that
       epoch, followed at once by five singles 3,000 to 1,000 LSB behind the time base. ``R`` is kept, so the singles
       keep their times and pair with link 3. The frame equals the model with no time error and ``LINK_ERROR`` clear.
     - Time extension, Interrupts
   * - ``test_epoch_beside_boundary``
     - The epoch packet of the next epoch sent on links 0 and 1 eight and four cycles before the time base crosses a
       2^36 boundary, on links 2 and 3 with their first packet after it, and again on link 3 once ``R`` has passed
       the boundary. Pairs of links 0 and 2 and of links 1 and 3 straddle the boundary, and the frame equals the model.
     - Time extension
   * - ``test_epoch_before_reference``
     - Just after a 2^36 boundary, link 1 sends the epoch packet of the new epoch and then one naming the epoch
       before it, which puts ``R`` one LSB below the boundary. Five singles straddling the boundary keep their times
       and pair with link 3, and the frame equals the model with no time error and ``LINK_ERROR`` clear.
     - Time extension, Interrupts
   * - ``test_time_wrap_frame``
     - The time wrap at 2^48, in a frame across the wrap of the time base with pairs whose windows straddle it.
     - Time extension
   * - ``test_time_check_boundaries``
     - The time check and the watchdog exactly at ``WATCHDOG_LIMIT`` and one LSB past it. With the time base held,
       singles and heartbeats exactly the limit ahead of and behind it pass the time check and those one LSB further
       fail it. A lane whose newest time is exactly the limit behind stays out of the stall, and stalls once the time
       base steps one LSB on.
     - Time extension, Link watchdog
   * - ``test_link_stalled_register``
     - Watchdog stall and recovery on a silent link. Its ``LINK_STALLED`` bit is set, ``WATCHDOG`` counts exactly
       one entry, and a heartbeat clears the bit.
     - Link watchdog, Registers, Counters
   * - ``test_link_silent_frame``
     - Link 2 silent for a whole frame. Its lane stalls, with ``WATCHDOG`` and ``LINK_STALLED``, and the other links
       are exact.
     - Link watchdog
   * - ``test_dead_link_rated_load``
     - Link 1 dies at the arm while the others run 12 M singles/s. No healthy ``tready`` falls, and only link 1
       stalls.
     - Link watchdog
   * - ``test_watchdog_meets_accept``
     - A heartbeat on a silent link accepted from six cycles before to two cycles after the cycle in which the lane
       would enter the stalled state. Accepted by that cycle it keeps the lane out of the stall, and accepted later
       it finds the lane stalled, counted in ``WATCHDOG`` and raising ``LINK_WATCHDOG``.
     - Link watchdog, Time base sampling, Interrupts
   * - ``test_watchdog_exit_and_reset_load``
     - A heartbeat on a stalled link that passes the time check and leaves ``N`` just past ``WATCHDOG_LIMIT``. It
       ends the stall, and the lane stalls again two cycles later with one more ``WATCHDOG`` and ``LINK_WATCHDOG``. A
       heartbeat at the time base then ends the stall for good. A reset with the link silent follows, whose stall
       entry shows that ``N`` took the time base of the last cycle of reset.
     - Link watchdog, Time base sampling, Reset
   * - ``test_tready_low_on_full_buffer``
     - A burst on link 0 while link 1 holds the merge back fills the lane, the reorder buffer and the receive
       buffer. ``tready`` falls, ``TREADY_LOW`` counts exactly the low cycles seen at the port, and no single is lost.
     - Receive checks, Counters
   * - ``test_disable_with_full_receive_buffer``
     - Link 0 disabled in cycle ``H`` while its receive buffer is full and ``tready`` low, because a silent link 1
       holds the merge. ``tready`` is high from ``H + 3``, ``TREADY_LOW`` counts up to ``H + 1``, and the packets
       whose trailer was taken by ``H`` count in ``PACKETS`` as the model gives. Enabled again on a quiet link, it
       takes the next word as a header.
     - Receive checks, Counters
   * - ``test_link_disable_and_enable``
     - A disabled link keeps ``tready`` high, counts nothing and never holds the merge, and once enabled again it is
       exact from its first word.
     - Receive checks
   * - ``test_enable_resync_cases``
     - The first word after an enable, between frames on a quiet link: a framing skip to ``tlast`` kept across a
       disable with no word, a packet cut by a disable, a packet begun while disabled and ended after the enable, and
       a whole packet sent while disabled, with any sequence number after the enable. The receive counters,
       ``PACKETS`` included, equal the model after each case.
     - Receive checks, Counters
   * - ``test_reenable_counters``
     - Enables and disables between 1 and 64 cycles before an arm, with singles in flight to the reorder buffer. It
       runs the first four cases of ``top_merge_tests.py::test_reenable_before_arm`` and compares the counters of the
       link enabled again with the model.
     - Receive checks, Reorder
   * - ``test_reenable_long_packets``
     - Links disabled for a few cycles while they send long packets at a high rate, so the enable can come while
       singles accepted before the disable are still on their way to the reorder buffer. The counters of the link
       enabled again equal the model.
     - Receive checks, Reorder
   * - ``test_rated_load``
     - 12 M singles/s per link with a memory latency of 120 cycles and backpressure, with no loss up to the window
       engines.
     - Receive checks, Reorder
   * - ``test_rejected_items_keep_reference``
     - A single of another link, and singles and heartbeats that fail the time check, each almost half the stamp range
       from ``R`` on either side and followed by a single of the link that passes the time check only when extended from
       ``R``. No rejected item moves ``R``, and the counter moves equal the rules and the receive model.
     - Time extension, Receive checks
   * - ``test_stall_kept_by_rejected_items``
     - A stalled lane that receives heartbeats failing the time check on both sides, a heartbeat with a bad CRC, a
       single of another link, a single failing the time check, an epoch packet, a framing error and an empty singles
       packet. None of them ends the stall or counts in ``WATCHDOG``, ``LINK_WATCHDOG`` stays clear, and a heartbeat at
       the time base then ends the stall.
     - Link watchdog, Receive checks
   * - ``test_stalled_lane_reloads_reference``
     - Link 1 stalled while the time base steps by 2^40 + 2^35 + 2^20 LSB. A single of another link and one failing
       the time check leave the lane stalled. Three singles a few thousand LSB behind the time base then pass the
       time check, the first extended from ``R`` loaded from the time base, and end the stall. Extended from the last
       time accepted before the stall, each would fail.
     - Time extension, Link watchdog
   * - ``test_epoch_taken_while_stalled``
     - The same step on link 2, then an epoch packet naming the epoch before the step and, right behind it, three
       singles near the time base. The epoch packet does not end the stall, so ``R`` is loaded from the time base
       again and the singles pass the time check.
     - Time extension, Link watchdog
   * - ``test_stall_kept_past_half_range``
     - Link 3 stalled while the time base steps by 2^46 LSB and then by 2^46 + 2^40 + 2^35 + 2^20 LSB, so that the
       time base is more than 2^47 past ``N``. The lane stays stalled with ``R`` following the time base, and three
       singles near the time base pass the time check and end the stall.
     - Link watchdog, Time extension
   * - ``test_enable_reloads_lane_times``
     - Link 3 enabled again after the time base has jumped by 2^40 + 2^20 LSB while it was disabled. The lane does not
       stall, its first packet passes the time check, and of two singles 8,000 LSB either side of the reloaded ``T -
       HORIZON`` only the earlier is late.
     - Time extension, Link watchdog, Reorder
   * - ``test_bad_header_with_tlast``
     - Headers with a wrong sync, type 0, a count of 31, an epoch count of 0 and a heartbeat count of 2 that end on
       ``tlast``, and a packet whose ``tlast`` comes on its first payload word, each followed at once by a good packet
       that is counted in full. Then a sequence gap across the wrap, from 0xFFFE to 0x0002, counts 4 lost packets.
     - Link format, Receive checks
   * - ``test_energy_rejects_across_disable``
     - Packets of 30 singles on link 1 whose calibrated energies all fall outside the window, with no frame armed and
       ``LINK_ENABLE`` disabling the link at a handshake swept across the payload. ``ENERGY_REJECTS`` grows by the words
       accepted before the disable reaches the link, ``SINGLES`` by 30 whenever the trailer came first, and the link
       counters over all rounds equal the model.
     - Receive checks, Calibration
   * - ``test_held_words_across_wrap``
     - The histogram memory holds ``ARREADY`` and ``AWREADY`` low from the arm of a frame with 60 pairs on links 0
       to 2, and 200 singles on link 3 past the stop fill its lane and its receive buffer, so its ``tready`` is low.
       With every link quiet, the time base then steps 16 times by 2^44 LSB, 2^48 in all, 100 cycles apart. Once
       the memory answers, the words that waited in the receive buffer are time errors and none of their singles
       reaches the gate or the histograms. The held frame and a frame after it equal the model.
     - Time base sampling, Receive checks, Time extension
   * - ``test_held_words_across_wrap_and_300``
     - The same with the burst on link 1 and the last step 300 LSB longer, 2^48 + 300 LSB in all.
     - as above
   * - ``test_quiet_link_across_wrap``
     - Link 2 sends no word while the time base steps 16 times by 2^44 LSB, and the other links send heartbeats
       after each step. Link 2 stalls at the first step and stays stalled, with one ``WATCHDOG`` entry and its
       ``LINK_STALLED`` bit, while every other link counts one stall a step. A frame with traffic on the other links
       closes and equals the model, and a heartbeat of link 2 then ends its stall.
     - Link watchdog, Frames

The receive counters of ``test_enable_resync_cases``, ``test_disable_with_full_receive_buffer``,
``test_energy_rejects_across_disable`` and ``test_time_check_boundaries`` are predicted by the link model of ``dv/model/link.py`` from the words the testbench
sent. The boundary test holds the time base, so every time check and the watchdog compare with one known value.

The link model applies the stall rule at each word it is given, with the time base the word was sent with. A quiet
link sends no word while its lane enters the stall, so the three stall tests also give the model the time base at
which ``LINK_STALLED`` first read set. The model must accept their singles at the times they were sent with.

The three epoch tests insert their epoch packets and singles into the planned traffic of a link and number the
packets after them again. Each replays the link through the link model to check that every epoch packet moves ``R``
the way the test names it (kept, to the start of the epoch or to the last LSB of the epoch), so a change of the
traffic that loses the case fails the test.

For a link disabled and enabled again, the model places each enable change at the cycle of its ``LINK_ENABLE`` write
handshake and follows every payload word by its acceptance cycle. A write refused with SLVERR changes no enable in the
model. The counters of the link must match the model with each disable applied exactly at its write handshake, but
``RELEASED`` may fall short by the singles that the flush of the lane FIFO can catch, because that flush depends on
timing the ports do not show.

In the two held-words tests the model takes the last 64 payload words that the busy link handed over before
``tready`` went low as the words of the full receive buffer (``buffer_waits`` in ``dv/model/link.py``), and judges
each at the end of the wait. The time base keeps running between the steps, so the words waited longer than
``WATCHDOG_LIMIT`` and fail the time check. Across exactly 2^48 LSB with a held time base they would pass it, because its distance is
modular.

``test_watchdog_meets_accept`` takes every cycle from the Time base sampling table. It places each heartbeat's
acceptance relative to the cycle in which the lane would enter the stalled state, two cycles after the first cycle
whose time base is past the limit, and checks all nine outcomes of its sweep and the cycles in which the registers
first show a stall.

Calibration and bank swap
-------------------------

The 20 tests of ``top_calib_tests.py`` cover the calibration tables, the bank swap and the late check. Calibration
fields at their ends and clamped energies are driven by ``test_energy_window_edges`` and
``top_window_tests.py::test_delayed_edges_and_class_order``, and ``ENERGY_REJECTS`` is compared in every frame check.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - What it checks
     - Sections
   * - ``test_bank_swap_in_flight``
     - A swap armed with a frame while singles stream on every lane around ``S``. Each single uses the bank its raw
       time selects, and the singles after the lane completed the swap with a raw time before ``S`` count in
       ``CALIB_LATE``.
     - Bank selection
   * - ``test_swap_at_exact_start``
     - Singles at raw times ``S - 1``, ``S`` and ``S + 1`` of a swap frame. The one at exactly ``S`` and the one after
       it use the new bank.
     - Bank selection
   * - ``test_swap_racing_close``
     - Swap frames of one and three cycles of scanner time, each armed right after the previous frame done, with
       singles at raw ``S - 1``, ``S`` and ``S + 1`` on every link. ``SWAP_DONE`` and the fall of ``SWAP_PENDING``
       come no later than ``FRAME_DONE``, the next swap arm is accepted, and every frame equals the model.
     - Bank selection, Frames, Meeting requests
   * - ``test_late_check_expiry``
     - Expiry of the late check at ``S + 2 * WATCHDOG_LIMIT``. Singles whose raw time precedes ``S`` are late checked
       from two cycles before to two cycles after the time base reaches it. Before that cycle they count in
       ``CALIB_LATE``, and from it on they reach the reorder buffer and are late behind the floor. A time base held one
       LSB short keeps the check on, and a single whose time check already sees that time base fails it.
     - Bank selection, Time base sampling
   * - ``test_late_check_after_half_range``
     - A frame more than 2^47 LSB (18.8 minutes) of time base after the last swap, so its singles precede the swap
       time in serial order. No single counts in ``CALIB_LATE``, because the late check expired at twice
       ``WATCHDOG_LIMIT`` after the swap. A frame in between keeps every gap between frames below 2^47 LSB.
     - Bank selection, Time base sampling
   * - ``test_frame_after_half_range_pause``
     - A frame armed more than 2^47 LSB after the previous one closed, with the late check of that frame's swap long
       expired. The frame equals the model and no single counts in ``CALIB_LATE``.
     - Frames, Bank selection
   * - ``test_swap_after_late_check_expiry``
     - A swap that completes after its late check expired. ``HORIZON`` is 30,000 and ``WATCHDOG_LIMIT`` 20,000. With
       the time base held at ``S + 15,000`` and the swap pending, each link sends a heartbeat at ``S + HORIZON`` and
       one cycle later a single at ``S - 2`` and one at ``S - 100 - 10 l``. The time base steps to
       ``S + 2 * WATCHDOG_LIMIT`` after the time checks of both singles, in the cycle of the first one's late check,
       and the heartbeat reaches the reorder buffer after the step. ``CALIB_LATE`` stays 0, the single that takes the
       incoming bank's offset of 1023 is merged, the other precedes the lane floor ``S`` and counts in
       ``LATE_SINGLES``, and ``SWAP_DONE`` rises after the step.
     - Bank selection, Time base sampling
   * - ``test_swap_with_disabled_link``
     - A swap armed while one link is disabled completes, and the disabled link takes the new bank as well.
     - Bank selection
   * - ``test_swap_then_reenable``
     - A swap completes while a link is disabled, and the link, enabled again before the next arm, calibrates its
       singles with the new bank. Both frames equal the model.
     - Bank selection
   * - ``test_calibration_staging``
     - A high-word write takes the last staged low word, whatever link or entry that was for. A high-word write and a
       refused low-word write leave the staged word as it was, and a read returns the shadow bank, never the staged
       word.
     - Registers, Bank selection
   * - ``test_table_swap_refused_while_pending``
     - Shadow writes refused while a swap is pending, a second swap arm refused with its ``ARM_ERROR`` bits, and
       ``SWAP_DONE``. After the swap the shadow bank holds the previous active entries.
     - Registers, Bank selection, Frame arm, Interrupts, Meeting requests
   * - ``test_arm_while_swap_pending``
     - Arms with and without ``CONTROL.SWAP`` while the swap of an armed frame is pending, refused with ``ARM_ERROR``
       0x9 and 0x1. The frame then equals the model, with ``SWAP_DONE`` raised before ``FRAME_DONE``. With the time
       base held, an arm with ``CONTROL.SWAP`` whose stop lies 2,000 LSB behind the time base is refused with bit 2
       alone and changes nothing. A stop 2^24 LSB behind is refused and one 2^24 + 1 LSB behind is accepted.
     - Frame arm, Interrupts, Meeting requests
   * - ``test_swap_lead_limit``
     - A swap at a lead of 2^47 - 2^24 refused with ``ARM_ERROR`` bit 2 and changing nothing, and one LSB less
       accepted. The same lead, and one past 2^47, are accepted without the swap. The shadow bank reads the incoming
       entries until the swap and the outgoing ones after it. Every frame is armed with no link enabled.
     - Frame arm, Bank selection, Frames, Registers
   * - ``test_calib_reserved_bits_and_arm_error``
     - Every calibration entry written with bits 63:54 set. The writes are acknowledged, both words read back as
       written, and a frame calibrated through those entries equals the model, which ignores the bits. An arm refused
       for a zero frame length and the accepted arms after it each show their outcome to an ``ARM_ERROR`` read
       presented right behind the response of the ``CONTROL`` write.
     - Calibration, Frame arm
   * - ``test_swap_completes_per_lane``
     - A swap completed on lanes 0 and 1 while lanes 2 and 3 stay behind ``S``. ``SWAP_PENDING`` stays set and shadow
       writes are refused, a shadow read returns the outgoing entry on the completed lanes and the incoming one on the
       others, and singles either side of ``S`` take the bank of their own lane.
     - Bank selection, Calibration
   * - ``test_heartbeat_passes_calibration``
     - Heartbeats on links whose local crystal 0 has a time offset of -1024 or +1023 and an energy window that rejects
       every energy. Each heartbeat sets ``T`` to its own time, so of two singles 500 LSB either side of ``h - HORIZON``
       exactly the earlier is late, and ``ENERGY_REJECTS`` stays still.
     - Calibration, Reorder
   * - ``test_energy_window_edges``
     - Raw energies one below, on and one above both window edges, gains from 0 to 4095 and offsets from -1024 to 1023
       that drive the sum past both clamps, and one-value windows at the clamped ends. ``ENERGY_REJECTS`` and
       ``RELEASED`` on every link equal the count from the calibration formula.
     - Calibration
   * - ``test_swap_arm_ends_late_check``
     - A second swap armed while the late check of the first is still on. A single before ``S1`` counts in
       ``CALIB_LATE`` before the arm and in ``LATE_SINGLES`` while the second swap is pending, and once that swap has
       completed a single before ``S2`` counts in ``CALIB_LATE`` again.
     - Bank selection
   * - ``test_bank_after_steps_while_pending``
     - A swap frame armed 40,000 LSB ahead of the time base with every link quiet, so that no lane floor reaches
       ``S``, and four steps in consecutive cycles that take the time base 2^47 + 2^43 LSB forward while the swap is
       pending. Probe singles stamped after the steps on every link take the incoming bank, whose energy window
       keeps the raw energies the outgoing bank rejects, so ``ENERGY_REJECTS`` and ``RELEASED`` move as the
       calibration formula gives for that bank. The swap frame passes with no single inside and ``SWAP_DONE``, and
       it and a frame after it equal the model.
     - Bank selection, Time base sampling
   * - ``test_bank_after_steps_past_2_48``
     - The same with a second burst of the four steps 400 cycles after the first, so the time base lies 2^48 + 2^44
       LSB past where it stood and its era wraps before the probes.
     - as above

``test_late_check_after_half_range`` and ``test_frame_after_half_range_pause`` jump the time base by 2^46 LSB at a
time with every link quiet, as the time tag test does, instead of running 18.8 minutes. The window engines receive no
item between frames, so a continuous time base would give them the same input.

``test_late_check_expiry`` takes every cycle from the Time base sampling table. It holds the time base still, steps
it forward, and predicts each single with the model from the time base of the cycles its time check and its late
check sample. It arms its swap frames at the shortest lead and then steps the held time base to one LSB before ``S``.

A single whose raw time precedes ``S`` fails the time check once the time base is more than ``WATCHDOG_LIMIT`` past
it, and the time base never steps back. The singles of ``test_swap_after_late_check_expiry`` therefore take their
time check before the step and meet the expiry and the completed swap in the cycles up to their bank selection. The
test predicts each single with the model from the time base of its time check and late check cycles. The
specification gives no cycle in which the lane floor follows a heartbeat that has reached the reorder buffer, and the
test leaves three cycles from there to the bank selection of the second single.

A frame long enough to hold singles 2^47 LSB past ``S`` writes over a million time tags, so the two bank tests
after steps read the bank of their probes from the link counters and not from list mode. The calibrated times of
the incoming bank are checked in the frame after the steps. A lane floor cannot be held behind ``S`` once the
time base is 2^47 LSB past it, because the synthetic heartbeats of the stall move it within a few cycles and a held
memory holds nothing before the swap frame opens. The top-level tests therefore show the bank that every single
after the steps must take, and ``calib_tests.py::test_bank_after_steps_while_pending`` drives the floor directly.

The model decides the bank, the completion of a swap and the expiry of the late check on long times. It places
``S`` on the time line of the bench's time base and each raw time at the value nearest the time base of its check.

``test_swap_lead_limit`` holds the time base and disables every link, so each of its frames opens and closes at the
arm and a start 2^47 LSB ahead costs no simulation time. ``test_swap_racing_close`` polls ``STATUS`` and then
``INT_STATUS``, so the read that first shows ``ARMED`` clear must also show ``SWAP_PENDING`` clear and the read after
it ``SWAP_DONE`` set.

Reorder
-------

The 3 tests of ``top_reorder_tests.py`` cover late singles and reorder overflow.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - What it checks
     - Sections
   * - ``test_late_singles_and_reorder_overflow``
     - Singles far behind their lane floor dropped as late, and a burst of 40 singles on one link that overflows its
       reorder buffer, counted exactly in the link's ``OVERFLOWS``, and a window group.
     - Reorder, Coincidence engines, Counters
   * - ``test_reorder_overflow_order``
     - A full reorder buffer meeting a single older than every held one releases that single and raises the floor, so
       the older singles behind it are late. At equal times it releases the held single, so the equal-time singles
       keep their arrival order into the window engine.
     - Reorder
   * - ``test_late_behind_new_threshold``
     - A single just behind a ``T - HORIZON`` that the item before it moved one cycle earlier. Nothing the lane holds
       is earlier than that single, so it precedes the lane floor, counts in ``LATE_SINGLES`` and never reaches the
       merge. On link 0 the single follows a heartbeat behind 30 singles that fill the receive buffer, and on link 1
       it follows the first single of its packet. On link 3 the second single lies exactly at the new
       ``T - HORIZON`` and is kept.
     - Reorder

Merge and frame gate
--------------------

The 12 tests of ``top_merge_tests.py`` cover the merge order and the frame gate. Frame start and stop, with
``BEFORE_START`` and ``AFTER_STOP``, are checked by ``top_stats_tests.py::test_per_crystal_dump``, and a frame armed
with no link enabled is also run by ``top_control_tests.py::test_config_write_meets_frame_done`` and
``top_calib_tests.py::test_swap_lead_limit``.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - What it checks
     - Sections
   * - ``test_identical_stamps``
     - Merge order at equal calibrated times, on different links and within one link.
     - Merge and frame gate
   * - ``test_between_frames_and_silent_frame``
     - Singles before the first arm count as ``BETWEEN_FRAMES``, and a frame of a few cycles that no single reaches
       still opens, closes, dumps and raises ``FRAME_DONE``.
     - Frames
   * - ``test_frame_with_no_link``
     - A frame armed with every link disabled opens and closes at once and raises ``FRAME_DONE``.
     - Frames
   * - ``test_arm_lead_after_enable``
     - A frame armed right behind the enable of link 3, with the time base held and singles calibrated up to 1023 LSB
       ahead of it passing the merge. An arm at a lead of 64 LSB is refused with ``ARM_ERROR`` bit 2 and changes
       nothing. An arm at the shortest lead of 2^10 LSB is accepted, and its frame holds every single sent inside it
       and counts none in ``AFTER_STOP``.
     - Frames, Frame arm
   * - ``test_reenable_before_arm``
     - A link disabled and enabled again 1 to 64 cycles later while its source keeps sending, with singles in flight
       to the reorder buffer, and a frame armed at once with its start close to the time base. Every single inside the
       frame equals the model.
     - Receive checks, Reorder, Frames
   * - ``test_reenable_random``
     - Random links, gaps, double toggles, packet cuts and leads of the enable before an arm.
     - Receive checks, Reorder
   * - ``test_gate_floor_ahead_of_timebase``
     - A frame passed with no item while the merge floor leads the time base. Every lane sends heartbeats 40,000 LSB
       ahead of the time base with ``HORIZON`` 1. A frame whose stop lies before the next floor opens and closes at
       once with nothing inside, when the floor taken before the arm is inside the frame, when it is just before the
       start, and when a link enabled just before the arm steps the floor back behind the start. A normal frame
       follows.
     - Frames
   * - ``test_merge_waits_on_floor_at_equal_time``
     - Six cases of singles at one time on every link, in which one or two links hold their floor at exactly that time
       and send their own single 110 to 190 cycles later. The event records leave in key order (time, link), so the
       singles of higher links waited for the holder, and no single at the floor is late.
     - Merge and frame gate, Reorder
   * - ``test_quiet_lane_across_time_steps``
     - A frame with singles on every link, then nine forward steps of the time base by 2^44 LSB (2^47 + 2^44 in
       all) while link 2 sends no single and every other link sends one after each step. The next frame is armed
       40,000 LSB ahead of the time base with singles on every link, and both frames equal the model. Every link
       counts one ``WATCHDOG`` a step, and no link is stalled after the steps.
     - Time extension, Link watchdog, Merge and frame gate, Frames
   * - ``test_quiet_lanes_across_time_steps``
     - The same steps with no link sending a single while the time base steps.
     - Time extension, Link watchdog, Merge and frame gate, Frames
   * - ``test_held_lanes_across_time_steps``
     - The same steps with no link sending a single, made while both memories are stalled from the arm of a frame
       of dense pairs, so the engines back up and the merge output stays held until the steps are done. A lane must
       move 2^47 LSB or more in all while the output is held, every item a lane hands the merge must lie less than
       2^47 LSB past the one before, and the frame and the next one must equal the model.
     - Link watchdog, Merge and frame gate, Frames
   * - ``test_arm_behind_near_wrap_step``
     - A single of link 1 waits in the merge behind the floors of the quiet links 0, 2 and 3. The time base steps
       forward by about 2^48 - 1.4 * 10^5 LSB, which stalls no lane, and a frame is armed in the next cycle, 40,000
       LSB ahead of it, with its start 20,000 LSB before the single modulo 2^48. The single lies almost 2^48 LSB
       before the start and must be counted in ``BEFORE_START``. Links 0, 2 and 3 then send singles inside the
       frame. Known issue.
     - Time extension, Eras, Frames

The enable changes of the two re-enable tests are placed in the model as Link receive and time extension describes.

``test_gate_floor_ahead_of_timebase`` sends its heartbeats beyond the rule that the time base leads every raw stamp,
because within that rule the merge floor cannot lead the time base by more than the calibration offset. The model
predicts its frames from the merge floor and the last item taken before each arm.

In the three step tests each step is made while every link is between packets, because the time check of a word
uses the time base of a later cycle than its handshake. Each module then sends heartbeats at the new time base, and
a single follows its link's first heartbeat by about 100 cycles, so ``R`` comes from that heartbeat and not from the
stalled lane. Because nothing limits how long a module may send heartbeats only, a lane's last single before the steps
and its first one after them can be more than 2^47 LSB apart. The quiet lane tests also run on the shallow 4-link
build (Configuration ranges) and at 24 links.

``test_arm_behind_near_wrap_step``, ``top_stats_tests.py::test_lane_crosses_start_an_era_early`` and
``top_lmode_tests.py::test_gate_edges_before_arm_across_near_wrap`` compare with the model on long times, with the
frame start unbounded. Their step leaves every newest received time less than ``WATCHDOG_LIMIT`` ahead of the time
base by the modular distance of Link watchdog, so no lane stalls and every lane floor stays an era behind. The model
takes the single that waits across the arm as sent after the arm, because it reaches the gate after the arm. In
``test_arm_behind_near_wrap_step`` link 1 sends no single inside the frame, because its last item before the arm reads
as inside the frame modulo 2^48, and a reorder buffer that hands the merge an item an era ahead in one move would then
keep the statistics bank from starting that lane.

``test_arm_lead_after_enable`` holds the time base still, because at the steady rate of 325.5 LSB per cycle every item
that can pass the gate before the enabled lane's first floor lags the time base of the arm by more than 1023 LSB, so
no lead would let the frame open early. With the time base held, a lead below 1024 LSB would let the frame open on a
ramp single and close at that floor.

Window engines
--------------

The 12 tests of ``top_window_tests.py`` cover the prompt and delayed window engines, their policies and the sector
table. A window group overflow is also reached by ``top_reorder_tests.py::test_late_singles_and_reorder_overflow``
and by ``test_top_ranges.py::test_range_build``, and a full delay line by ``test_delay_line_full`` and the range
builds ``min5`` and ``ends4`` (Configuration ranges).

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - What it checks
     - Sections
   * - ``test_e2e_point_and_line``
     - Take-all, in one frame of a point and a line source with randoms, checked exactly against the model.
     - Coincidence engines
   * - ``test_window_edge``
     - The prompt window edge. Singles exactly on the edge are inside, and one LSB beyond are outside.
     - Coincidence engines
   * - ``test_delayed_edges_and_class_order``
     - Delayed partners at ``u - t'`` of -1, 0, ``W`` and ``W + 1``, prompt and delayed pairs at one event time, and
       calibration entries at the ends of their fields, with energies clamped and the energy window. A second frame
       has ``RADIAL_BINS`` at or above ``TRANSAXIAL_COUNT`` and pairs of one crystal in both classes.
     - Coincidence engines, Calibration, Geometry, Meeting requests
   * - ``test_policies_sectors_and_delay``
     - Discard and highest on both engines with directed multiples and a tie, a sparse sector table, two ``DELAY``
       and ``PROMPT_WINDOW`` settings, and host table reads and shadow calibration writes while singles and pairs use
       the tables.
     - Coincidence engines, Meeting requests
   * - ``test_group_depth_policies``
     - Groups of ``M - 2`` to ``M + 1`` partners under discard, take-all and highest on both engines, with singles at
       one time and on the window edge, ties in energy decided in link order, and delayed partners at ``u - t'`` of 0,
       100, 250 and ``W``, at ``W`` of 500 and 1000 with ``DELAY`` of 12,500 and 2,500.
     - Coincidence engines
   * - ``test_sector_accept_lower_bits``
     - ``SECTOR_ACCEPT`` bits below the diagonal, which accept nothing. Row 2 bit 0 is set while row 0 bit 2 is clear,
       so the pairs of sectors 0 and 2 are refused, and row 1 bit 3 accepts sectors 1 and 3 while row 3 bit 1 is
       clear. Both pair kinds are present and the frame equals the model.
     - Coincidence engines, Registers
   * - ``test_sector_table_asymmetric``
     - A sector table accepting 0-0, 0-3, 1-2 and 2-2 only, with a bit below the diagonal set, against every ordered
       link pair, highest multiples whose top-energy partner is refused or whose accepted partners tie, and delayed
       take-all groups on every link.
     - Coincidence engines, Registers
   * - ``test_frame_edges_and_open_windows``
     - Singles at ``S - 1``, ``S``, ``stop - 1`` and the stop, a single before ``S`` whose delayed copy would find
       partners inside the frame, and prompt and delayed windows still open at the stop. The gate counters and the
       counters of both engines equal a count from the placed singles.
     - Frames, Coincidence engines
   * - ``test_frame_past_half_range``
     - A frame of 2^47 + 2^41 + 4,000,000,000 LSB, in which the time base steps forward twice by 2^46 + 2^40 LSB
       with the links quiet and then to shortly before the stop. Point and line traffic before, between and after
       the steps gives prompt and delayed pairs more than 2^47 LSB after the start, and the frame with its 1,143,524
       time tags equals the model. The links stay quiet after each step until list mode has written the tags,
       because packets held behind the tags would fail the time check.
     - Frames, Coincidence engines, Records
   * - ``test_delay_line_full``
     - A burst of 1,064 singles 100 LSB apart with ``DELAY`` at 125,000 LSB and the smallest window. The first 1,024
       copies are kept, the rest and the copies of two partners of the first copy are dropped and counted in
       ``DELAY_LINE_DROPS``, their singles still pair as partners, and the line takes copies again once it has drained.
     - Coincidence engines
   * - ``test_group_expansion_held_output``
     - Prompt groups of up to 23 partners and delayed groups of up to 16, expanded into hundreds of pairs while a
       histogram read latency of 400 cycles takes every MSHR and holds both engines, under take-all and highest, with a
       burst of 34 singles that overflows. The counters of both engines equal a count from the placed singles.
     - Coincidence engines, Binning
   * - ``test_sector_rows_above_links``
     - ``SECTOR_ACCEPT`` rows 0 to 3 written with bits 4 to 31 set and rows 4 to 23 with every bit set. Every write
       gets OKAY, rows 0 to 3 read back only bits 3:0 and rows 4 to 23 read zero. Pairs on all ten sector combinations
       give ``PAIRS`` and ``REJECTS`` equal to a count from the table, and the frame equals the model.
     - Coincidence engines, Registers

``test_group_depth_policies`` and ``test_sector_table_asymmetric`` compare every engine counter, the drop counters and
the pair, TOF and bin of each event with the count from their placed singles.

LOR and TOF binning
-------------------

The 7 tests of ``top_lor_tests.py`` cover canonical order, the geometry, TOF bins and the sinogram index. The range
builds run 1 and 41 TOF bins (``test_top_ranges.py::test_range_build``).

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - What it checks
     - Sections
   * - ``test_lor_binning_cases``
     - Directed pairs for canonical order, the TOF sign, both outer TOF bins and the bin edges, the view wrap, and
       ring and radial drops, at an even TOF bin count, and delayed pairs into a counter near saturation.
     - Binning, Histogram
   * - ``test_drops_with_tof_ends``
     - Ring and radial drops, both on one pair and each rule at its edge, beside prompt and delayed pairs at TOF 0,
       ``-W`` and ``W`` and either side of the clamped bin edges, at 41 bins of 1 LSB and of 25 LSB.
     - Geometry, TOF bin
   * - ``test_tof_bin_edges``
     - Prompt pairs with TOF values on both sides of the bin edges at widths of 1023, 3, 997, 1 and 512 (41, 41, 2, 41
       and 3 bins, a window of 1000), one frame each.
     - TOF bin
   * - ``test_module_base_beyond_n``
     - ``MODULE_BASE`` of 120 and 4095 with N of 64 and R of 63, values that leave positions at N or more after the
       one subtraction and take base plus transaxial index past 4095. The pairs, drops, histograms and list mode
       follow the geometry rules as written and equal the model.
     - Geometry
   * - ``test_plane_sum_below_zero``
     - Plane sums below zero. The plane offsets put the sums of the four rings on both sides of zero, down to -2^17
       and up to 2^17, and a point source in each ring gives prompt and delayed pairs whose plane wraps modulo 2^18.
     - Geometry, Sinogram index
   * - ``test_wide_sinogram_address``
     - N of 4096, R of 4095 and 41 TOF bins, crystal map and ``MODULE_BASE`` fields at their ends, ring differences of
       -127 to 127 with three invalid, and pairs either side of the radial limit and the view wrap. Sinogram indices
       pass 2^36 and the prompt histogram wraps at 2^40. The model's indices equal the rules worked out in the test.
     - Geometry, TOF bin, Sinogram index, Histogram
   * - ``test_span_ring_difference_tables``
     - ``RING_DIFF`` loaded as the host loads it for span 3 with a maximum ring difference of 7 and for span 5 with 6,
       on 9 rings, with the table written between the two frames. Every ordered ring pair is sent, so every ring
       difference from -8 to 8 and every plane is reached. The planes, the prompt histogram and ``RING_DROPS`` equal a
       ranking of the Michelogram planes worked out in the test.
     - Geometry, Sinogram index

``test_drops_with_tof_ends`` compares every engine counter, the drop counters and the pair, TOF and bin of each event
with the count from its placed singles.

Histogram cache and its master
------------------------------

The 14 tests of ``top_hist_tests.py`` cover the histogram cache, saturation and the histogram master. Saturation is
also reached by ``top_lor_tests.py::test_lor_binning_cases``.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - What it checks
     - Sections
   * - ``test_back_to_back_bin``
     - Two and more increments to one counter back to back, and increments into a counter near saturation, with
       ``SATURATED_PROMPT`` and ``SATURATED_DELAYED``.
     - Histogram
   * - ``test_saturation_while_merging``
     - Counters 0 to 6 counts short of 65,535 and at it, hit while their lines wait 400 cycles for the read under 30%
       memory backpressure, so increments merge into MSHRs and saturate in the refill, and hit again once the line is
       cached, for both classes.
     - Histogram
   * - ``test_two_frames_same_histogram_base``
     - Two frames on one base, with the host editing the histogram between them.
     - Histogram
   * - ``test_memory_stall_no_deadlock``
     - Long stalls of both memories while pairs are held. The frame completes and stays exact.
     - Histogram
   * - ``test_addresses_above_4gib``
     - Every memory base above 4 GiB with its ignored low bits set, the delayed histogram wrapping at 2^40, and the
       ring, the buffers and the dump crossing 4 KiB. Both histograms, list mode and the dump equal the model, bursts
       split at each boundary, and status and producer writes strobe only their word.
     - Ports, Histogram, Descriptor ring
   * - ``test_axi_error_responses``
     - Error responses on both masters, counted and raising ``HIST_ERROR`` and ``LMODE_ERROR``, with their data used.
     - Histogram, Errors, Interrupts
   * - ``test_stray_histogram_read_data``
     - Three histogram read beats with no read outstanding for their IDs, in the middle of a frame's misses. Each is
       dropped and counted in ``HIST_ERRORS``, ``HIST_ERROR`` is raised, and the histograms equal the model.
     - Histogram, Errors
   * - ``test_stray_write_responses``
     - Write responses with no write outstanding, two on each master, dropped and counted in ``HIST_ERRORS`` and
       ``LMODE_ERRORS`` and raising ``HIST_ERROR`` and ``LMODE_ERROR``, while the frame around them equals the model.
       The first comes after the arm and before the frame opens, and the second in the cycle after the response of
       the last write the memory has taken.
     - Histogram, Descriptor ring, Errors, Interrupts
   * - ``test_mshr_limit_and_merges``
     - 48 pairs on 48 lines within about 150 cycles while every read takes 500 cycles. The first 32 reads carry IDs 0 to
       31, the reads in flight peak at exactly 32 with no ID or line read twice while outstanding, later increments
       merge into MSHRs, and every counter equals the pairs sent to it.
     - Histogram
   * - ``test_read_beat_before_arready``
     - Three read beats carrying the ID of a read address that still waits for ``arready``. Each is dropped and counted
       in ``HIST_ERRORS``, ``HIST_ERROR`` is raised, and the waiting read is then issued and served as usual.
     - Histogram, Errors
   * - ``test_error_responses_use_data``
     - Half of the histogram reads and writes of a frame answered with ``SLVERR`` or ``DECERR``, on lines the host
       filled with counts up to 65,535. The data of each error read is used, each error response counts once in
       ``HIST_ERRORS``, and both histograms equal the preloaded counts plus the frame's pairs.
     - Histogram, Errors
   * - ``test_done_waits_for_write_responses``
     - Every histogram write response held for 6,000 cycles from the frame close. ``FRAME_DONE`` stays low and no dump
       beat is written until the last response, and the master issues nothing more until the next arm.
     - Histogram, Statistics
   * - ``test_read_waits_for_write_back``
     - 80 lines, more than the cache holds, hit three times in turn while write responses take 150 cycles. No line is
       read while its write waits for its response, and reads of such lines follow the response within four cycles.
     - Histogram
   * - ``test_write_response_before_write_data``
     - A write response sent while the memory holds the address of a write-back without its data, or the data without
       the address. It is dropped and counted in ``HIST_ERRORS`` at once, ``HIST_ERROR`` is raised, and the frame
       completes equal to the model.
     - Histogram, Errors

``test_saturation_while_merging`` predicts the end value of every preloaded counter and both ``SATURATED_*`` counts
from its placements. ``test_stray_histogram_read_data`` holds every ready of the bench memory low while its
beat is presented, so no read address can take the beat's ID first.

``test_stray_write_responses`` holds every ready of the bench memory low and holds back the memory's own write
responses until every write taken has its address and data in and the master presents a further write address. The
stray response then follows the last due response, so no write is outstanding in its cycle by the rule of either
master.

List mode and the host ring
---------------------------

The 32 tests of ``top_lmode_tests.py`` cover records and tags, gate edges, the descriptor ring and loss.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - What it checks
     - Sections
   * - ``test_time_tags``
     - A frame longer than 1 ms gets its time tag at ``S + 125,000,000``, with the time base jumping across the quiet
       middle of the frame.
     - Records
   * - ``test_tags_frame_without_links``
     - A frame two tag periods and one LSB long, armed with no link enabled. Its open and close items reach list mode
       back to back, and both time tags are written between the frame open and frame close records.
     - Records
   * - ``test_time_tag_lost_on_full_ring``
     - A frame of two tag periods with no link enabled meets a ring with room for two records. The second tag is lost
       and counted as an other record ahead of the held frame close record. Once the host returns the buffers, a loss
       record and a gate state record with the levels of an edge before the frame come ahead of the frame close
       record, and ``FRAME_DONE`` follows.
     - Records, Loss
   * - ``test_gate_tags``
     - Gate edges before, during and after a frame. The edges inside the frame are written as gate tags in time
       order.
     - Records
   * - ``test_gate_edge_before_far_start``
     - A frame armed without ``CONTROL.SWAP`` with its start 2^47 + 2^30 LSB ahead of the time base, and a gate edge
       just after the arm. The edge is stamped before the start, so it only updates the gate levels, and the three
       edges stamped inside the frame are written as gate tags.
     - Records
   * - ``test_gate_edge_after_early_open``
     - The time base held 500 LSB before the start of an armed frame, which singles calibrated up to 1023 LSB ahead
       of it open. A gate edge in that held time only updates the gate levels, and the three edges stamped inside the
       frame once the time base runs again are written as gate tags.
     - Records
   * - ``test_gate_edges_before_arm_across_near_wrap``
     - With every link disabled, the gates change on 16 cycles in a row, the time base steps forward by
       2^48 - 100,000 LSB, and a frame is armed the next cycle, 40,000 LSB ahead of it. The edges still in the
       gate-edge FIFO at the arm were stamped before the start, although their elapsed time modulo 2^48 reads as inside
       the frame, so the frame, which opens and closes at once, must hold no gate tag. Known issue.
     - Records, Eras
   * - ``test_gate_edge_fifo_full``
     - A burst of 40 gate edges on consecutive cycles inside a frame. The 16-entry gate-edge FIFO keeps the first 16,
       and the other 24 are dropped, counted in ``LOST_OTHER``, reported at the last of them by a loss record and a
       gate state record, and raise ``LMODE_LOSS``. The edges after the burst are written again.
     - Records, Loss, Interrupts
   * - ``test_gate_edges_between_frames``
     - Twenty-four gate edges before a frame hold no room in the gate-edge FIFO, so an edge 20 cycles after the start
       is written as a gate tag and nothing is lost. The first record with gate levels carries the levels after the
       dead time.
     - Records
   * - ``test_gate_edges_dropped_outside_frame``
     - Bursts of 24 gate edges with no frame armed and between an arm and its start, neither counted in
       ``LOST_OTHER`` nor raising ``LMODE_LOSS``. The gate state records behind later event losses carry the levels of
       the last dropped edge.
     - Records, Loss, Errors
   * - ``test_gate_drops_across_arm``
     - A run of dropped gate edges from before an arm into the frame. The frame's loss record counts what
       ``LOST_OTHER`` counts, and its gate state record gives the levels after the last dropped edge.
     - Records, Loss
   * - ``test_gate_drops_across_close``
     - A run of dropped gate edges from inside a frame to after its stop. The loss records add up to ``LOST_OTHER``
       and the close record's totals, the levels the host reads are right at the close, and the next frame writes
       every one of its edges.
     - Records, Loss
   * - ``test_gate_drops_between_frames``
     - A run of dropped gate edges between two frames, the next with edges from its first cycles on. Every edge
       stamped inside that frame is a gate tag or counted in ``LOST_OTHER``, the loss records add up to
       ``LOST_OTHER``, and the levels the host reads are right.
     - Records, Loss
   * - ``test_idle_completion``
     - Sparse events in long buffers, completed by ``IDLE_TIMEOUT`` with the idle bit and each raising
       ``BUFFER_DONE``, and the last by the frame close with the frame end bit. Each status write follows its data
       responses, and each producer write follows its status response.
     - Descriptor ring, Meeting requests, Interrupts
   * - ``test_idle_timeout_meets_record``
     - Events that reach list mode alone or in twos and threes, ``IDLE_TIMEOUT - 2`` to ``IDLE_TIMEOUT + 2`` cycles
       apart. A record that arrives in the cycle the idle count runs out goes into the buffer and starts the count
       again, and one a cycle later starts a new buffer, as the model groups them.
     - Descriptor ring, Meeting requests
   * - ``test_zero_length_descriptor``
     - Descriptors of zero length, filled as 32-byte buffers of two records.
     - Descriptor ring
   * - ``test_descriptor_ignored_bits``
     - Descriptors with address bits 63:40 and 4:0 set, length bits 31:24 set, and lengths below 32 and off the
       32-byte grid. Every buffer is filled to its rounded size or ends the frame, and no beat lands past that size.
     - Descriptor ring
   * - ``test_descriptor_ownership``
     - Ownership, with ``RING_CONSUMER`` starting below zero and crossing 2^32. The host holds each buffer with a trap
       descriptor in its slot and writes the real one just before it advances ``RING_CONSUMER``, which trails the
       buffers taken by five, so the block owns three of eight descriptors. One buffer is held until the ring runs
       full and events are lost. No descriptor is read before the first arm, and no record reaches the trap.
     - Descriptor ring
   * - ``test_descriptor_index_wrap``
     - The block's descriptor index across 2^32. Buffers 2^32 - 2 to 3 land in their slots with their status words,
       and the producer index and ``RING_PRODUCER`` wrap to zero and on. With ``RING_CONSUMER`` at 2^32 - 1 the block
       fills the four buffers it owns, reads no fifth descriptor and writes no held buffer until ``RING_CONSUMER``
       passes zero.
     - Descriptor ring
   * - ``test_ring_moved_between_frames``
     - A new ring base, size and set of buffers written between two frames. The descriptors read ahead from the old
       ring are dropped, and the second frame's records land in the new buffers only.
     - Descriptor ring, Meeting requests
   * - ``test_descriptor_read_errors``
     - SLVERR on the first three descriptor reads after an arm. Their data are used, so the records land as the model
       predicts, and each response counts in ``LMODE_ERRORS`` and raises ``LMODE_ERROR``.
     - Descriptor ring, Errors
   * - ``test_list_mode_read_ids_and_stray_data``
     - Descriptor read data with ID 0x1B, which the block does not check, and between frames a read beat with no
       read outstanding, dropped, counted in ``LMODE_ERRORS`` and raising ``LMODE_ERROR``. No list-mode write burst,
       of records or of the dump, is longer than 16 beats.
     - Descriptor ring, Errors, Interrupts, Statistics
   * - ``test_small_buffers_write_stall``
     - Write addresses held back by the memory from before an arm until the frame close record reaches list mode,
       with three rings in turn: 64 buffers of 32 bytes, 32 buffers of 64 bytes that each start on the last beat of a
       4 KiB page, and 8 buffers of 32 bytes. No record is lost while the ring owns a buffer with room and the
       64-record queue has room. In the third frame the records after the first 16 are lost, and the frame close
       record waits for a returned buffer behind a loss record and a gate state record.
     - Descriptor ring, Loss
   * - ``test_ring_fills_mid_frame``
     - The host stops returning buffers in mid-frame, so records are lost and counted. The events written are an
       ordered subset of the model's, written plus lost equals the model's count of each class, and the histograms
       stay exact.
     - Loss
   * - ``test_close_held_for_free_buffer``
     - No buffer is returned during a frame, so the ring is full at frame close. The records past the ring are lost
       and counted in ``LOST_*`` with their loss and gate state records, the frame close record waits for the one
       buffer then returned, and ``FRAME_DONE`` follows it.
     - Loss
   * - ``test_full_ring_idle_timeout``
     - A ring of two 4-record buffers with a 60-cycle idle timeout, held twice in the frame, so buffers complete idle
       next to a full ring and records are lost. The loss records, close totals and ``LOST_*`` agree.
     - Descriptor ring, Loss
   * - ``test_stress_small_ring_seed_19``
     - Back-to-back frames with random host requests between them on a ring of four 256-byte buffers that the host
       holds now and then, so records are lost and frame close records wait for a buffer, seed 19.
     - Loss
   * - ``test_loss_totals_saturate``
     - Frame close loss totals saturating at 2^24 - 1 while ``LOST_PROMPT`` and ``LOST_DELAYED`` count on past it.
     - Records, Loss
   * - ``test_loss_counts_wrap``
     - A loss run whose counts, ``LOST_PROMPT`` and ``LOST_DELAYED`` pass 2^32 and wrap, reading the same as
       per-stage counters 22 and 23, with the frame close totals held at 2^24 - 1.
     - Loss, Registers
   * - ``test_descriptor_wait_after_arm``
     - A descriptor read latency of 1,200 cycles from an arm whose frame opens about 100 cycles later. The descriptors
       are read again at the arm, records wait for the read and none is lost, each descriptor read is one beat of the
       ring, and every buffer that ends on half a beat holds its zero pad record.
     - Descriptor ring
   * - ``test_descriptor_wait_after_return``
     - Six buffers returned to a full ring while descriptor reads take 1,500 cycles. No event is lost after the block
       has seen the ``RING_CONSUMER`` write, the loss record holds the count read then, and the written events are an
       ordered subset of the model's that adds up to it with the lost ones.
     - Descriptor ring, Loss
   * - ``test_loss_record_waits_for_room``
     - A ring of 32-byte buffers run full. One returned buffer has no room for the loss record, the gate state record
       and the next record, so nothing is written for 1,500 cycles while ``LOST_*`` grow. A second one lets the loss and
       gate state records fill the first, ``tready`` never falls, and the loss counts add up to ``LOST_*`` and the close
       record's totals.
     - Loss, Descriptor ring

Gate edges dropped by a full gate-edge FIFO are reported by a loss record and a gate state record at the stamp of the
last of them, and ``test_gate_edge_fifo_full`` compares the whole record stream, that pair included, with the model.
In ``test_full_ring_idle_timeout`` the events are an ordered subset of the model's, and every buffer must end full, at
frame close or idle, exactly one of them. The stray read beat of ``test_list_mode_read_ids_and_stray_data`` is
presented with every ready of the bench memory held low, so no descriptor read can be issued in its cycle.

``test_small_buffers_write_stall`` holds ``m_axi_lmode_awready`` low through ``lmode_aw_hold``, a variable of the
testbench that it sets through the simulator, and no write address may be taken during the hold. A frame armed with no
link enabled closes at once, so a frame two tag periods long costs ``test_tags_frame_without_links`` no simulation
time, while running the time base through one tag period would take about 384,000 cycles.

``test_idle_timeout_meets_record`` drives links 0 and 2 alone and places every heartbeat itself, so each pair reaches
list mode a fixed number of cycles after the heartbeats that pass the floor over it. It compares the buffers with the
grouping the model gives and checks that the data burst of every buffer completed idle follows its last trigger by the
same number of cycles. The specification gives no cycle in which a record goes into its buffer, so that number is
bounded below only. A record goes in no earlier than the cycle after its trigger is accepted. Each idle buffer's status
write must therefore come after the cycle ``IDLE_TIMEOUT`` cycles later, and a padded last beat no earlier than that
cycle.

Three tests start from counts loaded into the simulator's copy of the list-mode flops, because reaching them by
counting takes 2^24 lost events or 2^32 buffers. In each, the model starts from the loaded values.

* ``test_loss_totals_saturate`` loads the frame loss totals of the frame close record (``frame_lost_prompt_q`` and
  ``frame_lost_delayed_q`` in ``bx_lmode_place``) and the ``LOST_PROMPT`` and ``LOST_DELAYED`` counters
  (``counters_q`` 2 and 3 in ``bx_lmode``) after the frame open record has been completed alone by the idle timeout
  and before the first single of the frame is stamped.
* ``test_descriptor_index_wrap`` loads every flop that holds the descriptor index (``fetch_index_q`` and
  ``receive_index_q`` in ``bx_lmode_fetch``, ``buffer_index_q`` and ``next_index_q`` in ``bx_lmode_place``,
  ``producer_q`` and ``producer_shown_q`` in ``bx_lmode_write``) after reset and before the first arm, when no
  descriptor has been read.
* ``test_loss_counts_wrap`` loads the run counts (``since_prompt_q`` and ``since_delayed_q``), the frame loss totals
  and the ``LOST_PROMPT`` and ``LOST_DELAYED`` counters at the first record dropped in its frame, adding the same
  amounts to the counts and counters, and the model adds them to the first loss record and the registers.

In the first two, a register read checks the load before the test goes on.

Statistics dump
---------------

The 6 tests of ``top_stats_tests.py`` cover the per-crystal dump and the counters it copies.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - What it checks
     - Sections
   * - ``test_per_crystal_dump``
     - Two frames with singles before the start and after the stop, counted in ``BEFORE_START`` and ``AFTER_STOP``.
       Each dump holds exactly the singles inside its own frame, with the per-link and per-stage copies.
     - Statistics, Frames
   * - ``test_dump_with_disabled_link``
     - A frame with link 2 disabled while its source keeps sending. The dump writes every beat once, link 2's
       crystals stay at zero, and its per-link counters stand still.
     - Statistics, Receive checks
   * - ``test_counters_wrap``
     - Per-link and per-crystal counters wrapping at 2^32, with the neighbours of a per-crystal counter in the same
       RAM word unchanged.
     - Counters, Statistics
   * - ``test_dump_copies_and_timing``
     - Every link silent after the frame's traffic, so the per-link and per-stage copies in the dump equal the registers
       exactly. The dump starts after the last histogram write response and the producer write of the frame's last
       buffer, and writes its beats once each in address order, one per cycle.
     - Statistics
   * - ``test_dump_write_errors``
     - ``SLVERR`` or ``DECERR`` on three dump bursts, with every write response 200 cycles late. The dump still writes
       every beat once in address order, each error counts in ``LMODE_ERRORS`` and raises ``LMODE_ERROR``,
       ``FRAME_DONE`` follows the last dump response, and the dump of a clean frame after it holds only its own
       singles.
     - Statistics, Errors, Interrupts
   * - ``test_lane_crosses_start_an_era_early``
     - Link 1 keeps one single in its reorder buffer behind a floor marker ``HORIZON`` LSB earlier. After a forward
       step of the time base by about 2^48 - 1.3 * 10^5 LSB, a frame is armed in the next cycle with its start 5,000
       LSB before the single modulo 2^48, so the lane's elapsed time falls from the marker to the single. The single
       lies almost 2^48 LSB before the start, and the dump must not count it. Every link then sends singles inside
       the frame. Known issue.
     - Statistics, Eras

``test_counters_wrap`` loads counters near 2^32 into the simulator's copy of the counter flops and of one per-crystal
RAM word, because a wrap by counting would take 2^32 events. ``test_dump_with_disabled_link`` leaves link 2 out of the
model's link counters, because the link counts heartbeats from reset until the testbench disables it, and requires
them unchanged across the frame instead.

Registers, frames and interrupt
-------------------------------

The 16 tests of ``top_control_tests.py`` cover the register map, the configuration lock, the frame arm, the interrupt
and host requests that meet events of the block.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - What it checks
     - Sections
   * - ``test_register_access_rules``
     - Reset values, SLVERR cases, masks, W1C, ``irq_o``, the configuration lock, ``TIMEBASE_LO`` and the latched
       ``TIMEBASE_HI``, and ``FRAME_DONE``, ``ARM_REFUSED`` and ``INIT_DONE``.
     - Registers, Interrupts
   * - ``test_register_range_walk``
     - Every writable register written with its field value, the field + 1, all ones and its range ends, and
       ``RADIAL_BINS`` against the held ``TRANSAXIAL_COUNT``. The response and the read-back follow the register
       model.
     - Registers
   * - ``test_table_access_rules``
     - Crystal map writes drop bits 31:16, ring-difference entries keep all 32 bits, and a table write with partial
       strobes is refused and changes nothing. A refused calibration low word is not staged, the last entry of each
       table window is mapped and the offset past the crystal map is not, and address bits 31:24 are ignored on
       writes.
     - Registers
   * - ``test_lock_and_interrupt_rules``
     - Every locked register and table, entries at or above L included, written in an open frame under traffic and
       refused with its value kept, and unlocked writes taken. An arm refused in the frame, ``irq_o`` against
       ``INT_ENABLE``, W1C writes of zero and of bits above 9, and the locked writes taken after frame done.
     - Registers, Interrupts, Frame arm
   * - ``test_link_enable_locked_in_frame``
     - A ``LINK_ENABLE`` write that would disable link 3 in an open frame with traffic gets SLVERR and changes
       nothing, and the same write after frame done is taken. ``LINK_ENABLE`` writes right behind an arm's write
       handshake and in the cycle before and the cycle of frame done are refused, and one in the cycle after frame
       done is taken.
     - Registers, Meeting requests
   * - ``test_timebase_latch_and_tags``
     - ``TIMEBASE_HI`` keeps the bits latched by the ``TIMEBASE_LO`` read across a jump of the time base. In a frame
       of two tag periods, gate edges stamped exactly at the start and at the first tag time are written, the second
       after its tag, and an edge stamped exactly at the stop is not.
     - Registers, Records
   * - ``test_host_port_and_reset_cases``
     - A read and a write pending in one cycle, with the read served ahead of a write whose data are held back. Arms
       refused for a start already passed and a stop before the start, ``STATUS.ARMED``, ``OPEN`` and ``CLOSING`` as
       the host reads them, a lane that takes ``R`` from the time base while stalled, and a reset in a link packet
       whose source carries on and in a host write, which gets no response.
     - Meeting requests, Frame arm, Link watchdog, Reset
   * - ``test_swap_without_arm``
     - ``CONTROL.SWAP`` written without ``ARM`` is acknowledged with OKAY and arms nothing, with no frame, no pending
       swap and no interrupt source, and the shadow bank still takes writes.
     - Meeting requests
   * - ``test_clear_meets_event``
     - A W1C write to ``LINK_ERROR`` from two cycles before to two cycles after the cycle in which a CRC error raises
       the bit. The bit stays set unless the write comes later.
     - Meeting requests, Interrupts
   * - ``test_arm_meets_frame_done``
     - An arm from two cycles before to two cycles after the cycle that raises ``FRAME_DONE``, refused with
       ``ARM_ERROR`` bit 0 up to and including that cycle and accepted after it.
     - Meeting requests, Frame arm
   * - ``test_config_write_meets_frame_done``
     - ``HORIZON`` writes from two cycles before to two cycles after the cycle that raises ``FRAME_DONE``, refused as
       locked up to and including that cycle and taken after it. Reads of ``STATUS`` and ``INT_STATUS`` timed around
       that cycle see ``ARMED`` fall in the cycle ``FRAME_DONE`` is set. Each frame is armed with no link enabled and
       writes only its open and close records.
     - Meeting requests, Frame arm, Frames
   * - ``test_arm_meets_stage_event``
     - An accepted arm from six cycles before to two cycles after the cycle in which a stray histogram beat counts in
       ``HIST_ERRORS``. The arm clears the counter in the third cycle after its handshake, so the beat is cleared when
       it counts in that cycle or before and is counted when it counts later.
     - Meeting requests, Counters
   * - ``test_arm_meets_list_mode_error``
     - The same sweep around an error response to a descriptor read, which counts in ``LMODE_ERRORS`` through a late
       register.
     - Meeting requests, Counters
   * - ``test_stress_seed_5``
     - Back-to-back frames with random host requests between them, memory backpressure and a reset in a frame, seed
       5.
     - Frame arm, Reset, Descriptor ring
   * - ``test_stress_seed_12``
     - The same as ``test_stress_seed_5``, seed 12.
     - Frame arm, Reset, Descriptor ring
   * - ``test_stress_seed_4``
     - The same with 10% ready gaps and a 300-cycle read latency, seed 4.
     - Frame arm, Reset, Descriptor ring

Six tests place a host write in a chosen cycle relative to an event of the block: ``test_clear_meets_event``,
``test_arm_meets_frame_done``, ``test_arm_meets_stage_event``, ``test_arm_meets_list_mode_error``,
``test_config_write_meets_frame_done`` and ``test_link_enable_locked_in_frame``. Each test first measures the
testbench latencies it needs. These are the cycles from a queued link packet to its trailer, from the trailer to
``irq_o`` and from issuing a write or a read to its handshake, and how many cycles ``irq_o`` follows ``INT_STATUS`` or
a counter first shows its event. The last two are found with reads timed around an event (a read returns the value
held in the cycle after its address was accepted). A write belongs to the cycle in which its address and data
handshakes have both completed, and an event to the cycle before ``INT_STATUS`` or the counter first holds it.

Each test then sweeps the write from two cycles before the event (six for a counter) to two cycles after it, except
``test_link_enable_locked_in_frame``, which places its writes at exactly -1, 0 and +1. ``test_clear_meets_event``,
``test_arm_meets_frame_done`` and ``test_config_write_meets_frame_done`` fail unless they placed writes at -1, 0
and +1. The two counter tests fail unless they placed arms at -4 and -3, where the clear in the third cycle after the
handshake cuts. One counter event is a histogram read beat whose ID has no read outstanding, presented while the
master is idle between frames. The other is an error response to the descriptor read that follows a buffer returned
between frames, whose data the testbench holds until the cycle it chooses. Around frame done, the testbench holds the
write response of the last statistics dump burst, so frame done follows its release by a fixed number of cycles.
Every sweep but that of ``test_clear_meets_event`` runs with every link disabled, so each frame opens and closes at
its arm.

Resets
------

The 8 tests of ``top_reset_tests.py`` cover the reset, the initialization sweep and the values loaded from the time
base of the reset. A reset in a link packet and in a host write is run by
``top_control_tests.py::test_host_port_and_reset_cases``.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - What it checks
     - Sections
   * - ``test_reset_mid_traffic``
     - A reset during a loaded frame, with every output low while ``rst_ni`` is low, link ``tready`` and a host
       access on every port in the first cycle after reset, ``RING_PRODUCER`` back at zero, and a clean frame after
       it.
     - Reset
   * - ``test_arm_after_reset``
     - The initialization sweep. An arm in the first cycle after reset is refused until ``INIT_DONE``, and then every
       ``ARM_ERROR`` bit and ``FRAME_DONE``, ``ARM_REFUSED`` and ``INIT_DONE`` follow the arm rules.
     - Reset, Frame arm, Interrupts
   * - ``test_reset_alone_first_access``
     - A reset with no traffic after a frame, with a write and a read of one register pending in the first cycle,
       every register back at its reset value, and then a frame exact against the model.
     - Reset, Registers, Meeting requests
   * - ``test_reset_during_dump``
     - A reset while the statistics dump runs. The sweep clears every counter, so the next dumps hold only their own
       frames.
     - Reset, Statistics
   * - ``test_reset_loads_reference``
     - ``R`` and ``N`` loaded from the time base of the reset, after a jump of 2^40 LSB in reset. The singles of
       link 1 stamped near the new time base pass the time check, the lane does not stall, and the receive counters
       equal the model.
     - Reset, Time extension
   * - ``test_reset_load_cycle``
     - ``R``, ``N`` and ``T`` loaded from the last cycle of reset, with the time base jumping just over 2^35 LSB into
       that cycle and 20,000 LSB out of it, and two singles per link 2,000 LSB either side of ``T - HORIZON``, so
       exactly one of them is late. ``R`` or ``N`` from the cycle before would fail the time check or stall every
       lane, ``T`` from it would take both singles, and ``T`` from the cycle after would drop both.
     - Reset, Time extension, Reorder
   * - ``test_stress_reset_in_close_seed_23``
     - Back-to-back frames on a small ring held now and then, with the reset after one frame's stop, during its close
       or its dump, seed 23.
     - Reset
   * - ``test_reset_pulse_and_release``
     - A reset pulse of a third of a cycle in a loaded frame, with no clock edge inside it, and a reset of four cycles
       on the idle block. Every output stays low to the second edge after ``rst_ni`` rises, a host write presented from
       the first edge is taken in the cycle after that, registers and counters return to their reset values, an arm is
       refused until the sweep ends, and a frame then equals the model.
     - Reset

``test_reset_loads_reference`` jumps the time base three cycles after ``rst_n`` falls, and its receive counters are
predicted by the link model of ``dv/model/link.py`` from the words the testbench sent.

Time base steps
---------------

The 16 tests of ``top_timebase_tests.py`` step the time base forward in one cycle by 2^46, 2^47 - 2^21, 2^47 - 500 and
2^47 + 2^40 LSB. Each step size is taken in the four states of the table, one test each, named
``test_step_<size>_<state>`` with the size ``2_46``, ``2_47_less_2_21``, ``2_47_less_500`` or ``2_47_plus_2_40``. The
modules' clocks follow the step, so the first packets after it are an epoch packet of the new time and then singles or
a heartbeat stamped from the new time base.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - State
     - Stimulus at the step
     - Sections
   * - ``between_frames``
     - No frame armed, and singles on every link at 6 M/s each.
     - Time extension, Link watchdog
   * - ``in_frame``
     - An open frame of 2,400 cycles with the phantom's singles and pairs and list mode written. The step comes
       about 1,170 cycles into the frame, and the frame closes at the first floor after it.
     - Link watchdog, Frames, List mode
   * - ``swap_pending``
     - A frame of 1,500 cycles armed with ``CONTROL.SWAP`` and new tables in the shadow bank, stepped about 270
       cycles before its start. The step takes the time base past the start and the stop, so the frame opens and
       closes at once with no single inside, and the swap completes with ``SWAP_DONE`` raised.
     - Bank selection, Frames
   * - ``gates``
     - As ``in_frame``, with a gate edge every 97 cycles and one in each of the cycles before, at and after the
       step.
     - Frames, List mode

Every test then checks these results:

* ``LINK_STALLED`` reads every link stalled 6 cycles after the step and none once the traffic is over, and
  ``WATCHDOG`` counts exactly one stall per link.
* The per-link counters equal the model, and the model takes at least two singles per link after the step.
* The stepped frame, where there is one, and a frame of 2,000 cycles armed after the step with singles on every link
  each pass the frame check. With the gates toggling, the frame after the step also holds gate edges.

Each step is taken 24 cycles after a packet cut of the module model, with no word on any link from 14 cycles before
the step, because the time check of a word uses the time base of a later cycle than its handshake. Every lane has
then stalled and given its reorder buffer a synthetic heartbeat before the first word sent after the step is
judged. A word accepted before that heartbeat would end the stall with ``T`` still at the old time, and after a step
of 2^47 - 500 LSB every new time would then read as before ``T``.

The tests expect a lane to stall when ``|sext48(timebase - N)|`` exceeds ``WATCHDOG_LIMIT``, as Link watchdog
states, which also holds after a step of 2^47 - 500 LSB. After that step every new time is more than 2^47 past
``T`` and reads as before it, so with a swap pending only the synthetic heartbeats of the stall carry the lane floor
past ``S`` and complete the swap. The model takes a synthetic heartbeat into ``T`` at every word a stalled lane
receives, and compares long times. The frame after the step then uses the new bank, although its raw times are more
than 2^47 past ``S`` and read as before it in serial order.

After a step of 2^47 + 2^40 LSB every new time lies 2^47 LSB or more past the last item of each lane. The merge
floor then moves up in raised floors 2^46 LSB apart, as Merge and frame gate gives, and the model places them
between the gate's items. The armed swap frame therefore opens and closes at the first raised floor, and the open
frame closes there.

Time base steps with a held frame
---------------------------------

The six tests of ``top_steps_tests.py`` run the input of the held-frame case. A frame is armed 40,000 LSB ahead of
the time base with ``STOP`` 200,000 LSB after its start, every pair of different sectors accepted, ``PROMPT_WINDOW``
500, take-all on both engines, ``WATCHDOG_LIMIT`` 100,000 and a ring of 16. From the arm on, the bench holds the
histogram master's ``ARREADY`` and ``AWREADY`` low, so the engines fill and singles wait in the lanes. Every module
sends a heartbeat every 37 cycles (about 12,000 LSB). N times, the time base then holds for 40 cycles, steps 2^44 LSB
and runs 400 cycles with heartbeats. The memory then answers again, reads 20 cycles after their address, and a next
frame is armed 40,000 LSB ahead.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Test
     - Stimulus
     - Sections
   * - ``test_held_frame_across_time_steps``
     - 60 to 110 back-to-back pairs on random link pairs inside the frame and extra singles on one link at 1.5e-4 per
       LSB, N = 9 (2^47 + 2^44 LSB), and a point source in the next frame.
     - Time extension, Reorder, Merge and frame gate, Coincidence engines, Binning, List mode
   * - ``test_held_frame_across_time_steps_sparse``
     - The same with 30 to 50 pairs.
     - as above
   * - ``test_held_frame_across_wrap``
     - As ``test_held_frame_across_time_steps`` with N = 17 (2^48 + 2^44 LSB), a bank swap armed with the held
       frame, and 20 pairs with singles at 5e-5 per LSB on every link in the next frame.
     - Eras, Bank selection, and as above
   * - ``test_held_frame_across_wrap_sparse``
     - The same with 30 to 50 pairs.
     - as above
   * - ``test_held_busy_lane_across_time_steps``
     - 30 to 50 pairs, a bank swap, and about 400 extra singles on one link (2e-3 per LSB), so its lane holds its
       input and words wait in its receive buffer with ``tready`` low through the steps. N = 9, and the next frame as
       in ``test_held_frame_across_wrap``.
     - Receive checks, Time base sampling, Bank selection, and as above
   * - ``test_held_busy_lane_across_wrap``
     - The same with N = 17.
     - Eras, and as above

Both frames must equal the model and every pair sent must be in list mode unless the model drops it. ``MERGED`` must
read below the singles sent before the steps, so singles were held. Every link that takes its heartbeats counts one
``WATCHDOG`` stall a step and is not stalled after the steps. With 17 steps the heartbeats of a step from step 12 on lie
3 * 2^46 LSB past every item the held lanes sent before the steps, so a lane may hold its input from then on (Reorder).
Such a lane must be stalled after the steps with 12 to 18 ``WATCHDOG`` stalls, one a step up to its hold and at most one
more in the step of its hold. A link held with ``tready`` low before the steps must be stalled after them. After 17
steps the time base runs on with heartbeats until every link shows ``tready`` low or 2,500 cycles have passed, because
the model sees a hold only through ``tready``. A swap must be done with the held frame. The singles inside the frame in
the model must be those sent less those whose time check came after the first step, and in the busy-lane tests the busy
link must hold some of them.

The bench records every stretch in which a link presents a word with ``tready`` low, and the model takes the receive
buffer as full when the stretch starts. A packet takes one buffer word a word until its trailer, and from then on only
its payload words stay, so the buffer holds the words of the open packet and, before them, the last payload words of
complete packets up to 64 words in all. Payload word ``p`` of them leaves the buffer no earlier than ``p`` cycles after
the stretch ends and no later than the handshake of word ``p`` after the stretch, whose time base the model uses for its
time check. The payload words of the open packet and of later packets follow one a cycle, each checked no earlier than
its own trailer handshake. A frame check fails when the outcome of such a word would change between 2 cycles before the
earliest and 10 cycles after the latest of these.

The four tests with 17 steps or a busy lane are known issues, for one reason. A held link counts more ``TIME_ERRORS``
than the payload words of its full buffer give, one more on a link that takes only heartbeats and four more on the busy
link, and the busy link loses as many singles.

``test_shallow_steps`` of ``test_top_ranges.py`` runs all six on the shallow build (window depth 4), and
``top24_tests.py`` runs ``test_held_frame_across_time_steps_24``, ``test_held_frame_across_wrap_24``,
``test_held_busy_lane_across_time_steps_24`` and ``test_held_busy_lane_across_wrap_24`` at 24 links.

Constrained-random time base steps
----------------------------------

The eight seeds of ``top_stepsrandom_tests.py`` each draw four episodes and a final frame with traffic on every link.
An episode steps the time base past a frame's stop while the merge output may be held, makes small steps inside an
open frame, arms a frame more than 2^47 LSB ahead and steps before it, or steps with no frame armed. Steps are 1 to
2^47 - 1 LSB, each after a hold of 10 to 200 cycles, and add up past 2^47 (past 2^48 in seeds 3301 and 3323). Memory
holds of 1,800 to 6,000 cycles on both masters, on the histogram responses or on the list-mode write address cover
the steps. Every frame is compared with the model, and ``test_step_draws`` checks that the draws reach these sizes.

Seeds 3343, 3356 and 3371 run a loaded episode in place of their second stop episode. The histogram memory is held
from the arm, and one link takes Poisson singles at 1.8e-3 to 2.2e-3 per LSB through a frame of 900 to 1,200 cycles,
so its lane fills and holds its input. The time base then steps past 2^48 in steps of 1 to 2^46 LSB with heartbeats
only between them, and the memory is released after the last step. The episode fails unless the loaded link's
``TREADY_LOW`` has grown.

The model judges the words that waited in a full receive buffer by the rule of Time base steps with a held frame. The
lanes that take only heartbeats through the steps of a loaded episode release their singles in the frames after it as
the model does. Every seed other than 3307, 3314 and 3338 is a known issue:

* In seeds 3323, 3343 and 3371 a held link counts one to four more ``TIME_ERRORS`` than the payload words of its full
  receive buffer give, as in the held-frame tests.
* In seed 3301 the lanes hold their input at the lag of 3 * 2^46 LSB, but the heartbeats that wait do not fill the
  receive buffers, so ``tready`` never falls and the model passes them.
* In episodes 1 and 2 of seed 3356 every lane holds its input behind a histogram hold. The frames are checked by the
  timing-free rules, whose traffic replay judges every word at its own handshake and allows no time error.

Rules without an exact top-level check
--------------------------------------

Three rules have no exact top-level check:

* The cycles in which ``STATUS.OPEN`` and ``CLOSING`` change, because the host cannot see the frame items.
* A single released during the statistics dump is not counted. At the ports no such single can be inside the frame,
  because it would lie behind the lane floor that closed the frame and be dropped as late.
* The statistics dump yields to record, status and producer writes. At the ports the dump never meets them, because
  it starts after list mode has finished the frame and the next arm waits for frame done, so only
  ``lmode_tests.py::test_dump_beside_records`` checks it.

Port protocol checks
====================

The top-level harness ``dv/tests/top/tb_top.sv`` checks the AXI rules at the ports of bx_top in every cycle of every
test that uses it, so every top-level test at four links, at 24 links and in the range builds carries these checks. Each
checker keeps one sticky bit per rule in ``protocol_faults`` and prints the rule with the simulation time when it fires.
The watch that ``Env`` starts with every test raises on the first bit set, and so fails the test with the names of the
rules broken. The memory slaves of ``env.py`` check the fields of every request they take and fail the test in the
cycle they see a breach. While the block is held in reset only the last rule of the table applies, because a reset
abandons every transfer in flight.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Port
     - Rules
     - Checked by
   * - Histogram and list-mode masters
     - ``AWVALID``, ``WVALID`` and ``ARVALID`` held until their ready, and the payload stable while they wait.
       ``AWLEN`` at most 15 for list mode and 0 for the histogram, ``ARLEN`` 0 for both. No burst across a 4 KiB
       boundary. ``WLAST`` on the last beat of every burst and on no other, so every burst carries exactly ``AWLEN``
       + 1 beats, whether its data come before, with or after its address. No valid or ready unknown, and no payload
       unknown while its valid is high.
     - ``tb_axi_master_check``
   * - Histogram and list-mode masters
     - ``AxSIZE`` 5, INCR, ``AxCACHE`` and ``AxPROT`` 0, histogram ``awid`` 0 and list-mode IDs 0. Full strobes on
       every histogram write and every list-mode burst, and one 32-bit word on a single-beat list-mode write. No
       histogram read of a line whose write waits for its response.
     - ``AxiSlave`` in ``env.py``
   * - AXI4-Lite slave
     - ``BVALID`` and ``RVALID`` held until their ready with a stable response. A response only for a request taken in
       an earlier cycle, a write counting once both its address and data handshakes are done. One access in service
       at a time. ``BRESP`` and ``RRESP`` OKAY or SLVERR. No valid or ready unknown, and no response unknown while its
       valid is high.
     - ``tb_axil_slave_check``
   * - Link ``tready`` and ``irq_o``
     - Known in every cycle out of reset. AXI4-Stream sets no other rule on ``tready``.
     - ``tb_known_check``
   * - Every output
     - Low while the block is held in reset.
     - ``quiet_error`` of ``tb_top``

The write checker pairs the data bursts with the addresses in order and tracks up to 256 bursts that one channel runs
ahead of the other. Past that it fails, because it can no longer pair them. Every top-level test runs in Verilator,
which holds two states, so the unknown rules can fire only in the Icarus runs of the checker tests. The netlist bench
``dv/tests/gates/tb_gates.sv`` has a harness of its own without these checkers, and its watch follows only the outputs
in reset.

``dv/tests/common/test_protocol_checks.py`` tests the checkers. It drives the checkers alone in ``tb_protocol.sv``
with legal sequences, which must set no bit, and with one breach of every rule, which must set exactly that rule's
bit. It steps the memory slave through wrong ``WLAST`` and strobe cases, and it plants a fault at each checker in a
copy of the 4-link design:

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - Planted fault
     - Change at the ports of the copy
     - Rule the watch must name
   * - ``hist_arvalid_drop``
     - ``ARVALID`` low for one cycle after it waited a cycle
     - hist ARVALID fell before ARREADY
   * - ``hist_wlast_low``
     - ``WLAST`` always low
     - hist WLAST wrong
   * - ``lmode_awaddr_change``
     - address bit 5 inverted while ``AWVALID`` waits
     - lmode AW payload changed
   * - ``lmode_wdata_change``
     - data bit 0 inverted while ``WVALID`` waits
     - lmode W payload changed
   * - ``lmode_awlen_16``
     - ``AWLEN`` 15 sent as 16
     - lmode AWLEN above the limit
   * - ``lmode_awlen_one_more``
     - ``AWLEN`` below 15 sent one higher, the data unchanged
     - lmode WLAST wrong, or W beats differ from ``AWLEN`` + 1
   * - ``lmode_page_cross``
     - address bits 11:5 of every multi-beat burst set
     - lmode AW burst crosses 4 KiB
   * - ``lite_bresp_exokay``
     - OKAY write responses sent as EXOKAY
     - lite response neither OKAY nor SLVERR
   * - ``lite_bvalid_twice``
     - ``BVALID`` held one cycle past its handshake
     - lite BVALID with no write owed a response

The copy is written under ``BX_BUILD/protocol_planted``. Its ``bx_top`` is renamed ``bx_top_core`` and wrapped in a
``bx_top`` of the same ports that makes the change selected by the plusarg ``+planted``, so neither the RTL nor the
testbench holds a switch for it. The copy is built once, and each fault is run with the testbench memory busy in 25% of
cycles, through a bring-up with its swap frame and statistics dump and one phantom frame. The test passes only when the watch of ``Env`` raises with the
expected rule.

Targets at 24 links
===================

The customer's three targets are measured by the 24-link build (``dv/tests/top/top24_tests.py``), each sustained for
at least 40,000 cycles inside one frame. The settings of each run are chosen in the test and logged as it starts.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and checks
   * - ``test_sustained_singles_24``
     - Poisson singles at 12 M/s per link, all inside the energy window and within the reorder limit. tready never falls,
       every loss, overflow, late and watchdog counter stays zero, and ``MERGED``, the per-crystal dump, list mode and
       both histograms equal the model. The rate into the window engines is logged.
   * - ``test_sustained_coincidences_24``
     - Point and line sources with known TOF plus uncorrelated singles, set for 40 M/s prompt plus delayed
       coincidences within 5%. Both AXI4 masters see 120 cycles of read latency and random backpressure on every
       channel. List mode and both histograms equal the model, each histogram's sum equals its class's list-mode
       count, no loss record is written, and the histogram reads in flight are logged (mean and peak).
   * - ``test_randoms_24``
     - Uncorrelated singles only, the take-all policy and every sector pair accepted. Each pair of different sectors
       is compared with 2 tau S_a S_b T, with tau = W + 1 LSB, S measured from the per-crystal dump and the variance
       E(1 + 2W(S_a + S_b)). The seed was fixed before the first run. The test reports the pairs beyond 2 and 3 sigma
       beside the number expected by chance, the chi-square of the 276 pairs and the mean z of the pairs of each
       sector difference ``|a - b|``.
   * - ``test_randoms_24_chi_square``
     - Runs after ``test_randoms_24`` in the same simulation and takes its 276 z values. Their sum of squares must lie
       between the 0.1% and 99.9% points of the chi-square distribution with 276 degrees of freedom (209.1 and
       354.3). The test fails when ``test_randoms_24`` left no values.

The 24-link build also runs ``test_quiet_lane_across_time_steps_24`` and ``test_quiet_lanes_across_time_steps_24``,
the two time base step tests of Merge and frame gate with frames of 1,500 cycles, link 17 as the quiet link in the
first, and four of the held-frame step tests (see Time base steps with a held frame).

Three longer runs stay outside CI, each with a seed fixed before its first run. ``make soak`` runs two tests of
``soak_tests.py``, each in one frame of 400,000 cycles (1.04 ms, so the frame also holds a time tag).
``test_soak_coincidences_24`` has the stimulus and checks of ``test_sustained_coincidences_24``, and
``test_soak_singles_24`` those of ``test_sustained_singles_24``. ``make soak-coincidences`` and ``make soak-singles``
run one of them. Both tests also check that no histogram read is outstanding after frame done, and report from the
ports of the histogram and list-mode masters the mean and peak reads outstanding, and for the histogram master the
cycles with all 32 outstanding and the longest run of such cycles. The peak must not exceed 32, and the run fails when
the log of histogram reads shows none accepted in one of ten equal stretches of the frame (about 40,000 cycles each).
``make randoms`` runs
``randoms_tests.py::test_randoms_long``, the stimulus of ``test_randoms_24`` in one frame of 800,000 cycles, so the
median sector pair expects about 136 delayed pairs. The frame is compared with the model and the total must lie within 3
sigma. Each of the following checks fails a correct design with a probability of 0.1%: the chi-square of the 276 pairs
between its 0.1% and 99.9% points, the number of pairs beyond 3 sigma against a Poisson count with the mean expected by
chance, and the mean z of each sector difference times the root of its pairs within 4.09.

Configuration ranges
====================

``dv/tests/top/test_top_ranges.py`` builds bx_top at the ends and the middle of every range of the build configuration
(``dv/model/build.py`` holds the table) and runs a register check and a short phantom frame on each against the
model. The phantom holds a group larger than the window depth, TOF differences beyond both outer bins, a burst that
fills the smallest delay line and singles on the last crystal of every link.

============ ======= =================== ============= ========== ============
Build        Links   Crystals per link   Window depth  TOF bins   Delay depth
============ ======= =================== ============= ========== ============
``min5``     5       256                 4             1          64
``ends4``    4       8192                4             41         64
``mid13``    13      1024                12            21         512
``max24``    24      8192                32            41         1024
============ ======= =================== ============= ========== ============

``test_top_ranges.py::test_shallow_build`` builds the 4-link top with ``BX_CFG_SHALLOW`` of ``bx_pkg`` (window depth
4, delay depth 128, 4 histogram sets and 8 MSHRs) through the ``SHALLOW_BUILD`` parameter of ``tb_top`` and runs the two
time base step tests of Merge and frame gate on it.

Random tests
============

``dv/tests/top/test_top_random.py`` runs nineteen fixed seeds at four links, and six of the seeds that change the
block between frames (see Changes between frames). Each seed draws every run-time setting (window, delay, both policies,
the sector table, TOF binning, calibration, geometry, ring and buffer sizes) and the memory's latency and
backpressure. Seeds 3, 17, 29, 41, 58 and 76 draw ``HORIZON`` and ``WATCHDOG_LIMIT`` from narrower ranges
than the registers allow, because outside them singles arrive late or lanes stall at moments the model cannot predict.
They check list mode, both histograms, the dump and the counters against the model, and seed 41 adds link errors.
Time tags, saturation, window overflows, delay-line drops and memory error responses are not reached by these seeds
and are covered by the directed tests.

Seeds 7, 64, 93, 121, 133 and 152 draw both limits over their full register ranges and are checked by rules that hold
whatever the timing (``dv/tests/top/invariants.py``). Seeds 133 and 152 were picked by their draws before their first
run, because none of the first four makes a single late.

Seeds 211, 223 and 227 are full-range seeds that also redraw the settings of one stress regime from a generator of
their own, and every other setting stays as the seed draws it. They draw ``WATCHDOG_LIMIT`` from 24,672 LSB upward
(the module disorder, a packet cut and the largest time offset), because below that the time check drops every
single. A seed fails when the counters of its regime stay zero in every frame.

* Seed 211 (list-mode loss) gives list mode a ring of 2 or 4 descriptors of 32 or 64 bytes, and the host returns
  buffers every 2,000 to 8,000 cycles.
* Seed 223 (saturation) sends one point source within 80 mm of the centre through one accepted sector pair into 1 to
  5 TOF bins. Before each arm the testbench traces the source's lines and preloads every prompt counter they reach to
  within 0 to 2 counts of 65,535, because 65,535 pairs in one counter would take far longer than the test may run.
* Seed 227 (delay-line drops) adds a burst of 1.2 to 1.35 times ``delay_depth`` singles within one ``DELAY + W``
  (``DELAY`` 110,000 to 125,000, ``W`` 62 to 120). It accepts one sector pair, keeps the histogram read latency below
  100 cycles and draws ``WATCHDOG_LIMIT`` from 450,000, so that the burst's backlog stays inside the time check.

The testbench replays each link's traffic to find every single that could reach the merge, and the ones that surely do.
A single surely does unless it may fail the time check, may be counted in ``CALIB_LATE``, or lies more than ``HORIZON``
behind the newest earlier item of a lane that has never stalled and did not overflow in the frame. A time error is
taken as certain beyond ``WATCHDOG_LIMIT`` plus 4 cycles from the time base at the packet's trailer, and as possible
beyond ``WATCHDOG_LIMIT`` less 64 cycles. Every frame must then meet these rules:

* Every single of a good packet is released or counted once in ``RANGE_ERRORS``, ``TIME_ERRORS``,
  ``ENERGY_REJECTS``, ``CALIB_LATE`` or ``LATE_SINGLES``, with the time errors of singles and of heartbeats each
  between their certain and possible counts. The singles released since the arm equal ``MERGED`` plus the three gate
  drop counters, and the per-crystal dump adds up to ``MERGED``.
* Each crystal's dump count lies between its sure and its possible singles. Every sure single is taken as merged,
  and so is every single of a crystal whose count equals its possible singles. When the count equals its sure
  singles, the crystal's other singles are taken as lost. The rest are of unknown fate.
* Every event is an accepted pair within the window of singles that could reach the merge, written no more often
  than such pairs exist. Every group whose window holds only merged singles gives the model's pairs, less the events
  lost. A take-all group whose window also holds singles of unknown fate gives every accepted pair of its merged
  singles while all its possible partners stay below the window depth. Under discard and highest such a group can
  give any of its pairs or none, so it is left out. A delayed group is left out when its copy had ``delay_depth``
  earlier copies within ``DELAY + W`` plus the model's decision slack of 50,000 LSB. When no single is of unknown fate
  and the delay line dropped no copy, list mode holds no other event.
* The engines' pairs less ``RING_DROPS`` and ``RADIAL_DROPS`` equal the events written plus lost, and each class's
  events written plus lost lie between the pairs of its settled groups and the pairs of its possible singles.
* ``DELAY_LINE_DROPS`` is at most ``MERGED``. It is at least the copies that must wait in the line at once less
  ``delay_depth``, and at most the copies that had ``delay_depth`` earlier copies within the slack above.
* Events are in time order, and the histogram sum rule holds for each class. Each counter holds its preload plus its
  increments, stopped at 65,535. Its increments are at least its events and its settled pairs, and at most its events
  plus the class's lost events and its possible pairs. ``SATURATED_*`` lies between the increments past 65,535 that
  these bounds give, which is exact when no event was lost.
* The frame closes within the cycle budget with its open and close records, ``STATUS.ARMED``, ``OPEN`` and
  ``CLOSING`` are low after frame done, and the loss records add up to ``LOST_*``.
* ``LINK_WATCHDOG`` and ``LINK_ERROR`` are raised exactly when their counters moved, ``BUFFER_DONE`` in every frame,
  ``LMODE_LOSS`` when a record was lost and ``SWAP_DONE`` with a swap. No other source is raised.

``test_invariant_rules`` checks the take-all and delay-line rules on short streams worked out by hand, and
``test_stress_keeps_other_draws`` checks that a stress seed changes only the two limits and its regime's settings.

====== ========= ================ ========================================================================
Seed   HORIZON   WATCHDOG_LIMIT   What the draw reaches
====== ========= ================ ========================================================================
7      302,050   500,000          both limits high, 29 events in two frames
64     375,420   298,471          one reorder overflow, 124 events in two frames
93     1         633              every single and heartbeat a time error, every lane stalled, no event
121    98,613    26,096           51 to 65 watchdog stalls per link, 13 events in two frames
133    2,472     75,937           17 late singles, 15 events in two frames
152    1         333,577          55 late singles, 89 events in two frames
211    772,393   481,556          ring of 4 buffers returned every 2,055 cycles, 24 events written and 24 lost
223    423,726   92,092           78 and 83 counters preloaded, 59 and 29 increments saturated in two frames
227    209,610   463,738          burst of 1,309 singles in 115,005 LSB, 69 delay-line drops (67 to 74 bound)
====== ========= ================ ========================================================================

Epoch packets
-------------

Seeds 1404, 1409, 1413 and 1425 are model-checked seeds that also send epoch packets at random packet cuts. They draw
them from generators of their own, so every other setting stays as the seed draws it, and no other seed sends them
(``test_epoch_keeps_other_draws``). At a chosen cut the link sends an epoch packet that names the current, next or
previous epoch of the time base, then a singles packet of one to six singles, and then a heartbeat at the time base of
the cut before. The heartbeat sets ``R`` again, so a wrong ``R`` never reaches the cut's own singles. A cut next to a
2^36 boundary is chosen on 80% of the links, and any other cut on 3% to 8%. Each link keeps three cuts between two
inserts. Each single is drawn from one of four bands around the time base ``t`` of its cut:

====== =================================================================== ==============================
Band   Raw stamp                                                           Outcome when ``R`` is right
====== =================================================================== ==============================
Near   ``t - min(HORIZON - 3100, WATCHDOG_LIMIT - 40000)`` to ``t - 1000`` merged
Far    ``t - WATCHDOG_LIMIT + 40000`` to ``t - HORIZON - 134496``          accepted, then dropped as late
Behind 14,000 to 60,000 LSB beyond ``WATCHDOG_LIMIT`` behind ``t``         time error
Ahead  60,000 to 120,000 LSB beyond ``WATCHDOG_LIMIT`` ahead of ``t``      time error
====== =================================================================== ==============================

No single passes the time check ahead of the time base, because the time base must lead every raw stamp. The far band
lies more than the reorder's 60,000 LSB late margin behind a newest time four cuts old. The 40,000 LSB margin covers
the 32 payload cycles by which the receiver's time base can lead that of the trailer, which the model uses, and a seed
fails when an insert leaves more than 75 cycles after its cut. Inserts begin one ``WATCHDOG_LIMIT`` after bring-up and
keep clear of a frame's own swap start, from 100,000 LSB before it to ``WATCHDOG_LIMIT`` plus 100,000 LSB after it,
so no single that passes the time check meets the late check of a swap.

The seeds place the time base in these ways:

* Seed 1404 runs in the second half of an epoch and seed 1409 in the first half.
* Seed 1413 starts short of a boundary. After bring-up the testbench waits until the boundary is a drawn lead ahead,
  so that it falls in the first frame, and 8 inserts come within 100,000 LSB of it.
* Seed 1425 starts in a first half, and the time base jumps into the second half of its epoch before the second frame.
  The jump is made while no link is inside a packet, so every lane stalls once until its next heartbeat and
  ``LINK_WATCHDOG`` is expected in that frame.

They are compared with the model exactly, and a link's ``LATE_SINGLES`` must not exceed its far singles. A seed fails
when it sends no insert, when a jump seed sends none after its jump, or when a boundary seed sends none within
100,000 LSB of its boundary. Each seed replays every link through the receive model and logs its epoch packets by
branch of the rule (with the epoch packets that the module sends at a boundary), the singles accepted from the singles
packet after each, and the time errors. The table gives what ``make test`` reached.

==== =========== ======= ========== =========== ======================== ================ =========== ============
Seed Time base   Inserts ``R`` kept ``E << 36`` ``(E << 36) + 2^36 - 1`` Singles accepted Time errors Late singles
==== =========== ======= ========== =========== ======================== ================ =========== ============
1404 second half 15      8          4           3                        23               21          7
1409 first half  64      22         19          23                       108              94          37
1413 boundary    25      9          11          9                        42               49          16
1425 jump        58      20         16          22                       77               127         0
==== =========== ======= ========== =========== ======================== ================ =========== ============

Seed 1425 has no far band, because its ``HORIZON`` (118,248) lies above its ``WATCHDOG_LIMIT`` (89,392).

Changes between frames
----------------------

The seeds of the table below run two to four frames (five to eight for the long seeds) and change the block between
them. They draw their extra settings from generators of their own, so the seeds above draw as before. They
keep ``HORIZON`` and ``WATCHDOG_LIMIT`` as the model-checked seeds draw them and are compared with the model exactly.
A link whose enable changed is compared from reset with each change at the cycle of its write handshake, and its
``RELEASED`` may fall short by the singles a lane flush can catch.

Between frames every new seed can write:

* ``TRANSAXIAL_COUNT``, ``RADIAL_BINS`` and ``TOF_BINS``, with ``RADIAL_BINS`` written before or after the count as
  the held count allows, so that R can end at or above N. Only changed values are written.
* ``MODULE_BASE`` and ring-difference entries, ``PROMPT_WINDOW``, ``DELAY``, ``POLICY``, ``SECTOR_ACCEPT``,
  ``TOF_WIDTH`` and ``IDLE_TIMEOUT``.
* Histogram bases that are swapped, above 4 GiB or, for the prompt histogram, wrapping at 2^40 into the free memory
  below the ring, and a statistics base above 4 GiB. The dump region is cleared before each frame, and every
  histogram write must fall inside one of the two histograms.
* A new descriptor ring of 2 to 4,096 descriptors, low or above 4 GiB, whose descriptors are in memory before the
  registers point to it. The producer address then holds the consumer index, because the block's indices carry on.
* A calibration swap, loading the whole shadow bank or only some entries over the outgoing bank, with entries read
  back from the shadow bank before the arm.
* ``LINK_ENABLE``, keeping two links or more enabled.
* Up to four values the block must refuse with SLVERR (out of range, read-only, a field's upper bits set, or two
  strobes), after which every register is read back.

During each frame the host tries up to two configuration writes, which must be refused as locked. Memory latencies
run from 1 to 400 cycles for histogram reads and to 600 for list-mode reads, backpressure to 70%, memory stalls up
to 800 cycles in every frame, and there are up to seven gate edges a frame.

========== ========================== =================== ===========================================================
Group      Seeds                      In ``make test``    What the group adds
========== ========================== =================== ===========================================================
Wide       305 to 529 (24 seeds)      311, 322            the changes above, leads of 120 to 900 cycles, link errors
                                                          on 30%
Dense      702 to 812 (12 seeds)      702                 16 M pairs/s scaled by 0.6 to 1, frames of 4,000 to 8,000
                                                          cycles, enable changes while heartbeats flow, link errors
                                                          on half
Edge       902 to 1019 (12 seeds)     934                 ``LINK_ENABLE`` written just before the arm, gate edges on
                                                          the cycle of the start and within a cycle of the stop,
                                                          SLVERR on up to 20% of histogram reads and writes and 10%
                                                          of list-mode writes
Host       1103 to 1212 (12 seeds)    1194                status, ``LINK_STALLED``, time base and ``irq_o`` checks
                                                          between frames, ``CONTROL.SWAP`` alone, a second arm inside
                                                          a frame
Idle       1301 to 1366 (6 seeds)     1342                one frame armed with every link disabled
Long       601, 613, 627, 638         none                dense frames of 8,000 to 20,000 cycles
========== ========================== =================== ===========================================================

The 66 seeds of the first five groups take about 24 minutes of worker time, which ``make test`` cannot afford, so it
runs the six seeds listed above (``CHANGE_SEEDS`` in ``test_top_random.py``) in about 2.5 minutes. You run the other 60
and the long seeds with ``make random-long``, which spreads them over ``TEST_JOBS`` workers and lists its failures
against the ``KNOWN_ISSUES`` of ``test_top_random.py``. The six were picked so that ``make test`` still wraps a histogram
at 2^40 (311), bins with R above N (322), loses list-mode records (934) and arms a frame with no link enabled (1342).

A frame whose ``SECTOR_ACCEPT`` rejects every pair of different enabled sectors accepts its first two, because the
phantom's pairs cross the ring and the frame would bin nothing. ``LINK_ERROR`` is expected exactly when the model's
link error counters moved, and ``HIST_ERROR``, ``LMODE_ERROR`` and ``ARM_REFUSED`` when their responses were given.
The second arm must be refused as busy and never for the counter sweep, and its lead and swap reasons are checked
where the time base and ``SWAP_PENDING`` around the write agree on them. The new seeds do not change ``HORIZON`` or
``WATCHDOG_LIMIT`` between frames, because the model replays each link from reset with one setting, and they send no
singles between the counter reads of one frame and the next arm, because the model takes only the words sent after
the arm. A frame armed with every link disabled closes at the arm, before any gate edge inside it is stamped, so the
testbench expects no gate tag in it and no count in ``LOST_OTHER``.

Exclusions
==========

The exclusions cover code that only runs at elaboration and never in a simulated cycle:

* The width functions of ``bx_pkg`` (``*_bits``), which size ports and fields.
* The macro choice of the RAM wrapper (``pick_kind`` in ``bx_ram_sp`` and ``bx_ram_1r1w``), which picks the tiling.

A rule that no longer matches any coverage point makes the merge fail, so you must remove a rule together with its
code.
