// Full-width merge tree harness for the bounded check

module tree_bmc_formal #(
    parameter int unsigned OFFSET_W = 4
) (
    input logic                     clk_i,
    input logic [3:0]               valid_in,
    input logic [3:0]               single_in,
    input logic [3:0][OFFSET_W-1:0] offset_in,
    input logic                     pop_in,
    input logic      [OFFSET_W-1:0] limit_offset_in
);

  import bx_pkg::*;

  `include "merge_harness.svh"

  // Times straddle the wrap of the 48-bit count
  localparam bx_time_t BASE = '1 - bx_time_t'(2 ** (OFFSET_W - 1) - 1);

  logic                                         started = 1'b0;

  logic            [   LINKS-1:0]               lane_ready;
  bx_single_item_t [   LINKS-1:0]               lane_item;
  logic            [   LINKS-1:0][         4:0] sent_q;
  logic            [   LINKS-1:0][         4:0] received_q;
  logic            [   LINKS-1:0][OFFSET_W-1:0] last_offset_q;
  logic            [   LINKS-1:0]               last_valid_q;
  logic            [   LINKS-1:0]               stalled_q;
  logic            [   LINKS-1:0]               stalled_single_q;
  logic            [   LINKS-1:0][OFFSET_W-1:0] stalled_offset_q;

  logic                                         root_valid;
  bx_single_t                                   root_head;
  bx_time_t                                     root_floor;
  logic                                         root_floor_valid;
  logic                                         root_infinite;
  logic                                         pop;
  logic                                         out_last_valid_q;
  logic            [OFFSET_W-1:0]               out_last_offset_q;
  logic            [         4:0]               out_last_link_q;
  logic                                         promise_valid_q;
  logic            [OFFSET_W-1:0]               promise_q;
  logic            [         5:0]               popped_q;

  logic            [OFFSET_W-1:0]               root_offset;
  logic            [OFFSET_W-1:0]               floor_offset;
  logic            [         1:0]               root_lane;

  always_ff @(posedge clk_i) started <= 1'b1;

  // Lane items carry their lane and a per-lane sequence number as the tag
  always_comb begin
    for (int lane = 0; lane < LINKS; lane++) begin
      lane_item[lane].kind = single_in[lane] ? ITEM_SINGLE : ITEM_MARKER;
      lane_item[lane].single.timestamp = BASE + TIME_W'(offset_in[lane]);
      lane_item[lane].single.link = LINK_W'(lane);
      lane_item[lane].single.crystal = CRYSTAL_W'(sent_q[lane]);
      lane_item[lane].single.energy = '0;
    end
  end

  bx_merge_tree #(
      .CFG(CFG)
  ) u_tree (
      .clk_i(clk_i),
      .rst_ni(started),
      .lane_enable_i({LINKS{1'b1}}),
      .limit_i(BASE + TIME_W'(limit_offset_in)),
      .limit_valid_i(1'b1),
      .lane_valid_i(valid_in),
      .lane_ready_o(lane_ready),
      .lane_item_i(lane_item),
      .out_valid_o(root_valid),
      .out_head_o(root_head),
      .out_floor_o(root_floor),
      .out_floor_valid_o(root_floor_valid),
      .out_floor_raised_o(),
      .out_infinite_o(root_infinite),
      .out_pop_i(pop)
  );

  assign pop = pop_in && root_valid;
  assign root_offset = root_head.timestamp[OFFSET_W-1:0] - BASE[OFFSET_W-1:0];
  assign floor_offset = root_floor[OFFSET_W-1:0] - BASE[OFFSET_W-1:0];
  assign root_lane = root_head.link[1:0];

  // Lane promises: held items stay put, and each lane is non-decreasing across singles and floors
  always_comb begin
    if (started) begin
      for (int lane = 0; lane < LINKS; lane++) begin
        if (stalled_q[lane]) begin
          assume (valid_in[lane]);
          assume (single_in[lane] == stalled_single_q[lane]);
          assume (offset_in[lane] == stalled_offset_q[lane]);
        end
        if (valid_in[lane] && last_valid_q[lane]) begin
          assume (offset_in[lane] >= last_offset_q[lane]);
        end
        if (valid_in[lane] && single_in[lane]) begin
          assume (sent_q[lane] != 5'd31);
        end
      end
    end
  end

  // Lane bookkeeping
  always_ff @(posedge clk_i) begin
    if (!started) begin
      sent_q <= '0;
      received_q <= '0;
      last_valid_q <= '0;
      stalled_q <= '0;
      out_last_valid_q <= 1'b0;
      promise_valid_q <= 1'b0;
      popped_q <= '0;
    end else begin
      for (int lane = 0; lane < LINKS; lane++) begin
        stalled_q[lane] <= valid_in[lane] && !lane_ready[lane];
        stalled_single_q[lane] <= single_in[lane];
        stalled_offset_q[lane] <= offset_in[lane];
        if (valid_in[lane] && lane_ready[lane]) begin
          last_valid_q[lane]  <= 1'b1;
          last_offset_q[lane] <= offset_in[lane];
          if (single_in[lane]) begin
            sent_q[lane] <= sent_q[lane] + 1'b1;
          end
        end
      end
      if (pop) begin
        received_q[root_lane] <= received_q[root_lane] + 1'b1;
        out_last_valid_q <= 1'b1;
        out_last_offset_q <= root_offset;
        out_last_link_q <= root_head.link;
        popped_q <= popped_q + 1'b1;
      end
      if (!root_valid && root_floor_valid) begin
        promise_valid_q <= 1'b1;
        promise_q <= floor_offset;
      end
    end
  end

  // Order by key, conservation by tag, floors as promises
  always_comb begin
    if (started && pop) begin
      assert (root_head.link < LINK_W'(LINKS));
      assert (root_head.crystal == CRYSTAL_W'(received_q[root_lane]));
      assert (received_q[root_lane] < sent_q[root_lane]);
      if (out_last_valid_q) begin
        assert (root_offset >= out_last_offset_q);
        if (root_offset == out_last_offset_q) begin
          assert (root_head.link >= out_last_link_q);
        end
      end
      if (promise_valid_q) begin
        assert (root_offset >= promise_q);
      end
    end
    if (started && !root_valid && root_floor_valid && promise_valid_q) begin
      assert (floor_offset >= promise_q);
    end
  end

  // Reachability
  always_comb begin
    if (started) begin
      cover (popped_q == 6'd6);
    end
  end

endmodule
