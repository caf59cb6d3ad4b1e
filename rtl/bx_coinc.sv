// Prompt coincidence engine

module bx_coinc #(
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                    in_valid_i,
    output logic                    in_ready_o,
    input  bx_pkg::bx_single_item_t in_item_i,

    input logic               [                  9:0]                        window_i,
    input bx_pkg::bx_policy_e                                                policy_i,
    input logic               [bx_pkg::MAX_LINKS-1:0][bx_pkg::MAX_LINKS-1:0] sector_accept_i,

    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output bx_pkg::bx_pair_item_t out_item_o,

    output bx_pkg::bx_counter_t [4:0] counters_o,
    input  logic                      counter_clear_i
);

  import bx_pkg::*;

  localparam int unsigned DEPTH = CFG.window_depth;
  localparam int unsigned INDEX_WIDTH = window_bits(CFG);
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int unsigned WINDOW_WIDTH = 10;
  localparam logic [INDEX_WIDTH-1:0] LAST_INDEX = INDEX_WIDTH'(DEPTH - 1);

  // Later time beyond the window of an earlier one
  function automatic logic beyond_window(bx_time_t opener, bx_time_t later, logic [9:0] window);
    bx_time_t difference;
    difference = later - opener;
    return !difference[TIME_W-1] &&
        ((difference[TIME_W-2:WINDOW_WIDTH] != '0) || (difference[WINDOW_WIDTH-1:0] > window));
  endfunction

  function automatic logic [INDEX_WIDTH-1:0] next_index(logic [INDEX_WIDTH-1:0] index);
    return (index == LAST_INDEX) ? '0 : index + 1'b1;
  endfunction

  // Input stage
  logic staged_valid;
  logic staged_take;
  bx_single_item_t staged_item;
  logic staged_single;
  logic staged_marker;
  logic staged_frame;
  logic staged_open;

  // Window buffer
  logic push;
  logic pop;
  bx_single_t [DEPTH-1:0] entries;
  logic [INDEX_WIDTH-1:0] head;
  logic [INDEX_WIDTH-1:0] tail;
  logic [COUNT_WIDTH-1:0] used;
  logic full;
  logic empty;

  // Opener decision
  logic [INDEX_WIDTH-1:0] decide_q;
  logic [COUNT_WIDTH-1:0] pending_q;
  bx_time_t floor_q;
  logic floor_known_q;
  bx_time_t floor_effective;
  logic floor_effective_valid;
  logic head_beyond;
  logic next_beyond;
  logic close_head_q;
  logic close_next_q;
  logic overflow_q;
  logic [INDEX_WIDTH-1:0] close_tag_q;
  logic head_fresh;
  logic head_closed;
  logic head_overflow;
  logic all_pending_full;
  logic flush;
  logic issue;
  logic issue_ready;

  // Runs of openers
  logic [COUNT_WIDTH-1:0] run_count_q;
  bx_time_t run_close_q;
  logic run_passed;
  logic [COUNT_WIDTH-1:0] run_left;
  logic run_close;
  logic [DEPTH-1:0][COUNT_WIDTH-1:0] closed_sizes_q;
  logic [INDEX_WIDTH-1:0] closed_read_q;
  logic [INDEX_WIDTH-1:0] closed_write_q;
  logic [COUNT_WIDTH-1:0] closed_runs_q;
  logic [COUNT_WIDTH-1:0] closed_front;
  logic closed_front_last;
  logic head_run_closed;
  logic issue_closed_run;
  logic [COUNT_WIDTH-1:0] request_limit;

  // Output tail
  logic retire;
  logic in_frame;
  bx_time_t floor_out;
  logic floor_out_valid;
  logic frame_write;

  // Register the window setting
  // The copy is sampled in reset too and has no reset. The window register is locked during a
  // frame, so the cycle it adds is never seen by a single.
  logic [WINDOW_WIDTH-1:0] window_q;

  always_ff @(posedge clk_i) begin
    window_q <= window_i;
  end

  // Register the input
  bx_reg_slice #(
      .item_t(bx_single_item_t)
  ) u_input_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_item_i  (in_item_i),
      .out_valid_o(staged_valid),
      .out_ready_i(staged_take),
      .out_item_o (staged_item)
  );

  assign staged_single = staged_valid && (staged_item.kind == ITEM_SINGLE);
  assign staged_marker = staged_valid && (staged_item.kind == ITEM_MARKER);
  assign staged_frame = staged_valid && ((staged_item.kind == ITEM_OPEN) ||
      (staged_item.kind == ITEM_CLOSE));
  assign staged_open = staged_valid && (staged_item.kind == ITEM_OPEN);

  // Take singles while a slot is free, markers at once, frame items once drained
  assign full = (used == COUNT_WIDTH'(DEPTH));
  assign empty = (used == '0);
  assign push = staged_single && !full;
  assign staged_take = push || staged_marker || frame_write;

  bx_window #(
      .CFG(CFG)
  ) u_window (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (push),
      .push_single_i(staged_item.single),
      .pop_i        (pop),
      .entries_o    (entries),
      .head_o       (head),
      .tail_o       (tail),
      .count_o      (used)
  );

  // Track the input floor
  // A waiting frame open forgets the floor. The next frame can start more than 2^47 LSB later, and
  // the old floor would then compare as later than every time in it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_q <= '0;
      floor_known_q <= 1'b0;
    end else if (push || staged_marker) begin
      floor_q <= staged_item.single.timestamp;
      floor_known_q <= 1'b1;
    end else if (staged_open) begin
      floor_known_q <= 1'b0;
    end
  end

  // Test the two oldest undecided openers against the floor
  // The flags are a cycle old, which is safe because a closed window stays closed.
  assign floor_effective = (staged_single || staged_marker) ? staged_item.single.timestamp : floor_q;
  assign floor_effective_valid = staged_single || staged_marker || floor_known_q;
  assign head_beyond = beyond_window(entries[decide_q].timestamp, floor_effective, window_q);
  assign next_beyond = beyond_window(
      entries[next_index(decide_q)].timestamp, floor_effective, window_q
  );
  assign all_pending_full = full && (pending_q == COUNT_WIDTH'(DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_head_q <= 1'b0;
      close_next_q <= 1'b0;
      overflow_q   <= 1'b0;
      close_tag_q  <= '0;
    end else begin
      close_head_q <= floor_effective_valid && (pending_q >= COUNT_WIDTH'(1)) && head_beyond;
      close_next_q <= floor_effective_valid && (pending_q >= COUNT_WIDTH'(2)) && next_beyond;
      overflow_q   <= all_pending_full && staged_single && !head_beyond && !run_passed &&
          !head_run_closed;
      close_tag_q  <= decide_q;
    end
  end

  // Close the open run once the floor passes its newest window
  // Each opener of the open run was taken within W of the one before, so the floor compares on it
  // stay far below 2^47 LSB. Markers can move the floor any distance past a closed run while the
  // output holds it back, so a closed opener is never compared with the floor again.
  assign run_passed = floor_effective_valid && (run_count_q != '0) &&
      time_before(run_close_q, floor_effective);
  assign run_left = run_count_q - COUNT_WIDTH'(issue && !head_run_closed);
  assign run_close = run_passed && (run_left != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_count_q <= '0;
      run_close_q <= '0;
    end else begin
      run_count_q <= (run_passed ? '0 : run_left) + COUNT_WIDTH'(push);
      if (push) begin
        run_close_q <= staged_item.single.timestamp + TIME_W'(window_q);
      end
    end
  end

  // Queue the sizes of closed runs still pending
  assign closed_front = closed_sizes_q[closed_read_q];
  assign closed_front_last = (closed_front == COUNT_WIDTH'(1));
  assign head_run_closed = (closed_runs_q != '0);
  assign issue_closed_run = issue && head_run_closed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_read_q  <= '0;
      closed_write_q <= '0;
      closed_runs_q  <= '0;
    end else begin
      if (run_close) begin
        closed_write_q <= next_index(closed_write_q);
      end
      if (issue_closed_run && closed_front_last) begin
        closed_read_q <= next_index(closed_read_q);
      end
      closed_runs_q <= closed_runs_q + COUNT_WIDTH'(run_close) -
          COUNT_WIDTH'(issue_closed_run && closed_front_last);
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_close) begin
      closed_sizes_q[closed_write_q] <= run_left;
    end
    if (issue_closed_run && !closed_front_last) begin
      closed_sizes_q[closed_read_q] <= closed_front - 1'b1;
    end
  end

  // Decide the oldest opener when its window is closed, at a frame item, or on overflow
  // An overflow needs a full buffer of pending openers and the next single in_frame the
  // oldest window, so the oldest opener has at least DEPTH partners.
  assign head_fresh = (close_tag_q == decide_q);
  assign head_closed = head_run_closed || (head_fresh ? close_head_q : close_next_q);
  assign head_overflow = head_fresh && overflow_q && all_pending_full && staged_single;
  assign flush = staged_frame;
  assign issue = (pending_q != '0) && (head_closed || head_overflow || flush) && issue_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_q  <= '0;
      pending_q <= '0;
    end else begin
      if (issue) begin
        decide_q <= next_index(decide_q);
      end
      pending_q <= pending_q + COUNT_WIDTH'(push) - COUNT_WIDTH'(issue);
    end
  end

  // Compare a closed opener with the rest of its run only
  // Singles taken after the run closed can lie any distance past its windows and read as inside.
  assign request_limit = head_run_closed ? closed_front : pending_q;

  // Free the opener slot once its last pair has left
  assign pop = retire;

  // Output floor is the oldest opener still held, else the input floor
  assign floor_out = empty ? floor_q : entries[head].timestamp;
  assign floor_out_valid = !empty || floor_known_q;

  // Compare, expand and send the pairs
  bx_engine_tail #(
      .CFG          (CFG),
      .PAIR_CLASS   (CLASS_PROMPT),
      .SETTLE_CYCLES(0),
      .COUNTERS     (5),
      .MARKER_CHECK (1'b0)
  ) u_tail (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .staged_valid_i (staged_valid),
      .staged_item_i  (staged_item),
      .frame_take_o   (frame_write),
      .inside_o       (in_frame),
      .req_valid_i    (issue),
      .req_ready_o    (issue_ready),
      .req_opener_i   (entries[decide_q]),
      .req_base_i     (decide_q),
      .req_first_i    (COUNT_WIDTH'(1)),
      .req_limit_i    (request_limit),
      .req_overflow_i (head_overflow && !head_closed),
      .retire_o       (retire),
      .entries_i      (entries),
      .held_empty_i   (empty),
      .floor_i        (floor_out),
      .floor_valid_i  (floor_out_valid),
      .drop_event_i   (1'b0),
      .window_i       (window_q),
      .policy_i       (policy_i),
      .sector_accept_i(sector_accept_i),
      .out_valid_o    (out_valid_o),
      .out_ready_i    (out_ready_i),
      .out_item_o     (out_item_o),
      .counters_o     (counters_o),
      .counter_clear_i(counter_clear_i)
  );

`ifndef SYNTHESIS
  // Position of a closed run counted from the oldest
  function automatic logic [INDEX_WIDTH-1:0] logical_run(logic [INDEX_WIDTH-1:0] slot);
    logic [INDEX_WIDTH:0] offset;
    offset = {1'b0, slot} - {1'b0, closed_read_q};
    if (offset[INDEX_WIDTH]) begin
      offset = offset + (INDEX_WIDTH + 1)'(DEPTH);
    end
    return offset[INDEX_WIDTH-1:0];
  endfunction

  // Keep the singles taken and not yet decided, oldest first
  bx_single_t undecided[$];
  int unsigned window_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      undecided.delete();
      window_held_q <= 0;
    end else begin
      if (issue) begin
        IssueNeedsPending : assert ((undecided.size() != 0) && (undecided[0] == entries[decide_q]));
        if (undecided.size() != 0) begin
          void'(undecided.pop_front());
        end
      end
      if (push) begin
        undecided.push_back(staged_item.single);
      end
      window_held_q <= window_held_q + 32'(push) - 32'(pop);
    end
  end

  // Place the floors of a frame on an unbounded line
  // The output floor jumps 2^47 LSB or more in one cycle when an opener held through a long output
  // stall leaves, so the marker order is checked here on the line instead of in the tail.
  function automatic longint line_step(bx_time_t later, bx_time_t earlier);
    bx_time_t difference;
    difference = later - earlier;
    return longint'(signed'(difference));
  endfunction

  longint input_line_q;
  longint input_line;
  longint entry_line_q[DEPTH];
  longint output_line;
  longint marker_line_q;
  logic   marker_line_valid_q;

  assign input_line = floor_known_q ? input_line_q + line_step(staged_item.single.timestamp, floor_q) : 0;
  assign output_line = empty ? input_line_q : entry_line_q[head];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_line_q <= 0;
      marker_line_q <= 0;
      marker_line_valid_q <= 1'b0;
    end else begin
      if (push || staged_marker) begin
        input_line_q <= input_line;
      end
      if (push) begin
        entry_line_q[tail] <= input_line;
      end
      if (frame_write) begin
        marker_line_valid_q <= 1'b0;
      end else if (u_tail.marker_write) begin
        marker_line_valid_q <= 1'b1;
        marker_line_q <= output_line;
      end
    end
  end

  MarkerFloorRises :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_tail.marker_write && marker_line_valid_q |-> output_line >= marker_line_q);

  InputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_item_i
  ));
  SinglesInsideFrame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) staged_single |-> in_frame);
  PendingWithinUsed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q <= used);
  RetireNeedsDecided :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> used != pending_q);
  SingleOnlyWhenFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      staged_single && !staged_take |-> window_held_q == DEPTH);

  // Count the pending openers of every run
  int unsigned run_total;

  always_comb begin
    run_total = 32'(run_count_q);
    for (int unsigned run = 0; run < DEPTH; run++) begin
      if (32'(logical_run(INDEX_WIDTH'(run))) < 32'(closed_runs_q)) begin
        run_total += 32'(closed_sizes_q[run]);
      end
    end
  end

  RunsCoverPending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_total == 32'(pending_q));
  ClosedRunsNotEmpty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_run_closed |-> closed_front != '0);
  DecidePointerInside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q == used |-> decide_q == head);
  TailFollowsDecide :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q == '0 |-> decide_q == tail);

  // Cover points
  CoverWindowFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full && staged_single);
  CoverWindowOverflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && head_overflow && !head_closed);
  CoverClosedRunCut :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && head_run_closed && (closed_front < pending_q));
  CoverClosedRunsQueued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) closed_runs_q >= COUNT_WIDTH'(2));
  CoverFrameFlush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && flush);
  CoverResetMidTraffic :
  cover property (@(posedge clk_i) rst_ni && in_valid_i ##1 !rst_ni);
`endif

endmodule
