// Delay line proof harness

module delay_formal #(
    parameter int unsigned DELAY_DEPTH = 8,
    parameter int unsigned WINDOW_DEPTH = 5,
    parameter bit HELPERS = 0,
    parameter bit LAG_CHECKS = 1
) (
    input logic                  clk_i,
    input logic                  write_in,
    input bx_pkg::bx_single_t    single_in,
    input logic           [16:0] delay_in,
    input bx_pkg::bx_time_t      floor_in,
    input logic                  floor_valid_in,
    input logic           [ 9:0] window_in,
    input logic                  pop_in,
    input logic                  watch_in
);

  import bx_pkg::*;

  localparam bx_cfg_t CFG = '{
      links: 4,
      crystals_per_link: BX_CFG_DEFAULT.crystals_per_link,
      window_depth: WINDOW_DEPTH,
      tof_bins_max: BX_CFG_DEFAULT.tof_bins_max,
      delay_depth: DELAY_DEPTH,
      hist_sets: BX_CFG_DEFAULT.hist_sets,
      hist_ways: BX_CFG_DEFAULT.hist_ways,
      hist_mshrs: BX_CFG_DEFAULT.hist_mshrs,
      hist_pending_depth: BX_CFG_DEFAULT.hist_pending_depth,
      hist_write_depth: BX_CFG_DEFAULT.hist_write_depth
  };
  localparam int unsigned PREFETCH_DEPTH = WINDOW_DEPTH + 4;
  localparam int unsigned HELD_MAX = DELAY_DEPTH + PREFETCH_DEPTH;
  localparam int unsigned COUNT_W = $clog2(HELD_MAX + 1) + 1;
  localparam int unsigned HIDDEN_MAX = 4;

  // Live times stay below a quarter of the reduced range, so no difference the line takes wraps
  localparam int unsigned TIME_LIMIT = 1 << (TIME_W - 2);
  localparam int unsigned SETTING_LIMIT = 1 << (TIME_W - 4);

  logic started = 1'b0;

  logic drop;
  logic head_valid;
  logic head_decided;
  bx_single_t head_copy;
  logic empty;

  logic accept;
  bx_single_t expected;
  logic [COUNT_W-1:0] held_q;
  logic [2:0] hidden_q;

  logic frame_open;
  logic in_frame_q;
  bx_time_t last_time_q;
  logic wrote_q;
  bx_time_t wrote_time_q;
  logic floor_valid_q;
  bx_time_t floor_q;
  logic [16:0] delay_q;
  logic [9:0] window_q;

  logic head_valid_q;
  logic head_decided_q;
  logic head_popped_q;
  bx_single_t head_copy_q;
  logic [WINDOW_DEPTH-1:0] recent_valid_q;
  bx_time_t [WINDOW_DEPTH-1:0] recent_time_q;

  logic watching_q;
  logic watched_held_q;
  logic watched_gone_q;
  logic watched_may_leave_q;
  bx_single_t watched_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [COUNT_W-1:0] behind_q;
  logic watched_passed;
  logic watched_at_head;

  always_ff @(posedge clk_i) started <= 1'b1;

  bx_delay_line #(
      .CFG(CFG)
  ) u_line (
      .clk_i         (clk_i),
      .rst_ni        (started),
      .write_i       (write_in),
      .write_single_i(single_in),
      .delay_i       (delay_in),
      .drop_o        (drop),
      .floor_i       (floor_in),
      .floor_valid_i (floor_valid_in),
      .window_i      (window_in),
      .head_valid_o  (head_valid),
      .head_decided_o(head_decided),
      .head_copy_o   (head_copy),
      .pop_i         (pop_in),
      .empty_o       (empty)
  );

  // Form the copy with its delayed time
  always_comb begin
    expected = single_in;
    expected.timestamp = single_in.timestamp + bx_time_t'(delay_in);
  end
  assign accept = write_in && !drop;

  // Take a fall of the floor valid as a frame open
  assign frame_open = started && floor_valid_q && !floor_valid_in;

  // Remember the last cycle of the line's neighbours
  always_ff @(posedge clk_i) begin
    if (!started) begin
      in_frame_q <= 1'b0;
      wrote_q <= 1'b0;
      floor_valid_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (write_in) begin
        in_frame_q <= 1'b1;
        last_time_q <= single_in.timestamp;
      end else if (frame_open) begin
        in_frame_q <= 1'b0;
      end
      wrote_q <= write_in;
      wrote_time_q <= single_in.timestamp;
      floor_valid_q <= floor_valid_in;
      head_valid_q <= head_valid;
    end
    floor_q <= floor_in;
    delay_q <= delay_in;
    window_q <= window_in;
    head_decided_q <= head_decided;
    head_popped_q <= pop_in;
    head_copy_q <= head_copy;
  end

  // Interface rules of bx_delay
  always_comb begin
    if (started) begin
      // The engine issues only a copy the line shows (IssueNeedsCopy of bx_delay)
      assume (!pop_in || head_valid);

      // Reduced time width, every live time and setting kept in range
      assume (single_in.timestamp < bx_time_t'(TIME_LIMIT));
      assume (floor_in < bx_time_t'(2 * TIME_LIMIT));
      assume (delay_in < 17'(SETTING_LIMIT));
      assume (window_in < 10'(SETTING_LIMIT));

      // Originals arrive in stream order within a frame and never before the floor
      if (write_in && in_frame_q && !frame_open) begin
        assume (single_in.timestamp >= last_time_q);
      end
      if (write_in && floor_valid_in) begin
        assume (single_in.timestamp >= floor_in);
      end

      // The floor is the time of the last original or marker taken, so it never falls in a frame
      if (wrote_q) begin
        assume (floor_valid_in && (floor_in == wrote_time_q));
      end
      if (floor_valid_in && floor_valid_q) begin
        assume (floor_in >= floor_q);
      end

      // A frame open forgets the floor only after every copy has left (NoCopyAtOpen of bx_delay)
      if (frame_open) begin
        assume (held_q == '0);
      end

      // The window and delay registers are locked during a frame
      if (held_q != '0) begin
        assume (delay_in == delay_q);
        assume (window_in == window_q);
      end

      // While a copy waits at the head, the originals of the frame from its time on stay in the
      // window buffer, so an original at or after that time is written only while fewer than
      // window_depth earlier ones are
      if (write_in && head_valid && recent_valid_q[0] &&
          (single_in.timestamp >= head_copy.timestamp)) begin
        assume (recent_time_q[0] < head_copy.timestamp);
      end
    end
  end

  // Keep the times of the last window_depth originals of the frame
  always_ff @(posedge clk_i) begin
    if (!started) begin
      recent_valid_q <= '0;
    end else if (write_in) begin
      recent_valid_q <= {1'b1, recent_valid_q[WINDOW_DEPTH-1:1] & {(WINDOW_DEPTH - 1){!frame_open}}};
      recent_time_q <= {single_in.timestamp, recent_time_q[WINDOW_DEPTH-1:1]};
    end else if (frame_open) begin
      recent_valid_q <= '0;
    end
  end

  // Count the copies held and the cycles none of them is shown
  always_ff @(posedge clk_i) begin
    if (!started) begin
      held_q <= '0;
      hidden_q <= '0;
    end else begin
      held_q <= held_q + COUNT_W'(accept) - COUNT_W'(pop_in);
      if ((held_q != '0) && !head_valid) begin
        hidden_q <= hidden_q + 1'b1;
      end else begin
        hidden_q <= '0;
      end
    end
  end

  // Follow one copy chosen by the solver
  // A copy is decided by the specification once the floor passes t' + W. The flag is set a cycle
  // later, because a copy that leaves the count still counts for a write in the same cycle.
  assign watched_passed = floor_valid_in &&
      ((TIME_W + 1)'(floor_in) > (TIME_W + 1)'(watched_q.timestamp) + (TIME_W + 1)'(window_in));
  assign watched_at_head = watching_q && watched_held_q && (ahead_q == '0);

  always_ff @(posedge clk_i) begin
    if (!started) begin
      watching_q <= 1'b0;
      watched_held_q <= 1'b0;
      watched_gone_q <= 1'b0;
      watched_may_leave_q <= 1'b0;
    end else if (!watching_q) begin
      if (accept && watch_in) begin
        watching_q <= 1'b1;
        watched_held_q <= 1'b1;
        watched_gone_q <= 1'b0;
        watched_may_leave_q <= 1'b0;
        watched_q <= expected;
        ahead_q <= held_q - COUNT_W'(pop_in);
        behind_q <= '0;
      end
    end else begin
      if (watched_held_q && pop_in) begin
        if (ahead_q == '0) begin
          watched_held_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
      if ((watched_held_q && watched_passed) || (watched_at_head && pop_in)) begin
        watched_gone_q <= 1'b1;
      end
      if ((watched_held_q && watched_passed && (ahead_q < COUNT_W'(PREFETCH_DEPTH))) ||
          (watched_at_head && pop_in)) begin
        watched_may_leave_q <= 1'b1;
      end
      if (accept && (behind_q < COUNT_W'(HELD_MAX))) begin
        behind_q <= behind_q + 1'b1;
      end
    end
  end

  // Conservation, order and payload
  always_comb begin
    if (started) begin
      DropOnlyOnWrite : assert (!drop || write_in);
      EmptyMatchesHeld : assert (empty == (held_q == '0));
      HeldWithinLine : assert (held_q <= COUNT_W'(HELD_MAX));
      HeadNeedsCopy : assert (!head_valid || (held_q != '0));
      HeadShownSoon : assert (hidden_q < 3'(HIDDEN_MAX));
      WatchedInside : assert (!(watching_q && watched_held_q) || (ahead_q < held_q));
      if (watched_at_head && head_valid) begin
        WatchedAtHead : assert (head_copy == watched_q);
      end
    end
  end

  // Line count of the specification
  // The copies not yet decided are the newest ones, so the line holds delay_depth of them exactly
  // when the copy written delay_depth - 1 before the newest is still held and undecided.
  always_comb begin
    if (started) begin
      NoDropBelowDepth : assert (!drop || (held_q >= COUNT_W'(DELAY_DEPTH)));
      if (watching_q && (behind_q >= COUNT_W'(DELAY_DEPTH))) begin
        CountWithinDepth : assert (watched_gone_q);
      end
      if (LAG_CHECKS && watching_q && (behind_q == COUNT_W'(DELAY_DEPTH - 1)) && drop) begin
        DropOnlyWhenFull : assert (!watched_gone_q);
      end
      if (watching_q && (behind_q == COUNT_W'(DELAY_DEPTH - 1)) && write_in && !watched_may_leave_q) begin
        DropWhenFull : assert (drop);
      end
      if (watched_at_head && head_valid && head_decided) begin
        DecidedAfterFloor : assert (watched_may_leave_q);
      end
    end
  end

  // Hold the head while it is not taken
  always_comb begin
    if (started && head_valid_q && !head_popped_q) begin
      HeadValidHeld : assert (head_valid);
      HeadCopyHeld : assert (head_copy == head_copy_q);
      HeadDecisionHeld : assert (!head_decided_q || head_decided);
    end
  end

  // Helper invariants on the line's registers
  // read_slang defines SYNTHESIS and reads no concurrent assertion, so those of bx_delay_line are
  // restated here beside the place of the watched copy.
  localparam int unsigned POINTER_W = $clog2(DELAY_DEPTH);
  localparam int unsigned OCCUPANCY_W = POINTER_W + 1;
  localparam int unsigned SLOT_W = $clog2(PREFETCH_DEPTH);
  localparam int unsigned PREFETCH_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned LINE_HELD_W = $clog2(HELD_MAX + 1);

  if (HELPERS) begin : g_helpers
    logic [COUNT_W-1:0] prefetched;
    logic [COUNT_W-1:0] before_stored;
    logic [COUNT_W-1:0] before_stage;
    logic [SLOT_W-1:0] watched_slot;
    logic [POINTER_W-1:0] watched_pointer;
    bx_single_t watched_word;

    // Locate the watched copy
    assign prefetched = COUNT_W'(u_line.prefetch_count_q);
    assign before_stored = prefetched + COUNT_W'(u_line.read_pending_q);
    assign before_stage = before_stored + COUNT_W'(u_line.stored_q);
    assign watched_slot = SLOT_W'((32'(u_line.prefetch_read_q) + 32'(ahead_q)) % PREFETCH_DEPTH);
    assign watched_pointer = u_line.read_pointer_q + POINTER_W'(ahead_q - before_stored);
    assign watched_word = watched_pointer[0] ?
        bx_single_t'(u_line.g_bank[1].u_ram.g_array.memory_q[watched_pointer[POINTER_W-1:1]]) :
        bx_single_t'(u_line.g_bank[0].u_ram.g_array.memory_q[watched_pointer[POINTER_W-1:1]]);

    always_comb begin
      if (started) begin
        WaitingInRange : assert (u_line.waiting_q <= OCCUPANCY_W'(DELAY_DEPTH));
        StoredInRange :
        assert (u_line.stored_q + OCCUPANCY_W'(u_line.stage_valid_q) <= OCCUPANCY_W'(DELAY_DEPTH));
        PrefetchInRange : assert (u_line.prefetch_count_q <= PREFETCH_W'(PREFETCH_DEPTH));
        DecidedInPrefetch : assert (u_line.decided_q <= u_line.prefetch_count_q);
        PartsAddUp :
        assert (u_line.held_q == LINE_HELD_W'(u_line.stored_q) + LINE_HELD_W'(u_line.stage_valid_q) +
            LINE_HELD_W'(u_line.read_pending_q) + LINE_HELD_W'(u_line.prefetch_count_q));
        HeldSplits : assert (u_line.held_q == LINE_HELD_W'(u_line.waiting_q) + LINE_HELD_W'(u_line.decided_q));
        HeldMatches : assert (COUNT_W'(u_line.held_q) == held_q);
        ReadSlotInRange : assert (u_line.prefetch_read_q < SLOT_W'(PREFETCH_DEPTH));
        DecideSlotFollows :
        assert (32'(u_line.decide_slot_q) ==
            (32'(u_line.prefetch_read_q) + 32'(u_line.decided_q)) % PREFETCH_DEPTH);
        PrefetchWriteFollows :
        assert (32'(u_line.prefetch_write_q) ==
            (32'(u_line.prefetch_read_q) + 32'(u_line.prefetch_count_q)) % PREFETCH_DEPTH);
        WritePointerFollows :
        assert (u_line.write_pointer_q == u_line.read_pointer_q + POINTER_W'(u_line.stored_q));
        ReadBankFollows : assert (!u_line.read_pending_q || (u_line.read_bank_q != u_line.read_pointer_q[0]));
        OneAccessPerBank :
        assert (!u_line.read || !(u_line.stage_valid_q &&
            (u_line.write_pointer_q[0] == u_line.read_pointer_q[0])));
        DropOnlyWhenWaitingFull :
        assert (!drop || (u_line.waiting_q == OCCUPANCY_W'(DELAY_DEPTH)));
        PassedWithinWaiting : assert (u_line.passed_q <= u_line.waiting_q);

        // Watched copy in the line
        if (watching_q && watched_held_q) begin
          WatchedBehind : assert (held_q == ahead_q + behind_q + 1'b1);
          WatchedInRange : assert (watched_q.timestamp < bx_time_t'(TIME_LIMIT + SETTING_LIMIT));
          if (ahead_q < COUNT_W'(u_line.decided_q)) begin
            WatchedDecidedPassed : assert (watched_may_leave_q);
          end
          WatchedMayLeavePassed : assert (!watched_may_leave_q || watched_gone_q);
          WatchedNotAfterLast :
          assert (in_frame_q && ((TIME_W + 1)'(watched_q.timestamp) <=
              (TIME_W + 1)'(last_time_q) + (TIME_W + 1)'(delay_q)));
          if (watched_gone_q) begin
            WatchedStaysPassed :
            assert (floor_valid_q && ((TIME_W + 1)'(floor_q) >
                (TIME_W + 1)'(watched_q.timestamp) + (TIME_W + 1)'(window_q)));
          end
          if (ahead_q < before_stage) begin
            WatchedBeforeNewest :
            assert (((TIME_W + 1)'(watched_q.timestamp) + (TIME_W + 1)'(window_q) <=
                (TIME_W + 1)'(u_line.newest_closing_q)) &&
                (u_line.newest_closing_q < bx_time_t'(TIME_LIMIT + 2 * SETTING_LIMIT)));
          end
          if ((ahead_q >= COUNT_W'(u_line.decided_q)) &&
              (ahead_q - COUNT_W'(u_line.decided_q) < COUNT_W'(u_line.passed_q))) begin
            WatchedCoveredPassed : assert (watched_gone_q);
          end
          if (ahead_q < prefetched) begin
            WatchedInPrefetch : assert (u_line.prefetch_q[watched_slot] == watched_q);
          end else if (ahead_q < before_stored) begin
            WatchedBeingRead : assert (bx_single_t'(u_line.bank_rdata[u_line.read_bank_q]) == watched_q);
          end else if (ahead_q < before_stage) begin
            WatchedStored : assert (watched_word == watched_q);
          end else begin
            WatchedStaged : assert (u_line.stage_valid_q && (u_line.stage_copy_q == watched_q));
          end
        end
        if (watching_q && !watched_held_q) begin
          WatchedTakenGone : assert (watched_gone_q && watched_may_leave_q);
          WatchedTakenBehind : assert (held_q <= behind_q);
        end
      end
    end
  end

  // Cover points
  always_comb begin
    if (started) begin
      CoverDrop : cover (drop && watching_q && (behind_q == COUNT_W'(DELAY_DEPTH - 1)));
      CoverDecidedBehindHeld : cover (write_in && (held_q > COUNT_W'(DELAY_DEPTH)));
      CoverWatchedLeaves : cover (watched_at_head && pop_in && head_decided && (behind_q != '0));
      CoverBankConflict : cover (u_line.bank_conflict && (u_line.stored_q != '0));
      CoverPassedInRam :
      cover (write_in && watching_q && watched_held_q && watched_gone_q &&
          (ahead_q >= COUNT_W'(PREFETCH_DEPTH)) && (u_line.prefetch_count_q == PREFETCH_W'(PREFETCH_DEPTH)));
    end
  end
endmodule
