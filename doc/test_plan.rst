======================
Borax-CP test plan
======================

Borax-CP is verified in simulation by one cocotb testbench for each unit and by the top-level testbench at four links,
both checked against the reference model or an independent model in the test. A second top-level build at 24 links runs
the rated load and the customer's three targets, and four more builds cover the ranges of the build configuration. Every test runs on Verilator with assertions on, so the concurrent assertions at the end of each module
are checked in every test.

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
     - ``top_tests.py::test_link_silent_frame``, ``top_tests.py::test_r8_dead_link_rated_load``,
       ``link_rx_tests.py::test_silent_link_watchdog_resume``, ``merge_tests.py::test_silent_frame``
   * - An epoch rollover inside an open window
     - ``bx_link_rx_time.CoverEpochMarker``, ``bx_link_rx_time.CoverEpochNextInWindow``,
       ``bx_link_rx_time.CoverEpochPreviousInWindow``, ``bx_row_compare.CoverEpochInWindow``
     - ``top_tests.py::test_epoch_rollover_in_window``, ``link_rx_tests.py::test_epoch_rollover_in_window``
   * - Identical time stamps on different links
     - ``bx_merge_node.CoverEqualHeads``, ``bx_row_compare.CoverIdenticalStamps``
     - ``top_tests.py::test_identical_stamps``, ``coinc_tests.py::test_identical_times``,
       ``merge_tests.py::test_random_lanes``
   * - A single exactly on the window edge
     - ``bx_row_compare.CoverWindowEdge``, ``bx_row_compare.CoverJustBeyondEdge``
     - ``top_tests.py::test_window_edge``, ``coinc_tests.py::test_window_edge``, ``delay_tests.py::test_window_edge``
   * - Back-to-back increments to one bin
     - ``bx_hist_access.CoverBackToBackLine``, ``bx_hist_access.CoverBackToBackDelta``, ``bx_hist_lookup.CoverMissMerged``,
       ``bx_stats_bank.CoverBackToBackWord``
     - ``top_tests.py::test_back_to_back_bin``, ``cocotb_hist.py::test_back_to_back_forwarding``,
       ``stats_tests.py::test_back_to_back``
   * - The host ring filling mid-frame
     - ``bx_lmode_place.CoverRingFullDrop``, ``bx_lmode_place.CoverDescriptorWait``,
       ``bx_lmode_place.CoverLossRecord``, ``bx_lmode_fetch.CoverRingEmpty``
     - ``top_tests.py::test_ring_fills_mid_frame``, ``lmode_tests.py::test_ring_full_mid_frame``,
       ``lmode_tests.py::test_close_with_full_ring``
   * - A table bank swap with singles in flight
     - ``bx_calib.CoverSwapWithSinglesInFlight``, ``bx_calib.CoverSwapComplete``, ``bx_calib.CoverLateDrop``,
       ``bx_calib.CoverLateCheckExpiry``, ``bx_ctrl_frame.CoverSwapArm``
     - ``top_tests.py::test_r7_bank_swap_in_flight``, ``calib_tests.py::test_bank_swap_in_flight``,
       ``calib_tests.py::test_swap_expiry``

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
       ``lmode_tests.py`` and ``top_tests.py``, and ``stats_tests.py::test_reset_mid_dump``
   * - Link receive errors
     - ``bx_link_rx_frame.CoverCrcError``, ``bx_link_rx_frame.CoverFramingError``, ``bx_link_rx_frame.CoverSequenceGap``,
       ``bx_link_rx_time.CoverRangeError``, ``bx_link_rx_time.CoverTimeError``
     - ``link_rx_tests.py::test_error_cases``, ``top_tests.py::test_link_errors_under_traffic``
   * - Link receive buffer full
     - ``bx_link_rx_frame.CoverBufferFull``
     - ``link_rx_tests.py::test_tready_full_backpressure``
   * - Error responses on the memory masters
     - ``bx_hist.CoverReadError``, ``bx_hist.CoverWriteError``, ``bx_hist.CoverUnexpectedReadData``,
       ``bx_lmode_fetch.CoverFetchError``, ``bx_lmode_write.CoverWriteError``
     - ``cocotb_hist.py::test_error_responses``, ``cocotb_hist.py::test_unexpected_read_data``,
       ``lmode_tests.py::test_error_responses``, ``top_tests.py::test_axi_error_responses``
   * - Error responses on the host port
     - ``bx_ctrl_regs.CoverWriteSlverr``, ``bx_ctrl_regs.CoverReadSlverr``, ``bx_ctrl_regs.CoverLockedWrite``,
       ``bx_ctrl_tables.CoverCalibWriteRefused``, ``bx_ctrl_frame.CoverArmRefused``, ``bx_ctrl_frame.CoverInterrupt``
     - ``top_tests.py::test_register_access_rules``, ``top_tests.py::test_r4_arm_after_reset``,
       ``top_tests.py::test_table_swap_refused_while_pending``
   * - MSHR exhaustion
     - ``bx_hist_lookup.CoverMshrExhausted``, ``bx_hist_mshr.CoverAllBusy``
     - ``cocotb_hist.py::test_mshr_exhaustion``, ``top_tests.py::test_r10_memory_stall_no_deadlock``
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
     - ``bx_delay_line.CoverLineFull``, ``bx_delay.CoverLineDrop``, ``bx_delay_line.CoverBankConflict``
     - ``delay_tests.py::test_delay_line_full`` (64-entry line), ``delay_tests.py::test_dense_traffic``
   * - Window overflow
     - ``bx_coinc.CoverWindowOverflow``, ``bx_coinc.CoverWindowFull``, ``bx_delay.CoverDelayOverflow``,
       ``bx_expander.CoverGroupOverflow``, ``bx_window.CoverFull``
     - ``coinc_tests.py::test_group_sizes``, ``coinc_tests.py::test_backpressure_stall``,
       ``delay_tests.py::test_buffer_overflow``
   * - Reorder overflow and late singles
     - ``bx_reorder.CoverOverflowRelease``, ``bx_reorder.CoverLateSingle``, ``bx_reorder.CoverFullStall``
     - ``reorder_tests.py::test_overflow``, ``reorder_tests.py::test_late_singles``,
       ``reorder_tests.py::test_saturated_backpressure``
   * - Watchdog stall and recovery
     - ``bx_link_rx_watchdog.CoverWatchdogStall``, ``bx_link_rx_watchdog.CoverStalledMarker``, ``bx_link_rx_watchdog.CoverStallRecovery``
     - ``link_rx_tests.py::test_silent_link_watchdog_resume``, ``top_tests.py::test_link_silent_frame``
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
     - ``bx_lmode_place.CoverRingFullDrop``, ``bx_lmode_place.CoverLossRecord``, ``bx_lmode_format.CoverGateDrop``
     - ``lmode_tests.py::test_ring_full_mid_frame``, ``lmode_tests.py::test_close_with_full_ring``,
       ``lmode_tests.py::test_gate_edge_burst``, ``top_tests.py::test_ring_fills_mid_frame``
   * - Descriptor idle completion
     - ``bx_lmode_place.CoverIdleCompletion``
     - ``lmode_tests.py::test_idle_completion``
   * - List-mode records, tags and buffer ends
     - ``bx_lmode_format.CoverGateEdge``, ``bx_lmode_format.CoverTimeTag``, ``bx_lmode_format.CoverGateRecord``,
       ``bx_lmode_place.CoverCloseRecord``, ``bx_lmode_place.CoverPageEnd``, ``bx_lmode_write.CoverOutstandingLimit``
     - ``lmode_tests.py::test_records_and_tags``, ``lmode_tests.py::test_sustained_rate``,
       ``lmode_tests.py::test_dump_beside_records``, ``top_tests.py::test_gate_tags``
   * - New ring between frames
     - ``bx_lmode_fetch.CoverFlushDiscard``, ``bx_lmode.CoverCounterFlush``
     - ``lmode_tests.py::test_two_frames_new_ring``
   * - Statistics dump
     - ``bx_stats.CoverDumpStart``, ``bx_stats.CoverDumpBackpressure``, ``bx_stats.CoverLaneHeld``,
       ``bx_stats_bank.CoverRoomLow``, ``bx_stats_burst.CoverPageSplit``, ``bx_lmode_write.CoverDumpIssue``,
       ``bx_lmode_write.CoverDumpBesideRecords``, ``bx_ctrl_frame.CoverStatsDumpDone``
     - ``stats_tests.py::test_counts_and_dump``, ``stats_tests.py::test_dump_duration``,
       ``lmode_tests.py::test_dump_beside_records``, ``top_tests.py::test_r4_per_crystal_dump``
   * - Frame gate
     - ``bx_frame_gate.CoverFrameOpen``, ``bx_frame_gate.CoverFrameClose``, ``bx_frame_gate.CoverSingleBeforeStart``,
       ``bx_frame_gate.CoverSingleAfterStop``, ``bx_frame_gate.CoverSingleBetweenFrames``,
       ``bx_frame_gate.CoverOpenPastStop``
     - ``merge_tests.py::test_frame_sequence``, ``merge_tests.py::test_long_frame_near_wrap``,
       ``merge_tests.py::test_frame_between_floors``, ``top_tests.py::test_r4_per_crystal_dump``
   * - Frame items in the window engines
     - ``bx_coinc.CoverFrameFlush``, ``bx_delay.CoverDelayFrameFlush``, ``bx_delay.CoverOutsideFrame``
     - ``coinc_tests.py::test_frame_open_close``, ``delay_tests.py::test_frames``
   * - First marker of a frame equal to the last one sent
     - ``bx_engine_tail.CoverRepeatedFirstMarker``
     - ``coinc_tests.py::test_first_marker_of_frame``
   * - Link enable reload
     - ``bx_reorder.CoverEnableReload``
     - ``reorder_tests.py::test_enable_reload``
   * - Backpressure and stalls
     - ``bx_engine_tail.CoverOutputStall``, ``bx_row_compare.CoverGroupStall``, ``bx_lor.CoverOutputStall``,
       ``bx_merge.CoverLaneFull``, ``bx_merge_node.CoverRightBeforeLeft``, ``bx_window.CoverPointerWrap``,
       ``bx_fifo.CoverFull``, ``bx_fifo.CoverBypass``,
       ``bx_fifo_ram.CoverStreaming``, ``bx_fifo_ram.CoverTwoEntering``, ``bx_reg_slice.CoverSkid``
     - ``coinc_tests.py::test_backpressure_stall``, ``lor_tests.py::test_backpressure``,
       ``merge_tests.py::test_throughput``, ``merge_tests.py::test_random_lanes``,
       ``bench_stream.py::random_traffic``, ``test_common.py::test_fifo_ram``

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
       beside the number expected by chance.

Configuration ranges
====================

``dv/tests/top/test_ranges.py`` builds bx_top at the ends and the middle of every range of the build configuration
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

Random tests
============

``dv/tests/top/test_random.py`` runs six fixed seeds at four links. Each seed draws every run-time setting (window,
delay, both policies, the sector table, TOF binning, calibration, geometry, ring and buffer sizes) and the memory's
latency and backpressure, and checks list mode, both histograms, the dump and the counters against the model. One
seed adds link errors. ``HORIZON`` and ``WATCHDOG_LIMIT`` are drawn from narrower ranges than the registers allow,
because outside them singles arrive late or lanes stall at moments the model cannot predict. Time tags, saturation,
window overflows, delay-line drops and memory error responses are not reached by these seeds and are covered by the
directed tests.

Exclusions
==========

The exclusions cover code that only runs at elaboration and never in a simulated cycle:

* The width functions of ``bx_pkg`` (``*_bits``), which size ports and fields.
* The macro choice of the RAM wrapper (``pick_kind`` in ``bx_ram_sp`` and ``bx_ram_1r1w``), which picks the tiling.

A rule that no longer matches any coverage point makes the merge fail, so you must remove a rule together with its
code.
