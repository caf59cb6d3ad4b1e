// Merge lane head and floor

module bx_merge_lane #(
    // CFG is kept for the common parameter list although no size here depends on it
    // verilator lint_off UNUSEDPARAM
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    enable_i,
    input  bx_pkg::bx_time_t        limit_i,
    input  logic                    limit_valid_i,
    input  logic                    in_valid_i,
    output logic                    in_ready_o,
    input  bx_pkg::bx_single_item_t in_item_i,
    output logic                    out_valid_o,
    output bx_pkg::bx_single_t      out_head_o,
    output bx_pkg::bx_time_t        out_floor_o,
    output logic                    out_floor_valid_o,
    output logic                    out_floor_raised_o,
    output logic                    out_infinite_o,
    input  logic                    out_pop_i
);

  import bx_pkg::*;

  // Modular order with the equality test beside the subtract
  function automatic logic precedes(bx_time_t a, bx_time_t b);
    bx_time_t diff;
    diff = b - a;
    return !diff[TIME_W-1] && (a != b);
  endfunction

  // Order in which a distance of exactly half the range counts as later
  function automatic logic passes(bx_time_t a, bx_time_t b);
    bx_time_t diff;
    diff = b - a;
    return (diff != '0) && (!diff[TIME_W-1] || (diff[TIME_W-2:0] == '0));
  endfunction

  logic             enabled_q;
  logic             is_single;
  logic             item_past_limit;
  logic             item_before_floor;
  logic             floor_past_limit;
  logic             within_limit;
  logic             accept;
  logic             push;
  logic             move;
  logic             raise;
  logic       [1:0] count_q;
  bx_single_t [1:0] entry_q;
  bx_time_t         floor_q;
  logic             floor_valid_q;
  logic             floor_raised_q;

  // Hold an item that lies past the limit
  // The limit is 2^46 LSB past the last item the gate took, so every time held in the tree lies within 2^46 LSB (and
  // the small step back of an enable) of every other, and the serial compares of the nodes stay exact. One lane step
  // can be as long as 2^48 - 1 LSB, so an item is taken only when it neither passes the limit nor reads as earlier
  // than the floor. Together the two tests place it on the arc from the floor to the limit, which is shorter than
  // half the range.
  assign item_past_limit = passes(limit_i, in_item_i.single.timestamp);
  assign item_before_floor = precedes(in_item_i.single.timestamp, floor_q);
  assign floor_past_limit = precedes(limit_i, floor_q);
  always_comb begin
    if (!limit_valid_i) begin
      within_limit = !floor_valid_q;
    end else if (floor_valid_q) begin
      within_limit = !floor_past_limit && !item_past_limit && !item_before_floor;
    end else begin
      within_limit = !item_past_limit;
    end
  end

  // Take items up to the limit, and singles only while the buffer has room
  assign is_single = (in_item_i.kind == ITEM_SINGLE);
  assign in_ready_o = !enable_i || (within_limit && (!is_single || (count_q != 2'd2)));
  assign accept = in_valid_i && in_ready_o && enable_i;
  assign push = accept && is_single;
  assign move = accept && (in_item_i.kind inside {ITEM_SINGLE, ITEM_MARKER});

  // Raise the floor to the limit while the next item waits past it
  // A floor below the lane's next item is a safe promise, and the raised floor lets the gate take a later item.
  assign raise = enable_i && in_valid_i && limit_valid_i && !within_limit &&
      (!floor_valid_q || (!floor_past_limit && (floor_q != limit_i)));

  // Buffer control and floor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= 1'b0;
      count_q <= '0;
      floor_q <= '0;
      floor_valid_q <= 1'b0;
      floor_raised_q <= 1'b0;
    end else begin
      enabled_q <= enable_i;
      if (!enable_i) begin
        count_q <= '0;
        floor_valid_q <= 1'b0;
        floor_raised_q <= 1'b0;
      end else begin
        count_q <= count_q + 2'(push) - 2'(out_pop_i);

        // Every item of the lane bounds the items after it
        if (move) begin
          floor_q <= in_item_i.single.timestamp;
          floor_valid_q <= 1'b1;
          floor_raised_q <= 1'b0;
        end else if (raise) begin
          floor_q <= limit_i;
          floor_valid_q <= 1'b1;
          floor_raised_q <= 1'b1;
        end
      end
    end
  end

  // Buffer data
  always_ff @(posedge clk_i) begin
    if (push && ((count_q == 2'd0) || ((count_q == 2'd1) && out_pop_i))) begin
      entry_q[0] <= in_item_i.single;
    end else if (out_pop_i) begin
      entry_q[0] <= entry_q[1];
    end
    if (push && (count_q == 2'd1) && !out_pop_i) begin
      entry_q[1] <= in_item_i.single;
    end
  end

  // A disabled lane drains its FIFO and holds up nothing
  assign out_valid_o = enable_i && (count_q != 2'd0);
  assign out_head_o = entry_q[0];
  assign out_floor_o = floor_q;
  assign out_floor_valid_o = floor_valid_q;
  assign out_floor_raised_o = floor_raised_q;
  assign out_infinite_o = !enabled_q && (count_q == 2'd0);

`ifndef SYNTHESIS
  PopOnlyValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_pop_i |-> out_valid_o);
  CountRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q != 2'd3);
  LaneOrdered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && floor_valid_q && (in_item_i.kind inside {ITEM_SINGLE, ITEM_MARKER}) |->
      !precedes(
      in_item_i.single.timestamp, floor_q
  ));
  FloorMonotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) floor_valid_q && $past(
      floor_valid_q
  ) |-> !precedes(
      floor_q, $past(floor_q)
  ));

  // Cover points
  CoverFloorRaised :
  cover property (@(posedge clk_i) disable iff (!rst_ni) raise);
`endif

endmodule
