=============
Design review
=============

The architecture was reviewed against the requirements before design work started, and again later against the
requirements and the plan. Each row gives the failing case as it was shown, its severity, the fix that the design now
contains, and the test or run that covers it. A row whose test has not landed says so.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 5 38 9 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A heartbeat lifts a lane floor to newest less H while an older single is still in the reorder buffer. The merge
       emits another lane's later single first and the merged stream goes backwards.
     - critical
     - The lane floor is the earlier of newest less H and the oldest single held or in transit. Floor updates travel
       through the lane FIFO in order with the singles, and no merge node passes a floor beyond an item it holds.
     - ``dv/tests/merge`` test_r1_heartbeat_releases_held, merge proofs in ``formal/merge``
   * - R2
     - A histogram line of frame 1 stays valid in the cache, frame 2 with the same base hits it, and the line later
       writes frame 1's counts into the zeroed memory.
     - critical
     - At frame close every dirty line is written back and every line invalidated before done is reported.
     - ``dv/tests/top`` test_two_frames_same_histogram_base, ``dv/tests/hist`` test_random_two_frames
   * - R3
     - After an outage, a watchdog event or a reset with the time base above 2^47, stamps are extended against a stale
       reference and land an epoch off, or every single compares as late.
     - critical
     - The lane reference and newest time are loaded from the time base at reset, link enable and stall. A time
       further than the watchdog limit from the time base is dropped and counted. The watchdog injects a synthetic
       heartbeat so held singles leave first.
     - ``dv/tests/link_rx`` test_reset_timebase_above_2_47, test_silent_link_watchdog_resume,
       test_epoch_rollover_in_window
   * - R4
     - Per-crystal singles counters taken before the frame gate count singles outside the frame and lose an increment
       that meets the clear-on-read dump.
     - major
     - A lane counts a single only when its calibrated time is inside the armed frame. The dump starts after the
       increment queues drain, and an arm is refused until the initialization sweep has finished.
     - ``dv/tests/top`` test_arm_after_reset, test_per_crystal_dump, ``dv/tests/stats``
   * - R5
     - A 20-minute frame. A single 19 minutes after start compares as before start with modular compares, so the gate
       drops minutes of data.
     - major
     - The gate uses elapsed time from start. An arm is refused unless the start is ahead of the time base and the
       lead plus the length is below 2^48 - 2^24 (case T14).
     - ``dv/tests/merge`` test_long_frame_near_wrap, ``dv/tests/top`` test_register_access_rules
   * - R6
     - With the histogram stalled, the delayed engine's original buffer fills and drops singles at rated load.
     - major
     - A full original buffer stalls the fork. Only a buffer whose entries all lie inside the oldest copy's window is
       closed as an overflowed multiple.
     - ``dv/tests/delay`` test_backpressure_stall, ``dv/tests/top`` test_rated_load and
       test_memory_stall_no_deadlock (delayed-engine counters equal the model's under memory backpressure)
   * - R7
     - A bank swap checked against the merged floor, which lags bx_calib, calibrates singles after the swap time with
       the old bank.
     - major
     - An arm is accepted only with the start ahead of the time base, and each single's bank is chosen by its raw time
       against the swap time.
     - ``dv/tests/calib`` test_bank_swap_in_flight, ``dv/tests/top`` test_bank_swap_in_flight
   * - R8
     - A 10 us watchdog limit with one dead link needs more than the lane buffers hold, so every link's tready falls.
     - major
     - The limit defaults to 2 us and is at most 4 us.
     - ``dv/tests/top`` test_register_access_rules (``WATCHDOG_LIMIT`` range), test_dead_link_rated_load
   * - R9
     - Under the discard policy the delayed rate at rated load is far below 2W S_a S_b.
     - major
     - The delayed engine has its own policy register, reset to take-all, and the randoms test uses the count's true
       variance.
     - ``dv/tests/delay`` test_statistics (each sector pair within 3 sigma of 2W S_a S_b T with the true variance),
       ``dv/tests/top`` test_randoms_24 (276 sector pairs at 24 links, a listed chance exceedance)
   * - R10
     - bx_lor waits for the delayed engine's floor, which waits on the fork, which waits on bx_coinc, which waits on
       bx_lor.
     - major
     - Each engine forwards its output floor, computed from what it holds and its input floor, also while its input
       is stalled.
     - ``dv/tests/top`` test_memory_stall_no_deadlock, ``dv/tests/delay`` test_backpressure_stall
   * - D1
     - Recorded decision: the delayed engine opens a window for every delayed copy, so the delayed rate is exactly
       2W S_a S_b per sector pair at any singles rate.
     - decision
     - Kept. The second review extended it to the prompt engine (case S2).
     - ``dv/tests/delay`` test_statistics

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 5 38 9 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A completed bank swap keeps the rule that a raw time before the swap time is late. From 2^47 LSB (18.8 minutes)
       after the swap every single compares as before it, so bx_calib drops every single for the rest of a long frame.
     - critical
     - The late check after a completed swap expires once the time base is twice the watchdog limit past the swap
       time, and stays off until the next swap is armed.
     - ``dv/tests/calib`` test_swap_expiry
   * - S2
     - With non-paralyzable prompt groups and a window per delayed copy, the two engines group differently, so the
       delayed count overestimates the prompt randoms by about a quarter at rated load.
     - major
     - Both engines use one rule: every opener (a single, or a delayed copy) opens its own window over the later
       singles, and each group is decided alone with the multiples policy.
     - ``dv/tests/coinc`` test_random_take_all, test_group_sizes, ``dv/tests/delay`` test_random_take_all
   * - S3
     - After the host ring fills, list mode resumes with no gate state, the host sorts events into the wrong gate until
       the next edge, and a frame close during the loss loses the frame's end record.
     - major
     - Writing resumes after a loss with a loss record and a gate state record. The frame close record is
       never dropped, and it carries the frame's loss totals. Events carry their full 48-bit time, so a lost time tag
       does not make event times wrong.
     - ``dv/tests/lmode`` test_ring_full_mid_frame, test_close_with_full_ring, ``dv/tests/top``
       test_ring_fills_mid_frame
   * - S4
     - With one dead link, a healthy lane's floor lags the time base while the merge waits for the dead lane, so a
       watchdog on the lane floor reports every healthy link as stalled.
     - major
     - The watchdog tests the newest time received on the link from singles and real heartbeats, never the floor.
     - ``dv/tests/link_rx`` test_silent_link_watchdog_resume, ``dv/tests/top`` test_dead_link_rated_load

Review of the RTL
=================

The RTL was later read against the specification, unit by unit, by reviewers who had not written it. Each fault
below was shown by a case run on the RTL as it was, and the tests written for it stay in the suite.

.. list-table::
   :header-rows: 1
   :widths: 5 38 9 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A swap is armed while a link is disabled. The disabled lane's floor is frozen, so its calibration swap stays
       pending, and a shadow write made after ``SWAP_DONE`` becomes active on that link when it is enabled again.
     - major
     - A disabled lane's floor is held just below half the time range ahead of the time base, so it completes a
       pending swap at once.
     - ``dv/tests/reorder`` test_disabled_floor_ahead, ``dv/tests/top`` test_swap_with_disabled_link
   * - T2
     - The lane floor reaches the swap time while the time base is still before it. The calibration late check ends
       at once, and singles stamped before the swap pass on the new bank instead of counting in ``CALIB_LATE``.
     - major
     - The check expires only once the time base is twice ``WATCHDOG_LIMIT`` past the swap time and less than half
       the time range past it.
     - ``dv/tests/calib`` test_swap_completed_before_time_base
   * - T3
     - A frame is armed with no link enabled. The frame gate waits for a merge floor that never comes, so frame done
       is never raised and every later arm is refused until reset.
     - critical
     - The merge tells the gate when its root is infinite because no lane is enabled, and the gate opens and closes
       the frame at once.
     - ``dv/tests/merge`` test_all_lanes_disabled, ``dv/tests/top`` test_frame_with_no_link
   * - T4
     - The first item after an arm is already past the stop of a short frame, or the last item before the arm is
       inside the frame and the next steps past its stop. The gate never opens the frame and waits until the time
       wraps.
     - critical
     - The gate measures the first item after an arm against the last one before it, opens and closes the frame when
       an item steps forward out of it, and takes only a step back below half the time range as a wrap.
     - ``dv/tests/merge`` test_first_item_past_stop, test_enable_before_arm, test_last_item_inside_frame
   * - T5
     - A link is disabled and enabled again in the middle of a packet while its source is idle. The parser stays
       inside the old packet, so the rest of it passes the CRC check and counts as a packet with singles that never
       leave the link.
     - major
     - A disable returns the parser to the header state, so the rest of the packet gives one framing error.
     - ``dv/tests/link_rx`` test_disable_mid_packet, test_disable_with_source_running
   * - T6
     - Gate edges are dropped by a full gate-edge FIFO. The loss record and the gate state record are written before
       the next record placed, which is earlier than the dropped edges, so the host keeps the old gate levels for the
       events after them until the next gate tag.
     - major
     - Dropped edges collect in one entry behind the FIFO, and their loss record and a gate state record with the
       levels after the last of them are written at its stamp.
     - ``dv/tests/lmode`` test_gate_edge_burst, test_gate_edge_burst_ring_full, ``dv/tests/top``
       test_gate_edge_fifo_full
   * - T7
     - A lane is disabled while its lane FIFO holds items and enabled again before they drain. The old items enter
       the merge as the first items after the enable, the reloaded floor marker follows below them, and later singles
       leave after earlier ones. The reorder output register also kept its item across a short disable.
     - major
     - A disable flushes the lane FIFO, and the lane takes no new item until the flush ends. The reorder output
       register is cleared while its lane is disabled.
     - ``dv/tests/merge`` test_reenable_discards_queued, test_r1_reenable_drops_queued, ``dv/tests/reorder``
       test_disable_drops_offer, ``dv/tests/top`` test_reenable_before_arm, test_reenable_random
   * - T8
     - A run of dropped gate edges starts before an arm and ends inside the frame, or starts inside and ends after
       the stop. The loss record carries the whole run in the first case and is missing in the second, so the
       frame's loss records differ from ``LOST_OTHER``. Drops between frames also moved ``LOST_OTHER``.
     - major
     - Only dropped edges stamped inside the armed frame are counted and reported, and a run is split at the frame
       start and stop.
     - ``dv/tests/lmode`` test_gate_drops_across_arm, test_gate_drops_across_stop, test_gate_drops_between_frames,
       ``dv/tests/top`` test_gate_drops_across_arm, test_gate_drops_across_close, test_gate_drops_between_frames
   * - T9
     - Gate edges stamped before the frame start are still queued when the frame opens. The first of them is never
       due inside the frame, so it holds every later edge until the close and the frame's first gate tag is lost.
     - major
     - The frame open item waits until the edges stamped before the start have been discarded.
     - ``dv/tests/lmode`` test_gate_edges_queued_at_open
   * - T10
     - An arm whose write handshake is one cycle before, or in, the cycle that raises frame done is accepted, because
       the busy reason was judged two cycles after the handshake.
     - major
     - Every arm reason is judged on the state of the handshake cycle.
     - ``dv/tests/ctrl`` test_arm_at_frame_done, ``dv/tests/top`` test_arm_meets_frame_done
   * - T11
     - A frame is armed more than 2^47 LSB after the previous one. The window engines kept the previous frame's
       floor, so the first marker of the new frame went backwards, and the delayed engine's bound retired the first
       originals before their copies were decided, which lost delayed pairs.
     - major
     - Both engines forget their input floor, and the delayed engine its bound, when a frame open arrives.
     - ``dv/tests/coinc`` and ``dv/tests/delay`` test_frame_after_half_range_pause, ``dv/tests/top``
       test_frame_after_half_range_pause
   * - T12
     - A host write meets a block event in its handshake cycle. A W1C write cleared an interrupt raised in that cycle,
       a ``CONTROL.SWAP`` arm in the cycle a swap completed armed a second swap, an arm in the cycle the sweep ended
       was accepted, and configuration and calibration writes in the cycle of frame done or swap done were accepted.
     - minor
     - Every write is decoded against copies of the frame state and time base of its handshake cycle, and the W1C
       mask keeps the events of that cycle.
     - ``dv/tests/ctrl`` test_clear_meets_event, test_arm_lead, test_arm_at_init_done, test_swap_arm_at_swap_done,
       test_lock_at_arm_and_frame_done, test_calib_write_at_swap_done, ``dv/tests/top`` test_clear_meets_event
   * - T13
     - An arm clears the per-stage counters. The counters that count through a late register (engine groups and
       pairs, ring and radial drops, records, losses and list-mode errors) lost the event already in that register,
       so their cut came one cycle later than the others'.
     - minor
     - The clear zeroes only the counter, and the event in the late register is counted after it, so every counter
       is cut in the third cycle after the arm's handshake.
     - ``dv/tests/lor``, ``dv/tests/coinc`` and ``dv/tests/lmode`` test_clear_cut, ``dv/tests/top``
       test_arm_meets_stage_event
   * - T14
     - A swap frame is armed with its start 2,278,500 LSB ahead of the time base and its stop 2,000 LSB behind it,
       so the lead plus the length is just below 2^48. The merge floor, 26,515 LSB behind the time base at the arm,
       reads as inside the frame, so the frame opens and closes within 70 cycles with 2 of its 2,251,799 time tags.
     - major
     - An arm is refused unless the lead plus the length is below 2^48 - 2^24, which keeps the stop more than 2^24
       LSB behind the time base, far beyond the lag of any time in flight.
     - ``dv/tests/ctrl`` test_arm_margin, test_arm_lead, ``dv/tests/top`` test_arm_while_swap_pending
   * - T15
     - A frame is armed with ``CONTROL.SWAP`` and its start 2^47 + 1,000 LSB ahead of the time base, or 2^47 - 1
       ahead with the lane floor 1.5 million LSB behind the time base. Bank selection and swap completion compare
       with the start in serial order, so it reads as passed. The swap completes at once and every single before
       the start takes the new bank, while the frame gate waits about 18.8 minutes for the start.
     - major
     - An arm with ``CONTROL.SWAP`` is refused with ``ARM_ERROR`` bit 2 when its lead is 2^47 - 2^24 or more, so
       every lane floor and raw time in flight at the arm reads as before the start.
     - ``dv/tests/ctrl`` test_swap_arm_far_ahead, ``dv/tests/calib`` test_swap_far_ahead
   * - T16
     - Link 3 is enabled while singles calibrated up to 1023 LSB ahead of a held time base pass the merge, and a frame
       is armed three cycles later with its start 64 LSB ahead of the time base. The frame opens on a single of
       another lane and closes when the enabled lane's first floor steps back before the start, so 1 single is
       merged and 184 count in ``AFTER_STOP``.
     - major
     - An arm is refused with ``ARM_ERROR`` bit 2 when its lead is below 2^10. Every item that can pass the gate
       before the enabled lane's first floor leads the time base of the arm by at most 1023 LSB.
     - ``dv/tests/ctrl`` test_arm_lead, test_arm_lead_after_enable, ``dv/tests/top`` test_arm_lead_after_enable
   * - T17
     - A good heartbeat on a quiet link has its trailer handshake in cycle ``k``, and ``PACKETS`` is read with its
       read address handshake in cycle ``k + 1``. Receive checks gave the count in cycle ``k + 1``, so the read
       should return it, but it returns the old value, because the link counters register every increment before
       adding it.
     - minor
     - The specification now gives the count in the second cycle after the trailer handshake, the same increment
       stage that puts ``WATCHDOG`` two cycles after a stall entry, and gives the cycles in which ``TIME_ERRORS`` and
       ``CALIB_LATE`` count.
     - ``dv/tests/top`` test_packet_count_cycle
   * - T18
     - A frame longer than one tag period is armed with no link enabled, so its open and close items reach list
       mode back to back. The close is taken in the cycle after the open, before the first tag is compared, and
       every time tag of the frame is lost. An item or a gate edge that follows a tag in the next cycle and lies
       past the next tag is also written ahead of that tag.
     - minor
     - Items and gate edges wait in the cycle after the frame open or a time tag, until the next tag has been
       compared.
     - ``dv/tests/lmode`` test_tags_back_to_back
   * - T19
     - A frame 2^48 - 20,000,000 LSB long is armed, which the arm check allows with a lead below 3,222,784 LSB. Its
       last time tag, 2,251,799, lies at elapsed time 2^48 - 101,710,656. The step to the next tag wrapped past
       2^48 to 23,289,344, which read as inside the frame, so tags were written again from there without end and
       frame done was never raised.
     - major
     - The carry of the tag step is kept, and a tag past it is never inside the frame.
     - ``dv/tests/lmode`` test_last_tag_near_full_range
   * - T20
     - Read data arrives for an ID with no read outstanding at its handshake while reads are in flight: ID 2 at a
       build of 2 MSHRs while the read with ID 0 waits, the ID of a read address still waiting for ``arready``, or a
       repeat of a beat in the next cycle. bx_hist judged each beat by the MSHR state when it left the read data
       register, so it refilled a line with the stray data, installed one line in two ways or issued a second read
       with one ID, and then dropped the true data as unexpected.
     - minor
     - Each MSHR has an outstanding bit, set at its read address handshake and cleared by its data beat at the
       port, and every beat carries through the read data register whether its ID was below ``hist_mshrs`` and
       outstanding at its handshake.
     - ``dv/tests/hist`` test_stray_beside_reads, test_read_data_before_address, test_duplicate_read_data, hist
       merge proofs in ``formal/hist``
   * - T21
     - The memory holds off write addresses while 40 events go to 32-byte buffers in a ring that owns 32 of them.
       Every beat ends a burst, so the 8-entry burst command queue filled with one-beat bursts while the record queue
       was about a quarter full, and 23 events were dropped that the 64-record queue had room for.
     - major
     - The command queue holds 64 commands in the RAM-backed FIFO. Every waiting command has a beat in the record
       queue, except an idle completion of no data, which follows a command of its own buffer. Buffers that start on
       the last beat of a 4 KiB page and go idle after it give two commands a beat, so 31 queued beats can have 63
       commands waiting, and an assertion checks that the command queue has room whenever the record queue has.
     - ``dv/tests/lmode`` test_write_stall_small_buffers, test_write_stall_idle_page_ends
   * - T22
     - A write response arrives while no write is outstanding, between frames or a few cycles after the
       response of the last write sent while the next write-backs wait for ``awready`` and ``wready``. bx_hist
       retired the oldest pending entry on every response. From an empty table the count wrapped (to 3 at a pending
       table of 2), the pending credit stayed low, and read data and the flush sweep waited for good, so the next
       frame never finished. With write-backs queued, the entry of a write not yet sent was retired, which can free
       an MSHR held on its line, and the last true response then wrapped the count. ``HIST_ERRORS`` did not move.
     - minor
     - bx_hist counts the writes whose address and data have both been taken and whose response has not arrived. A
       response that finds the count at zero retires no entry and is counted in ``HIST_ERRORS``.
     - ``dv/tests/hist`` test_stray_write_response, test_duplicate_write_response, hist merge proofs in
       ``formal/hist``
   * - T23
     - A heartbeat, or a single that moves ``T``, is followed in the next cycle by a single 100 LSB before the new
       ``T - HORIZON`` and after the floor already sent. The lane floor reaches the new threshold two cycles after
       the item that moved ``T``, so the single was judged against the old floor, kept and released instead of
       counted in ``LATE_SINGLES``. The merged order was kept.
     - minor
     - bx_reorder registers ``T - HORIZON`` with the new ``T`` in the cycle of the item that moves it. A single is
       late when it precedes the lane floor, or when it precedes that threshold while neither a held single at or
       before it nor a single in the output register holds the floor below it. The newest time is selected without
       the late check, because a late single never leads ``T``. The lane floors now move a cycle earlier, which
       showed the merge node checks of row T41 to be too strict.
     - ``dv/tests/reorder`` test_late_behind_newest, ``top_reorder_tests.py::test_late_behind_new_threshold``,
       ``test_arm_lead_after_enable``, mutant M55
   * - T24
     - The watchdog limit is 1,000 LSB and the lane floor reaches the swap time only when the time base is 15,450
       LSB past it. The late check has then expired, but it is switched on when the swap completes and stays on
       for one cycle, so one of 60 singles before the swap time is dropped and counted in ``CALIB_LATE``.
     - minor
     - A swap that completes after the late check has expired leaves the check off.
     - ``dv/tests/calib`` test_swap_completed_after_expiry
   * - T25
     - A 64-entry delay line is filled and only its first copy has a partner, whose pair waits at a held output.
       A marker then closes the windows of the first ten copies, and eight singles follow 100 cycles apart. The
       closed copies still count against the line until the engine takes them, five at the held compare stage, so
       3 copies are dropped where Coincidence engines expects none.
     - minor
     - The specification states that decided copies leave the line's count also while a held output keeps their
       pairs waiting, and T61 gives exactly when they leave. The delay line counts the copies waiting to be decided
       apart from those it holds. It decides the copies of its prefetch buffer in order against the input floor,
       one per cycle, and a decided copy waits there until the engine takes it. While the engine holds a copy, only
       originals that the window buffer keeps can arrive, so at most ``window_depth`` copies are held beyond
       ``delay_depth``. The prefetch buffer holds ``window_depth`` + 4 copies, which covers them without a second
       RAM port.
     - ``dv/tests/delay`` test_line_full_output_held (64-entry line)
   * - T26
     - The memory returns a write response when no list-mode write is outstanding, before the first write or while
       a write address still waits for ``awready``. The write engine took it as the next write's response, its
       outstanding count wrapped to 255, no write address was issued again and the frame never completed. A status
       write waiting for the held write could also be issued before that write had its true response.
     - minor
     - The specification drops such a response and counts it in ``LMODE_ERRORS``. The write engine counts address
       handshakes, and a response that finds every accepted write answered is dropped and raises the error event.
     - ``dv/tests/lmode`` test_stray_write_response
   * - T27
     - The memory returns descriptor read data while no descriptor read is outstanding: a beat before the first arm,
       a repeat of the last descriptor beat once the four reads after the arm are answered, or a beat of ID 19 while
       a read address waits for ``arready``. The fetch took each beat as a descriptor, and its own assertions stopped
       each run. Before the arm the outstanding count wrapped to 7, so the arm would have set 7 reads to discard and
       no descriptor would have been read again. The repeat was pushed into the full descriptor queue. Beside the
       waiting address the beat was taken as that read's descriptor, and a later beat found the queue full.
     - minor
     - The specification drops such data and counts them in ``LMODE_ERRORS``. The fetch leaves a read whose address
       waits for its handshake out of the outstanding count, and a beat that finds no read outstanding is dropped and
       raises the error event.
     - ``dv/tests/lmode`` test_stray_read_data
   * - T28
     - A frame is armed without ``CONTROL.SWAP`` with its start 2^47 + 2^30 LSB ahead of the time base, which the
       arm check allows, and a gate edge follows the arm. The formatter took an edge as before the start only when it
       preceded the start in serial order, so this edge read as after the stop. It was neither discarded while the
       frame was armed nor ever due, and every later edge of the frame waited behind it, so no gate tag was written.
     - major
     - The formatter keeps the elapsed time of the time base at the arm, less 2^23 LSB. An edge outside the frame
       whose elapsed time is at or above that value is before the start as well. A time base past the stop by that
       much while the frame is still open would take an edge past the stop as before the start, and the arm margin
       keeps it far out of reach.
     - ``dv/tests/lmode`` test_gate_edge_before_far_start, ``top_lmode_tests.py::test_gate_edge_before_far_start``
   * - T29
     - The time base is held 500 LSB before the start of a frame armed at the shortest lead, and singles calibrated
       ahead of it open the frame. A gate edge in the held time is stamped before the start. The formatter discarded
       such edges only while the frame was armed, so once the frame was open the edge was never due, and the three
       edges stamped inside the frame waited behind it, so no gate tag was written.
     - major
     - The formatter discards an edge stamped before the start in the open frame as well, and the gate levels take
       its levels there.
     - ``dv/tests/lmode`` test_gate_edge_after_early_open, ``top_lmode_tests.py::test_gate_edge_after_early_open``
   * - T40
     - Lane 0 is disabled and enabled again, a new single of lane 0 has the time of a lane 2 single already in the
       root, and another lane is disabled two cycles later. The two singles leave in link order 2 then 0, which Merge
       and frame gate allows after a link enable. The assertion ``KeyOrder`` of bx_merge_tree forgot its last pop
       only in the cycle the enables changed, so it failed on this traffic. A formal copy of the assertion showed
       it.
     - minor
     - ``KeyOrder`` compares only singles popped once the lane heads and nodes have held no single under the present
       enables, the window in which ``PopWithinLaneFloor`` already applies. The design is unchanged. A copy of
       bx_merge_node that takes the right head at equal times fails ``KeyOrder`` in ``test_merge[4]``.
     - ``make formal`` (``merge/flush``, ``FlushKeyOrder``), ``dv/tests/merge``
   * - T41
     - With the fix of row T23, the node assertion ``FloorMonotonic`` failed in ``test_arm_lead_after_enable``. Link
       3 is enabled while the time base is held and the other links send singles calibrated up to 1023 LSB ahead of
       it. The enable reached the merge while node 3 held two singles of link 2 taken while link 3 was disabled.
       Until link 3's first floor arrived, node 3 had no valid floor and the root bounded node 3 by its head. When
       the last of those singles left node 3, the root took node 3's floor instead, so the root floor stepped back by
       648 LSB seven cycles after the enable reached the merge, with eight singles still in the tree. Merge and frame
       gate allows this step back after a link enable. ``FloorMonotonic``, ``PushOrdered``, ``PushAboveFloor`` and
       ``EntriesOrdered`` forgot their history only in the cycle after a node's own sides changed, and a lane enabled
       deeper in the tree does not change them.
     - minor
     - The four node checks are placed in bx_merge_tree, which knows when the tree has settled, and apply in the
       window of ``KeyOrder`` (row T40). ``PushOrdered`` compares only singles that the node took since the tree
       settled. Inside the window the checks no longer exempt the cycle after a node's sides change. The design is
       unchanged, and the synthesized source of bx_merge is the same. Copies of bx_merge_node with a planted fault
       fail each of the four checks in ``test_merge[4]`` and its formal copy in ``merge/flush``.
     - ``make formal`` (``merge/flush``: ``FlushNodeFloorMonotonic``, ``FlushNodePushOrdered``,
       ``FlushNodePushAboveFloor``, ``FlushNodeEntriesOrdered``, and a cover of a node floor step back before the
       tree settles), ``dv/tests/merge``, ``test_arm_lead_after_enable``
   * - T45
     - A 64-entry delay line is filled with copies that share one partner, and a marker then decides all of them
       but the partner's own copy. The output is held, so the engine takes five copies and the other 58 decided
       copies wait. The 31 singles that the window buffer can still take follow 20 cycles apart. Before the fix of
       T25, 26 of their copies were dropped where Coincidence engines expects none.
     - minor
     - The fix of T25. While the engine holds a copy, every original from that copy's time on stays in the window
       buffer, so at most ``window_depth`` - 1 further copies can arrive before the input stalls. The prefetch buffer
       of ``window_depth`` + 4 copies holds the decided copies that the RAM cannot, and the line counts only those
       still waiting.
     - ``dv/tests/delay`` test_line_decided_copies_held (64-entry line)
   * - T55
     - A swap is pending with the lane floor behind ``S`` and the time base past it, and singles alternately before
       and at ``S`` reach bank selection one a cycle while the floor steps to ``S``. bx_calib compared a registered
       copy of the floor and updated its swap state a cycle later, so the singles before ``S`` that selected their
       bank in the first two cycles of the new floor took the old bank instead of being dropped and counted in
       ``CALIB_LATE``. The specification gave no cycle for the floor at bank selection.
     - minor
     - The specification states that a single is judged by the lane floor of the cycle in which it selects its bank.
       bx_calib compares ``lane_floor_i`` with ``S`` in that cycle and takes a completion in the same cycle for the
       single in stage 1. A single that is late still reads the table, so the host port is refused in every cycle
       in which a single leaves stage 1 and the floor compare stays off ``table_ready_o``.
     - ``dv/tests/calib`` test_floor_at_bank_selection, assertions ``bx_calib.SwapCompletesWithFloor`` and
       ``bx_calib.FloorReachedTakesNewBank``
   * - T61
     - A 64-entry delay line is filled with copies that have no partners, and one marker then passes the windows of
       all of them. A single follows the marker in the next cycle. Coincidence engines said that a decided copy
       leaves the line at once, so the copy should have been kept, but it was dropped. The line decides the copies
       of its prefetch buffer one a cycle and in write order, and copies still in the RAM are decided only once
       they are read.
     - minor
     - The specification now states the line's own rule. Decided copies leave the count in write order, at most
       one a cycle, from the cycle after the item that decided them, and only from the ``window_depth + 4`` oldest
       copies not yet compared. Meeting the old rule needs the times of every copy in the RAM at once, which is a
       second read port or a register per entry. While the engine keeps up, a floor step costs at most the copy of
       the single taken in the next cycle against a line that empties at once, because the window buffer stalls the
       input before the passed copies are gone. The model counts drops by the new rule from the cycles in which the
       input takes each item.
     - ``dv/tests/delay`` test_line_floor_passes_all (64-entry line)

Review of the time extension and the port budgets
=================================================

The epoch packet rule and the stalled cycle rule of Time extension were later reviewed together with Time base
sampling, Link watchdog and Receive checks, and so were the unit port budgets of the README. The review used the
specification, the README and this table, and not the RTL, the tests, the models or the synthesis scripts. Each row
gives a case worked through those documents. Rows E1 to E5, P2 and P3 were fixed after the review, and row P1 is not.

.. list-table::
   :header-rows: 1
   :widths: 5 38 9 28 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - ``WATCHDOG_LIMIT`` is 250,000 and a link sends singles but no heartbeats. Its last single before a time base
       step is accepted with ``R`` and ``N`` at 2^30 while the time base is at 2^30 + 1,000. The time base then steps
       forward by 2^47 - 500 in one cycle, which is a forward step in serial order. From then on
       ``(timebase - N) mod 2^48`` is 2^47 + 500 or more, so the lane does not enter the stalled state and ``R`` is
       not loaded from the time base. The module's clock follows the step, and the module sends an epoch packet with
       ``E`` = 2^11 and then singles stamped 2^47 + 2^30 + j. Because ``(E - R[47:36]) mod 2^12`` is 2^11, ``R``
       becomes 2^47 + 2^36 - 1. Each single then extends to 2^47 + 2^36 + 2^30 + j, one epoch above its time, fails
       the time check, counts in ``TIME_ERRORS`` and leaves ``R`` unchanged. This lasts until the stamps reach
       2^47 + 2^35 - 1, about 0.27 s of the link's singles. Without the epoch packet every single extends into epoch
       0, and the loss lasts until ``(timebase - N) mod 2^48`` falls below 2^47 again, about 2^47 LSB (18.8 minutes)
       later. A heartbeat would end it at once, but the link format does not require one.
     - major
     - The lane stalls when ``|sext48(timebase - N)|`` exceeds ``WATCHDOG_LIMIT``, so ``N`` that looks ahead after such
       a step stalls it and ``R`` follows the time base (Link watchdog).
     - ``dv/tests/link_rx`` test_step_past_half_range, test_step_past_half_range_epoch, test_lag_edges_either_way;
       ``top_link_tests.py::test_step_near_half_range_stalls_lane``; ``top_timebase_tests.py``
   * - E2
     - A lane is stalled. A packet with one single has its trailer handshake in cycle k, and the time base steps
       forward from ``T`` to ``T`` + 2^40 between cycles k + 2 and k + 3. The single is stamped ``T`` - 100. Time base
       sampling takes the time base of cycle k + 2 for its extension and time check, so it extends to ``T`` - 100,
       passes and is accepted. The single is judged in cycle k + 5, and a stalled lane sets ``R`` in each cycle from
       the time base of the cycle before, so the ``R`` it meets comes from cycle k + 3 or later. Against that ``R`` it
       extends to ``T`` + 2^40 - 100 and counts in ``TIME_ERRORS``. The table holds only if a word is extended
       before the word ahead of it has moved ``R``. That contradicts the rule that a single judged in the cycle after
       an epoch packet in a stalled lane is extended against the ``R`` the epoch packet set. The cycle in which an
       epoch packet is taken is not given either, although the stalled cycle rule depends on it.
     - minor
     - Time base sampling gives the time check of word ``i`` the time base of cycle ``k + 2 + i`` and its extension the
       ``R`` of its judging cycle, which a stalled lane loads from the time base of cycle ``k + 3 + i``, and gives the
       cycle in which an epoch packet is taken.
     - specification text only; ``top_link_tests.py::test_stalled_lane_reloads_reference`` and
       ``test_epoch_taken_while_stalled`` show the reload, not the cycle
   * - E3
     - ``WATCHDOG_LIMIT`` is 250,000 and ``HORIZON`` 10,240. A lane is stalled, and its link resumes with a single
       stamped 250,000 LSB behind the time base of cycle k + 2. It passes the time check and is accepted in cycle
       k + 5. If the last synthetic heartbeat that the lane gave its reorder buffer before this took the time base of
       a later cycle, the lane floor (that time base less ``WATCHDOG_LIMIT``) is already past the single when it
       arrives, and it counts in ``LATE_SINGLES``. Otherwise it is kept. Link watchdog gives the heartbeats only as
       "at least every 16 cycles", and the table of Time base sampling has no row for them, so a testbench cannot
       tell which outcome is right.
     - minor
     - Time base sampling gives a synthetic heartbeat given in cycle ``g`` the time base of cycle ``g - 2``, the first
       in cycle ``c + 1`` and each later one 16 cycles after the one before.
     - specification text only; ``link_rx_tests.py::test_synthetic_heartbeat_meets_item`` runs the heartbeat slots
   * - E4
     - Link 0 is quiet for longer than ``WATCHDOG_LIMIT`` and enters the stalled state, so ``WATCHDOG`` is 1 and bit
       0 of ``LINK_STALLED`` is set. The link is then disabled and enabled again and stays quiet. Link watchdog keeps
       a lane stalled until an accepted single or heartbeat, so the bit stays set and no second stall is counted.
       The enable also loads ``N`` from the time base, and from there a lane that is not stalled stalls again
       ``WATCHDOG_LIMIT`` later and counts ``WATCHDOG`` 2. The specification does not say whether a disable or an
       enable ends the stall, or what ``LINK_STALLED`` shows while the link is disabled.
     - minor
     - Link watchdog states that a disable ends the stall and clears ``LINK_STALLED`` in cycle ``H + 3``, and that a
       quiet link enabled again stalls as a new stall.
     - specification text only, written from the RTL
   * - E5
     - ``R`` is 2^35 and an epoch packet carries ``E`` = 2^11. Time extension first says that ``R`` moves to the
       nearest time whose bits 47:36 equal ``E``, which is 2^47, 2^47 - 2^35 ahead. The rule that follows gives
       2^47 + 2^36 - 1, which is 2^47 - 2^35 + 1 behind, because ``(E - R[47:36]) mod 2^12`` is not below 2^11. A
       model written from the first sentence and one written from the rule differ whenever ``E`` is 2^11 from the
       epoch of ``R`` and ``R[35:0]`` is 2^35 or more.
     - minor
     - Time extension says that the epoch packet moves ``R`` into epoch ``E`` by the exact rule, without the claim of
       nearest.
     - specification text only
   * - P1
     - Two unit layouts that each meet their budgets do not bound the path between them, because the wire between
       the two unit pins at the top belongs to neither. In the placed 4-link bx_top the path from ``lane_floor_o`` of
       bx_reorder to the table macros of bx_calib has 47 ps of wire between the units. With bx_reorder using the
       600 ps that a registered boundary leaves it and bx_calib the 1,984 ps, the path takes 2,631 ps against 2,584 ps
       and fails by 47 ps. The block ports are the same case, where Known issues of the README gives 539 to 637 ps of
       wire from the ``timebase_i`` pins to the lanes.
     - major
     - None. A share for the wire would change every unit budget and void every unit layout, so the README lists
       the wire and the skew between units under Known issues.
     - ``make top-timing`` times the wire in the placed 4-link bx_top
   * - P2
     - The lane ready chain table gives bx_reorder ``out_ready_i`` to its counter flops as 1,184 ps in and 1,050 ps
       with setup at +370 ps, and bx_calib ``out_ready_i`` to its output slice as 1,784 ps and 351 ps at +469 ps.
       Against 2,584 ps these leave +350 ps and +449 ps. The port-to-port rows of the same table take the 20 ps of
       clock uncertainty off, and the unit table also gives +370 ps, so the two port-to-flop rows either hide the
       uncertainty in the path or leave it out of the slack. Both are still above 300 ps.
     - minor
     - The README gives the two paths with setup as 1,030 ps and 330 ps, as the synthesis timing report has them.
     - ``syn/synth.sh bx_reorder DEFAULT`` and ``syn/synth.sh bx_calib DEFAULT``
   * - P3
     - Known issues of the README give bx_calib 1,804 ps (2,584 - 780) of the path from the lane floor of bx_reorder.
       The budget table makes ``lane_floor_o`` a registered boundary with 600 ps on the receiving input, which leaves
       bx_calib 1,984 ps. If the bx_calib input is timed at 780 ps, the boundary adds up to 2,764 ps and 180 ps of the
       cycle belong to neither unit. If it is timed at 600 ps, Known issues understate the bx_calib share. The README
       lists only the driving ports of the registered boundaries, so it cannot tell which.
     - minor
     - The bx_calib input is timed at 600 ps, and the README now gives bx_calib 1,984 ps of the path.
     - ``syn/port_delays.tcl`` (``lane_floor_i`` of bx_calib)

The epoch rule was also worked through with ``E`` equal to the epoch of ``R``, one after it and one before it, with
``R`` and the module's clock early, in the middle and late in their epochs, and with singles stamped up to
``WATCHDOG_LIMIT`` either side of the epoch boundary. The same was done for an epoch packet in a stalled cycle and for
one followed in the next cycle by a single, at a link enable, in the first cycle after reset, for two epoch packets
back to back, for epoch packets with a bad CRC or in a framing error, and for time base steps up to 2^47 less the lag
of ``N``, after which the lane stalls and ``R`` follows the time base. In these cases each single within the time check
limit extends to its own time and is accepted, because ``R`` stays within ``WATCHDOG_LIMIT`` of the time base, far
inside the 2^35 LSB that extension allows. The stall entry, exit and re-entry cycles agree between Link watchdog and
Time base sampling.

Every boundary of the budget table adds up to 2,584 ps, or to 2,684 ps where the 100 ps of an AND or OR gate of bx_top
sits between. The lane ready chain fits. bx_merge must drive ``lane_ready_o`` by 1,084 ps, the AND gate brings it to
bx_reorder by 1,184 ps, bx_reorder passes it on by 1,784 ps, and bx_calib has 800 ps to its output slice, of which the
synthesized units use 184, 223 and 351 ps. The minimum delays agree, because a driver must hold its output 20 ps after
the clock and a receiver assumes the same 20 ps, and glue only adds delay. A registered boundary leaves the driving
flop 600 ps, which covers the 260 ps clock to output seen in bx_ctrl.
