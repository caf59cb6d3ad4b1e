// Two-input merge node

module bx_merge_node #(
    // CFG is kept for the common parameter list although no size here depends on it
    // verilator lint_off UNUSEDPARAM
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT
    // verilator lint_on UNUSEDPARAM
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               left_valid_i,
    input  bx_pkg::bx_single_t left_head_i,
    input  bx_pkg::bx_time_t   left_floor_i,
    input  logic               left_floor_valid_i,
    input  logic               left_floor_raised_i,
    input  logic               left_infinite_i,
    output logic               left_pop_o,
    input  logic               right_valid_i,
    input  bx_pkg::bx_single_t right_head_i,
    input  bx_pkg::bx_time_t   right_floor_i,
    input  logic               right_floor_valid_i,
    input  logic               right_floor_raised_i,
    input  logic               right_infinite_i,
    output logic               right_pop_o,
    output logic               out_valid_o,
    output bx_pkg::bx_single_t out_head_o,
    output bx_pkg::bx_time_t   out_floor_o,
    output logic               out_floor_valid_o,
    output logic               out_floor_raised_o,
    output logic               out_infinite_o,
    input  logic               out_pop_i
);

  import bx_pkg::*;

  // Modular order with the equality test beside the subtract
  function automatic logic precedes(bx_time_t a, bx_time_t b);
    bx_time_t diff;
    diff = b - a;
    return !diff[TIME_W-1] && (a != b);
  endfunction

  logic             left_open;
  logic             right_open;
  logic             right_head_first;
  logic             right_floor_first;
  logic             right_head_below_floor;
  logic             right_floor_below_floor;
  logic             right_bound_first;
  logic             take_left;
  logic             take_right;
  logic             push;
  bx_single_t       push_head;
  bx_time_t         left_bound;
  bx_time_t         right_bound;
  logic             left_bound_raised;
  logic             right_bound_raised;

  logic       [1:0] count_q;
  bx_single_t [1:0] entry_q;
  logic             room;
  bx_time_t         floor_q;
  logic             floor_valid_q;
  logic             floor_raised_q;
  logic             infinite_q;

  // A side without a head and with an infinite floor never holds up the other
  assign left_open = left_infinite_i && !left_valid_i;
  assign right_open = right_infinite_i && !right_valid_i;

  // Compare the right side against the left, once per pairing of head and floor
  assign right_head_first = precedes(right_head_i.timestamp, left_head_i.timestamp);
  assign right_floor_first = precedes(right_floor_i, left_head_i.timestamp);
  assign right_head_below_floor = precedes(right_head_i.timestamp, left_floor_i);
  assign right_floor_below_floor = precedes(right_floor_i, left_floor_i);

  // Pick a head, left on equal times
  assign room = (count_q != 2'd2);
  assign take_left = room && left_valid_i &&
      (right_valid_i ? !right_head_first :
                       (right_open || (right_floor_valid_i && !right_floor_first)));
  assign take_right = room && right_valid_i &&
      (left_valid_i ? right_head_first :
                      (left_open || (left_floor_valid_i && right_head_below_floor)));
  assign push = take_left || take_right;
  assign push_head = take_left ? left_head_i : right_head_i;

  // Earlier of the two side bounds
  assign left_bound = left_valid_i ? left_head_i.timestamp : left_floor_i;
  assign right_bound = right_valid_i ? right_head_i.timestamp : right_floor_i;
  assign left_bound_raised = !left_valid_i && left_floor_raised_i;
  assign right_bound_raised = !right_valid_i && right_floor_raised_i;
  always_comb begin
    case ({
      left_valid_i, right_valid_i
    })
      2'b11:   right_bound_first = right_head_first;
      2'b10:   right_bound_first = right_floor_first;
      2'b01:   right_bound_first = right_head_below_floor;
      default: right_bound_first = right_floor_below_floor;
    endcase
  end

  // Output buffer control and floor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      floor_q <= '0;
      floor_valid_q <= 1'b0;
      floor_raised_q <= 1'b0;
      infinite_q <= 1'b0;
    end else begin
      count_q <= count_q + 2'(push) - 2'(out_pop_i);

      infinite_q <= left_open && right_open;
      if (left_open) begin
        floor_q <= right_bound;
        floor_raised_q <= right_bound_raised;
        floor_valid_q <= right_valid_i || right_floor_valid_i;
      end else if (right_open) begin
        floor_q <= left_bound;
        floor_raised_q <= left_bound_raised;
        floor_valid_q <= left_valid_i || left_floor_valid_i;
      end else begin
        floor_q <= right_bound_first ? right_bound : left_bound;
        floor_raised_q <= right_bound_first ? right_bound_raised : left_bound_raised;
        floor_valid_q <= (left_valid_i || left_floor_valid_i) &&
            (right_valid_i || right_floor_valid_i);
      end
    end
  end

  // Output buffer data
  always_ff @(posedge clk_i) begin
    if (push && ((count_q == 2'd0) || ((count_q == 2'd1) && out_pop_i))) begin
      entry_q[0] <= push_head;
    end else if (out_pop_i) begin
      entry_q[0] <= entry_q[1];
    end
    if (push && (count_q == 2'd1) && !out_pop_i) begin
      entry_q[1] <= push_head;
    end
  end

  assign left_pop_o = take_left;
  assign right_pop_o = take_right;
  assign out_valid_o = (count_q != 2'd0);
  assign out_head_o = entry_q[0];
  assign out_floor_o = floor_q;
  assign out_floor_valid_o = floor_valid_q;
  assign out_floor_raised_o = floor_raised_q;
  assign out_infinite_o = infinite_q;

`ifndef SYNTHESIS
  // The order checks of the buffer and floor are placed in bx_merge_tree, because only the tree knows when it has
  // settled after a lane enable change.
  PopOnlyValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_pop_i |-> out_valid_o);
  CountRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q != 2'd3);
  OneSide :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_left && take_right));

  // Cover points
  CoverEqualHeads :
  cover property (@(posedge clk_i) disable iff (!rst_ni) left_valid_i && right_valid_i && (left_head_i.timestamp == right_head_i.timestamp) && push);
  CoverRightBeforeLeft :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_right && left_valid_i);
`endif

endmodule
