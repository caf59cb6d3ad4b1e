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

  localparam int unsigned DEPTH = CFG.window_depth;
  localparam int unsigned INDEX_WIDTH = window_bits(CFG);
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam logic [INDEX_WIDTH-1:0] LAST_INDEX = INDEX_WIDTH'(DEPTH - 1);
  localparam int unsigned IN_FLIGHT_DEPTH = 6;
  localparam int unsigned IN_FLIGHT_COUNT_WIDTH = $clog2(IN_FLIGHT_DEPTH + 1);
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned COUNTERS = 6;
  localparam bx_pkg::bx_time_t BEHIND_LIMIT = bx_pkg::bx_time_t'(1) << (bx_pkg::TIME_W - 3);
  localparam bx_pkg::bx_time_t LAG_LIMIT = bx_pkg::bx_time_t'(1) << (bx_pkg::TIME_W - 2);

  function automatic logic [INDEX_WIDTH-1:0] next_index(logic [INDEX_WIDTH-1:0] index);
    return (index == LAST_INDEX) ? '0 : index + 1'b1;
  endfunction

  // Original behind the bound
  // An original behind the bound is never 2^45 LSB or more behind it, and one at or ahead of it
  // is less than 2^47 + 2^46 LSB ahead, so the gap tells the two apart.
  function automatic logic behind_bound(bx_time_t original, bx_time_t bound);
    bx_time_t gap;
    gap = bound - original;
    return (gap != '0) && (gap < BEHIND_LIMIT);
  endfunction

  // Input stage
  logic staged_valid;
  logic staged_take;
  bx_single_item_t staged_item;
  logic staged_single;
  logic staged_marker;
  logic staged_frame;
  logic staged_open;
  logic in_frame;

  // Original buffer
  logic push;
  logic pop;
  bx_single_t [DEPTH-1:0] entries;
  logic [INDEX_WIDTH-1:0] head;
  logic [INDEX_WIDTH-1:0] tail;
  logic [COUNT_WIDTH-1:0] used;
  logic full;
  logic empty;
  logic retire_head_q;
  logic retire_next_q;
  logic [INDEX_WIDTH-1:0] retire_tag_q;
  logic retire_ready;

  // Input floor
  bx_time_t floor_q;
  logic floor_known_q;
  bx_time_t floor_delayed_q;
  logic floor_delayed_known_q;

  // Delay line
  logic line_drop;
  logic line_head_valid;
  logic line_head_decided;
  logic line_head_open;
  bx_single_t line_head;
  logic line_empty;

  // Copy decision
  logic overflow_q;
  logic head_overflow;
  logic flush;
  logic issue;
  logic issue_ready;

  // Copies issued and not yet retired
  logic in_flight_ready;
  logic in_flight_valid;
  bx_time_t in_flight_oldest;
  logic [IN_FLIGHT_COUNT_WIDTH-1:0] in_flight_count;
  logic copies_none;

  // Output floor and tail
  logic retire;
  bx_time_t bound_q;
  logic bound_valid_q;
  bx_time_t bound_target;
  logic bound_load;
  logic head_behind;
  bx_time_t head_gap;
  bx_time_t bound_room;
  logic bound_fits;
  bx_time_t bound_next;
  logic bound_settles;
  bx_time_t floor_ahead_q;
  bx_time_t floor_step;
  logic floor_big_step;
  logic bound_recent;
  logic bound_recent_q;
  logic hold_single;
  logic frame_write;

  // Register the window and delay settings
  // The copies are sampled in reset too and have no reset. Both registers are locked during a
  // frame, so the cycle they add is never seen by a single.
  logic [9:0] window_q;
  logic [16:0] delay_q;

  always_ff @(posedge clk_i) begin
    window_q <= window_i;
    delay_q  <= delay_i;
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
  // A single outside a frame is taken and discarded, because only in-frame singles pair.
  assign full = (used == COUNT_WIDTH'(DEPTH));
  assign empty = (used == '0);
  assign push = staged_single && in_frame && !full && !hold_single;
  assign staged_take = push || (staged_single && !in_frame) || staged_marker || frame_write;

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
  // A waiting frame open forgets both. The next frame can start more than 2^47 LSB later, and the
  // old floor would then compare as later than every time in it.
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
      end else if (staged_open) begin
        floor_known_q <= 1'b0;
      end
      floor_delayed_q <= floor_q + TIME_W'(delay_q);
      floor_delayed_known_q <= floor_known_q && !staged_open;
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
      .delay_i       (delay_q),
      .drop_o        (line_drop),
      .floor_i       (floor_q),
      .floor_valid_i (floor_known_q),
      .window_i      (window_q),
      .head_valid_o  (line_head_valid),
      .head_decided_o(line_head_decided),
      .head_open_o   (line_head_open),
      .head_copy_o   (line_head),
      .pop_i         (issue),
      .empty_o       (line_empty)
  );

  // Test the oldest copy for an overflow
  // The flag is a cycle old, which is safe because a full buffer holds still while its head does
  // not precede the oldest copy. A flag taken on a copy issued in the same cycle is cleared.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else begin
      overflow_q <= full && line_head_valid && !issue && bound_recent &&
          !time_before(entries[head].timestamp, line_head.timestamp);
    end
  end

  // Issue the oldest copy once decided, on overflow or at a frame item
  // An overflowing copy is issued as it stands. Every buffer entry lies in its window, so the
  // row compare finds DEPTH partners and the expander discards the group.
  assign head_overflow = overflow_q && full;
  assign flush = staged_frame;
  assign issue = line_head_valid && (line_head_decided || head_overflow || flush) && issue_ready &&
      in_flight_ready;

  // Hold the time of every copy from issue to retire
  bx_fifo #(
      .item_t(bx_time_t),
      .DEPTH (IN_FLIGHT_DEPTH)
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
  // every copy. The same bound retires originals, so no partner leaves early. A waiting frame open
  // drops the bound with the input floor, and no copy is held then.
  assign bound_target = in_flight_valid ? in_flight_oldest :
      (line_head_valid ? line_head.timestamp : floor_delayed_q);
  assign bound_load = in_flight_valid || line_head_valid ||
      (!staged_open && line_empty && floor_delayed_known_q);

  // Step the bound no further than 2^45 LSB past the oldest original
  // A held output keeps the bound on an old copy while the floor moves on by any amount. The bound
  // then catches up in steps that wait for the originals it passes, so none of them reads as ahead.
  assign head_gap = bound_q - entries[head].timestamp;
  assign head_behind = bound_valid_q && !empty && (head_gap != '0) && (head_gap < BEHIND_LIMIT);
  assign bound_room = {3'b000, head_behind ? ~head_gap[TIME_W-4:0] : '1};
  assign bound_fits = !bound_valid_q || ((bound_target - bound_q) <= bound_room);
  assign bound_next = bound_fits ? bound_target : bound_q + bound_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= '0;
      bound_valid_q <= 1'b0;
    end else if (bound_load) begin
      bound_q <= bound_next;
      bound_valid_q <= 1'b1;
    end else if (staged_open) begin
      bound_valid_q <= 1'b0;
    end
  end

  // Add D to the input floor as it is taken
  always_ff @(posedge clk_i) begin
    floor_ahead_q <= ((push || staged_marker) ? staged_item.single.timestamp : floor_q) +
        TIME_W'(delay_q);
  end

  // Track whether the bound lies less than 2^46 LSB behind the input floor plus D
  // The lag reads true only while it was below the limit a cycle before, so once past it the bound
  // counts as recent again only on reaching the floor plus D or an open head copy. Before the first
  // copy of a frame is shown, a floor step of 2^45 LSB or more ends it too.
  assign bound_settles = bound_load && bound_fits && !in_flight_valid &&
      (!line_head_valid || line_head_open);
  assign floor_step = staged_item.single.timestamp - floor_q;
  assign floor_big_step = (push || staged_marker) && (floor_step >= BEHIND_LIMIT);
  assign bound_recent = bound_recent_q && (!bound_valid_q || ((floor_ahead_q - bound_q) < LAG_LIMIT));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_recent_q <= 1'b1;
    end else if (!bound_valid_q && line_empty) begin
      bound_recent_q <= 1'b1;
    end else if (!bound_valid_q) begin
      bound_recent_q <= bound_settles || (bound_recent_q && !floor_big_step);
    end else begin
      bound_recent_q <= bound_settles || bound_recent;
    end
  end

  // Hold singles while the bound may lag far behind
  // Markers still pass, so the held copies are decided and leave, and the bound catches up. An
  // original taken is then less than 2^47 + 2^46 LSB ahead of the bound.
  assign hold_single = !bound_recent;

  // Retire originals that precede the bound, testing the two oldest a cycle ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_head_q <= 1'b0;
      retire_next_q <= 1'b0;
      retire_tag_q  <= '0;
    end else begin
      retire_head_q <= bound_valid_q && (used >= COUNT_WIDTH'(1)) && behind_bound(
          entries[head].timestamp, bound_q
      );
      retire_next_q <= bound_valid_q && (used >= COUNT_WIDTH'(2)) && behind_bound(
          entries[next_index(head)].timestamp, bound_q
      );
      retire_tag_q <= head;
    end
  end

  // Empty the buffer at a frame item once no copy is left
  assign retire_ready = (retire_tag_q == head) ? retire_head_q : retire_next_q;
  assign pop = !empty && (retire_ready || (flush && copies_none));

  // Compare, expand and send the pairs
  // Frame items wait a few cycles on the drained engine, so the last floor marker leaves first.
  bx_engine_tail #(
      .CFG          (CFG),
      .PAIR_CLASS   (CLASS_DELAYED),
      .SETTLE_CYCLES(SETTLE_CYCLES),
      .COUNTERS     (COUNTERS)
  ) u_tail (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .staged_valid_i (staged_valid),
      .staged_item_i  (staged_item),
      .frame_take_o   (frame_write),
      .inside_o       (in_frame),
      .req_valid_i    (issue),
      .req_ready_o    (issue_ready),
      .req_opener_i   (line_head),
      .req_base_i     (head),
      .req_first_i    ('0),
      .req_limit_i    (used),
      .req_overflow_i (1'b0),
      .retire_o       (retire),
      .entries_i      (entries),
      .held_empty_i   (empty && copies_none),
      .floor_i        (bound_q),
      .floor_valid_i  (bound_valid_q),
      .drop_event_i   (line_drop),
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
  InputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_item_i
  ));
  IssueNeedsCopy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> line_head_valid);
  InFlightBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_flight_count < IN_FLIGHT_COUNT_WIDTH'(IN_FLIGHT_DEPTH));
  RetireNeedsIssue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> in_flight_valid);
  PopBehindBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && !flush |-> bound_valid_q && behind_bound(
      entries[head].timestamp, bound_q
  ));
  FlushPopNeedsNoCopy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && flush |-> copies_none || behind_bound(
      entries[head].timestamp, bound_q
  ));
  SingleOnlyWhenFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      staged_single && in_frame && !push |-> full || hold_single);
  BoundRises :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bound_valid_q && in_frame && !frame_write |=> !time_before(
      bound_q, $past(bound_q)
  ));
  NoCopyAtOpen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) staged_open |-> copies_none && empty);
  EmptyPointersMeet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty |-> head == tail);

  // Cover points
  CoverDelayOverflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && head_overflow && !line_head_decided);
  CoverDelayFrameFlush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && flush);
  CoverLineDrop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) line_drop);
  CoverOutsideFrame :
  cover property (@(posedge clk_i) disable iff (!rst_ni) staged_single && !in_frame);
  CoverResetMidTraffic :
  cover property (@(posedge clk_i) rst_ni && in_valid_i ##1 !rst_ni);
  CoverSingleHeldBehindBound :
  cover property (@(posedge clk_i) disable iff (!rst_ni) staged_single && in_frame && !full && hold_single);
  CoverBoundSteps :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bound_valid_q && bound_load && !bound_fits);
`endif

endmodule
