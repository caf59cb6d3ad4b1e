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
      overflow_q   <= all_pending_full && staged_single && !head_beyond;
      close_tag_q  <= decide_q;
    end
  end

  // Decide the oldest opener when its window is closed, at a frame item, or on overflow
  // An overflow needs a full buffer of pending openers and the next single in_frame the
  // oldest window, so the oldest opener has at least DEPTH partners.
  assign head_fresh = (close_tag_q == decide_q);
  assign head_closed = head_fresh ? close_head_q : close_next_q;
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
      .COUNTERS     (5)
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
      .req_limit_i    (pending_q),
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
  DecidePointerInside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q == used |-> decide_q == head);
  TailFollowsDecide :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q == '0 |-> decide_q == tail);

  // Cover points
  CoverWindowFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full && staged_single);
  CoverWindowOverflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && head_overflow && !head_closed);
  CoverFrameFlush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && flush);
  CoverResetMidTraffic :
  cover property (@(posedge clk_i) rst_ni && in_valid_i ##1 !rst_ni);
`endif

endmodule
