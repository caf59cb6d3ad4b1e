// Delayed coincidence engine

module bx_delay #(
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                    in_valid_i,
    output logic                    in_ready_o,
    input  bx_pkg::bx_single_item_t in_item_i,

    input logic               [                  9:0]                        window_i,
    input logic               [                 16:0]                        delay_i,
    input bx_pkg::bx_policy_e                                                policy_i,
    input logic               [bx_pkg::MAX_LINKS-1:0][bx_pkg::MAX_LINKS-1:0] sector_accept_i,

    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output bx_pkg::bx_pair_item_t out_item_o,

    output bx_pkg::bx_counter_t [5:0] counters_o,
    input  logic                      counter_clear_i
);

  import bx_pkg::*;

  localparam int unsigned Depth = CFG.window_depth;
  localparam int unsigned IndexWidth = window_bits(CFG);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned WindowWidth = 10;
  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(Depth - 1);
  localparam int unsigned PrefetchIndexWidth = 2;
  localparam int unsigned InFlightDepth = 6;
  localparam int unsigned InFlightCountWidth = $clog2(InFlightDepth + 1);
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleWidth = $clog2(SettleCycles + 1);

  // Counter order
  localparam int unsigned CounterGroups = 0;
  localparam int unsigned CounterPairs = 1;
  localparam int unsigned CounterMultiples = 2;
  localparam int unsigned CounterRejects = 3;
  localparam int unsigned CounterOverflows = 4;
  localparam int unsigned CounterDrops = 5;
  localparam int unsigned Counters = 6;

  // Later time beyond the window of an earlier one
  function automatic logic beyond_window(bx_time_t opener, bx_time_t later, logic [9:0] window);
    bx_time_t difference;
    difference = later - opener;
    return !difference[TIME_W-1] &&
        ((difference[TIME_W-2:WindowWidth] != '0) || (difference[WindowWidth-1:0] > window));
  endfunction

  function automatic logic [IndexWidth-1:0] next_index(logic [IndexWidth-1:0] index);
    return (index == LastIndex) ? '0 : index + 1'b1;
  endfunction

  // Input stage
  logic staged_valid;
  logic staged_take;
  bx_single_item_t staged_item;
  logic staged_single;
  logic staged_marker;
  logic staged_frame;
  logic inside_q;

  // Original buffer
  logic push;
  logic pop;
  bx_single_t [Depth-1:0] entries;
  logic [IndexWidth-1:0] head;
  logic [IndexWidth-1:0] tail;
  logic [CountWidth-1:0] used;
  logic full;
  logic empty;
  logic retire_head_q;
  logic retire_next_q;
  logic [IndexWidth-1:0] retire_tag_q;
  logic retire_ready;

  // Input floor
  bx_time_t floor_q;
  logic floor_known_q;
  bx_time_t floor_delayed_q;
  logic floor_delayed_known_q;

  // Delay line
  logic line_drop;
  logic line_head_valid;
  bx_single_t line_head;
  logic line_next_valid;
  bx_time_t line_next_time;
  logic [PrefetchIndexWidth-1:0] line_index;
  logic line_empty;

  // Copy decision
  logic close_head_q;
  logic close_next_q;
  logic overflow_q;
  logic [PrefetchIndexWidth-1:0] close_tag_q;
  logic head_fresh;
  logic head_closed;
  logic head_overflow;
  logic flush;
  logic issue;
  logic issue_ready;

  // Copies issued and not yet retired
  logic in_flight_ready;
  logic in_flight_valid;
  bx_time_t in_flight_oldest;
  logic [InFlightCountWidth-1:0] in_flight_count;
  logic copies_none;

  // Group pipeline and expander
  logic group_valid;
  logic group_ready;
  bx_single_t group_opener;
  logic [IndexWidth-1:0] group_base;
  logic [CountWidth-1:0] group_partners;
  logic [CountWidth-1:0] group_accepted;
  logic group_overflow;
  logic [Depth-1:0] group_accept_mask;
  logic [IndexWidth-1:0] group_winner;
  logic pair_valid;
  logic pair_ready;
  bx_pair_item_t pair_item;
  logic retire;
  logic group_event;
  logic multiple_event;
  logic overflow_event;
  logic [CountWidth-1:0] reject_count;

  // Output floor and queue
  bx_time_t bound_q;
  logic bound_valid_q;
  logic drained;
  logic [SettleWidth-1:0] settle_q;
  logic settled;
  logic queue_valid;
  logic queue_ready;
  bx_pair_item_t queue_item;
  logic [1:0] queue_count;
  logic marker_due;
  logic marker_write;
  logic frame_write;
  logic marker_sent_q;
  bx_time_t marker_floor_q;
  logic pair_out;
  bx_counter_t [Counters-1:0] counters_q;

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

  // Take singles while a slot is free, markers at once, frame items once drained
  // A single outside a frame is taken and discarded, because only in-frame singles pair.
  assign full = (used == CountWidth'(Depth));
  assign empty = (used == '0);
  assign push = staged_single && inside_q && !full;
  assign staged_take = push || (staged_single && !inside_q) || staged_marker || frame_write;

  // Track the frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= 1'b0;
    end else if (frame_write) begin
      inside_q <= (staged_item.kind == ITEM_OPEN);
    end
  end

  // Hold the originals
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

  // Track the input floor and its delayed value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_q <= '0;
      floor_known_q <= 1'b0;
      floor_delayed_q <= '0;
      floor_delayed_known_q <= 1'b0;
    end else begin
      if (push || staged_marker) begin
        floor_q <= staged_item.single.timestamp;
        floor_known_q <= 1'b1;
      end
      floor_delayed_q <= floor_q + TIME_W'(delay_i);
      floor_delayed_known_q <= floor_known_q;
    end
  end

  // Write a copy of every original
  bx_delay_line #(
      .CFG(CFG)
  ) u_line (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (push),
      .write_single_i(staged_item.single),
      .delay_i       (delay_i),
      .drop_o        (line_drop),
      .head_valid_o  (line_head_valid),
      .head_copy_o   (line_head),
      .next_valid_o  (line_next_valid),
      .next_time_o   (line_next_time),
      .head_index_o  (line_index),
      .pop_i         (issue),
      .empty_o       (line_empty)
  );

  // Test the two oldest copies against the floor, and the oldest for an overflow
  // The flags are a cycle old, which is safe because a closed window stays closed and a full
  // buffer holds still while its head does not precede the oldest copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_head_q <= 1'b0;
      close_next_q <= 1'b0;
      overflow_q   <= 1'b0;
      close_tag_q  <= '0;
    end else begin
      close_head_q <= floor_known_q && line_head_valid && beyond_window(
          line_head.timestamp, floor_q, window_i
      );
      close_next_q <= floor_known_q && line_next_valid && beyond_window(
          line_next_time, floor_q, window_i
      );
      overflow_q <= full && line_head_valid && !time_before(
          entries[head].timestamp, line_head.timestamp
      );
      close_tag_q <= line_index;
    end
  end

  // Decide the oldest copy when its window is closed, on overflow or at a frame item
  // An overflowing copy is issued as it stands. Every buffer entry lies in its window, so the
  // row compare finds Depth partners and the expander discards the group.
  assign head_fresh = (close_tag_q == line_index);
  assign head_closed = head_fresh ? close_head_q : close_next_q;
  assign head_overflow = head_fresh && overflow_q && full;
  assign flush = staged_frame;
  assign issue = line_head_valid && (head_closed || head_overflow || flush) && issue_ready &&
      in_flight_ready;

  // Compare the copy against the original buffer
  bx_row_compare #(
      .CFG(CFG)
  ) u_row_compare (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (issue),
      .req_ready_o        (issue_ready),
      .req_opener_i       (line_head),
      .req_base_i         (head),
      .req_first_i        ('0),
      .req_limit_i        (used),
      .req_overflow_i     (1'b0),
      .entries_i          (entries),
      .window_i           (window_i),
      .sector_accept_i    (sector_accept_i),
      .group_valid_o      (group_valid),
      .group_ready_i      (group_ready),
      .group_opener_o     (group_opener),
      .group_base_o       (group_base),
      .group_partners_o   (group_partners),
      .group_accepted_o   (group_accepted),
      .group_overflow_o   (group_overflow),
      .group_accept_mask_o(group_accept_mask),
      .group_winner_o     (group_winner)
  );

  // Expand the group into pairs
  bx_expander #(
      .CFG       (CFG),
      .PAIR_CLASS(CLASS_DELAYED)
  ) u_expander (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .policy_i           (policy_i),
      .group_valid_i      (group_valid),
      .group_ready_o      (group_ready),
      .group_opener_i     (group_opener),
      .group_base_i       (group_base),
      .group_partners_i   (group_partners),
      .group_accepted_i   (group_accepted),
      .group_overflow_i   (group_overflow),
      .group_accept_mask_i(group_accept_mask),
      .group_winner_i     (group_winner),
      .entries_i          (entries),
      .pair_valid_o       (pair_valid),
      .pair_ready_i       (pair_ready),
      .pair_item_o        (pair_item),
      .retire_o           (retire),
      .group_event_o      (group_event),
      .multiple_event_o   (multiple_event),
      .overflow_event_o   (overflow_event),
      .reject_count_o     (reject_count)
  );

  // Hold the time of every copy from issue to retire
  bx_fifo #(
      .item_t(bx_time_t),
      .DEPTH (InFlightDepth)
  ) u_in_flight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_ready_o (in_flight_ready),
      .in_item_i  (line_head.timestamp),
      .out_valid_o(in_flight_valid),
      .out_ready_i(retire),
      .out_item_o (in_flight_oldest),
      .count_o    (in_flight_count)
  );

  assign copies_none = line_empty && !in_flight_valid;

  // Bound the output floor by the oldest copy not yet retired, else the input floor plus D
  // While copies sit in the RAM and none is visible yet the bound holds, so it stays below
  // every copy. The same bound retires originals, so no partner leaves early.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= '0;
      bound_valid_q <= 1'b0;
    end else if (in_flight_valid) begin
      bound_q <= in_flight_oldest;
      bound_valid_q <= 1'b1;
    end else if (line_head_valid) begin
      bound_q <= line_head.timestamp;
      bound_valid_q <= 1'b1;
    end else if (line_empty && floor_delayed_known_q) begin
      bound_q <= floor_delayed_q;
      bound_valid_q <= 1'b1;
    end
  end

  // Retire originals that precede the bound, testing the two oldest a cycle ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_head_q <= 1'b0;
      retire_next_q <= 1'b0;
      retire_tag_q  <= '0;
    end else begin
      retire_head_q <= bound_valid_q && (used >= CountWidth'(1)) && time_before(
          entries[head].timestamp, bound_q
      );
      retire_next_q <= bound_valid_q && (used >= CountWidth'(2)) && time_before(
          entries[next_index(head)].timestamp, bound_q
      );
      retire_tag_q <= head;
    end
  end

  // Empty the buffer at a frame item once no copy is left
  assign retire_ready = (retire_tag_q == head) ? retire_head_q : retire_next_q;
  assign pop = !empty && (retire_ready || (flush && copies_none));

  // Let a frame item pass only after the floor has settled on the drained engine
  assign drained = empty && copies_none && !pair_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= SettleWidth'(SettleCycles);
    end else if (!drained || (staged_valid && !staged_frame)) begin
      settle_q <= '0;
    end else if (settle_q != SettleWidth'(SettleCycles)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = drained && (settle_q == SettleWidth'(SettleCycles));

  // Merge pairs, markers and frame items into the output queue
  assign marker_due = inside_q && bound_valid_q && (!marker_sent_q || (bound_q != marker_floor_q));
  assign pair_ready = queue_ready;
  assign marker_write = queue_ready && !pair_valid && marker_due;
  assign frame_write = queue_ready && staged_frame && settled && !marker_due;

  always_comb begin
    queue_item = '0;
    queue_item.pair_class = CLASS_DELAYED;
    if (pair_valid) begin
      queue_item = pair_item;
    end else if (marker_due) begin
      queue_item.kind = ITEM_MARKER;
      queue_item.event_time = bound_q;
    end else begin
      queue_item.kind = staged_item.kind;
      queue_item.event_time = staged_item.single.timestamp;
      queue_item.first = staged_item.single;
    end
  end

  assign queue_valid = pair_valid || marker_write || frame_write;

  // Start every frame with a fresh marker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_sent_q  <= 1'b0;
      marker_floor_q <= '0;
    end else if (frame_write) begin
      marker_sent_q <= 1'b0;
    end else if (marker_write) begin
      marker_sent_q  <= 1'b1;
      marker_floor_q <= bound_q;
    end
  end

  bx_fifo #(
      .item_t(bx_pair_item_t),
      .DEPTH (2)
  ) u_output_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (queue_valid),
      .in_ready_o (queue_ready),
      .in_item_i  (queue_item),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_item_o (out_item_o),
      .count_o    (queue_count)
  );

  // Count group outcomes, pairs sent and dropped copies
  assign pair_out = out_valid_o && out_ready_i && (out_item_o.kind == ITEM_SINGLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_q <= '0;
    end else if (counter_clear_i) begin
      counters_q <= '0;
    end else begin
      counters_q[CounterGroups] <= counters_q[CounterGroups] + COUNTER_W'(group_event);
      counters_q[CounterPairs] <= counters_q[CounterPairs] + COUNTER_W'(pair_out);
      counters_q[CounterMultiples] <= counters_q[CounterMultiples] + COUNTER_W'(multiple_event);
      counters_q[CounterRejects] <= counters_q[CounterRejects] + COUNTER_W'(reject_count);
      counters_q[CounterOverflows] <= counters_q[CounterOverflows] + COUNTER_W'(overflow_event);
      counters_q[CounterDrops] <= counters_q[CounterDrops] + COUNTER_W'(line_drop);
    end
  end

  assign counters_o = counters_q;

`ifndef SYNTHESIS
  OutputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_item_o
  ));
  InputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_item_i
  ));
  IssueNeedsCopy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> line_head_valid);
  InFlightBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_flight_count < InFlightCountWidth'(InFlightDepth));
  RetireNeedsIssue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> in_flight_valid);
  PopBehindBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && !flush |-> bound_valid_q && time_before(
      entries[head].timestamp, bound_q
  ));
  FlushPopNeedsNoCopy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && flush |-> copies_none || time_before(
      entries[head].timestamp, bound_q
  ));
  SingleOnlyWhenFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      staged_single && inside_q && !push |-> full);
  FrameItemsDrained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_write |-> empty && copies_none && !pair_valid);
  PairsInsideFrame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_valid |-> inside_q);
  PairAtBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_valid |-> bound_valid_q && !time_before(
      pair_item.event_time, bound_q
  ));
  MarkerFloorRises :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      marker_write && marker_sent_q |-> !time_before(
      bound_q, marker_floor_q
  ));
  BoundRises :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bound_valid_q && inside_q && !frame_write |=> !time_before(
      bound_q, $past(bound_q)
  ));
  EmptyPointersMeet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty |-> head == tail);
  QueueBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count <= 2'd2);

  // Cover points
  CoverDelayOverflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && head_overflow && !head_closed);
  CoverDelayFrameFlush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && flush);
  CoverLineDrop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) line_drop);
  CoverOutsideFrame :
  cover property (@(posedge clk_i) disable iff (!rst_ni) staged_single && !inside_q);
  CoverResetMidTraffic :
  cover property (@(posedge clk_i) rst_ni && in_valid_i ##1 !rst_ni);
`endif

endmodule
