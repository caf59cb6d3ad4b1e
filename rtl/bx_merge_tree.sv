// Tournament tree of merge nodes

module bx_merge_tree #(
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT,
    localparam int unsigned LINKS = CFG.links
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                    [LINKS-1:0] lane_enable_i,
    input  bx_pkg::bx_time_t                    limit_i,
    input  logic                                limit_valid_i,
    input  logic                    [LINKS-1:0] lane_valid_i,
    output logic                    [LINKS-1:0] lane_ready_o,
    input  bx_pkg::bx_single_item_t [LINKS-1:0] lane_item_i,
    output logic                                out_valid_o,
    output bx_pkg::bx_single_t                  out_head_o,
    output bx_pkg::bx_time_t                    out_floor_o,
    output logic                                out_floor_valid_o,
    output logic                                out_floor_raised_o,
    output logic                                out_infinite_o,
    input  logic                                out_pop_i
);

  import bx_pkg::*;

  // Number the nodes as a heap, so node n feeds from 2n and 2n+1 and the leaves start at LEAVES
  localparam int unsigned LEVELS = (LINKS > 1) ? $clog2(LINKS) : 1;
  localparam int unsigned LEAVES = 2 ** LEVELS;
  localparam int unsigned PORTS = 2 * LEAVES;

  logic       [PORTS-1:1] port_valid;
  bx_single_t [PORTS-1:1] port_head;
  bx_time_t   [PORTS-1:1] port_floor;
  logic       [PORTS-1:1] port_floor_valid;
  logic       [PORTS-1:1] port_floor_raised;
  logic       [PORTS-1:1] port_infinite;
  logic       [PORTS-1:1] port_pop;

  // Lane leaves, padded with empty infinite leaves
  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < LINKS) begin : g_lane
      bx_merge_lane #(
          .CFG(CFG)
      ) u_lane (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .enable_i(lane_enable_i[leaf]),
          .limit_i(limit_i),
          .limit_valid_i(limit_valid_i),
          .in_valid_i(lane_valid_i[leaf]),
          .in_ready_o(lane_ready_o[leaf]),
          .in_item_i(lane_item_i[leaf]),
          .out_valid_o(port_valid[LEAVES+leaf]),
          .out_head_o(port_head[LEAVES+leaf]),
          .out_floor_o(port_floor[LEAVES+leaf]),
          .out_floor_valid_o(port_floor_valid[LEAVES+leaf]),
          .out_floor_raised_o(port_floor_raised[LEAVES+leaf]),
          .out_infinite_o(port_infinite[LEAVES+leaf]),
          .out_pop_i(port_pop[LEAVES+leaf])
      );
    end else begin : g_pad
      assign port_valid[LEAVES+leaf] = 1'b0;
      assign port_head[LEAVES+leaf] = '0;
      assign port_floor[LEAVES+leaf] = '0;
      assign port_floor_valid[LEAVES+leaf] = 1'b0;
      assign port_floor_raised[LEAVES+leaf] = 1'b0;
      assign port_infinite[LEAVES+leaf] = 1'b1;
    end
  end

  // Merge nodes
  for (genvar node = 1; node < LEAVES; node++) begin : g_node
    bx_merge_node #(
        .CFG(CFG)
    ) u_node (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .left_valid_i(port_valid[2*node]),
        .left_head_i(port_head[2*node]),
        .left_floor_i(port_floor[2*node]),
        .left_floor_valid_i(port_floor_valid[2*node]),
        .left_floor_raised_i(port_floor_raised[2*node]),
        .left_infinite_i(port_infinite[2*node]),
        .left_pop_o(port_pop[2*node]),
        .right_valid_i(port_valid[2*node+1]),
        .right_head_i(port_head[2*node+1]),
        .right_floor_i(port_floor[2*node+1]),
        .right_floor_valid_i(port_floor_valid[2*node+1]),
        .right_floor_raised_i(port_floor_raised[2*node+1]),
        .right_infinite_i(port_infinite[2*node+1]),
        .right_pop_o(port_pop[2*node+1]),
        .out_valid_o(port_valid[node]),
        .out_head_o(port_head[node]),
        .out_floor_o(port_floor[node]),
        .out_floor_valid_o(port_floor_valid[node]),
        .out_floor_raised_o(port_floor_raised[node]),
        .out_infinite_o(port_infinite[node]),
        .out_pop_i(port_pop[node])
    );
  end

  // Root
  assign port_pop[1] = out_pop_i;
  assign out_valid_o = port_valid[1];
  assign out_head_o = port_head[1];
  assign out_floor_o = port_floor[1];
  assign out_floor_valid_o = port_floor_valid[1];
  assign out_floor_raised_o = port_floor_raised[1];
  assign out_infinite_o = port_infinite[1];

`ifndef SYNTHESIS
  // Singles held in the lane and node buffers
  logic [PORTS-1:1][1:0] check_count;
  logic [PORTS-1:1] check_entered;
  logic [PORTS-1:1] check_flushed;
  logic [15:0] check_inside_q;
  logic [15:0] check_held;
  logic [15:0] check_change;

  for (genvar node = 1; node < LEAVES; node++) begin : g_node_check
    assign check_count[node]   = g_node[node].u_node.count_q;
    assign check_entered[node] = 1'b0;
    assign check_flushed[node] = 1'b0;
  end
  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf_check
    if (leaf < LINKS) begin : g_lane
      assign check_count[LEAVES+leaf]   = g_leaf[leaf].g_lane.u_lane.count_q;
      assign check_entered[LEAVES+leaf] = g_leaf[leaf].g_lane.u_lane.push;
      assign check_flushed[LEAVES+leaf] = !lane_enable_i[leaf];
    end else begin : g_pad
      assign check_count[LEAVES+leaf]   = '0;
      assign check_entered[LEAVES+leaf] = 1'b0;
      assign check_flushed[LEAVES+leaf] = 1'b0;
    end
  end

  always_comb begin
    check_held   = '0;
    check_change = '0;
    for (int unsigned port = 1; port < PORTS; port++) begin
      check_held += 16'(check_count[port]);
      check_change += 16'(check_entered[port]);
      if (check_flushed[port]) begin
        check_change -= 16'(check_count[port]);
      end
    end
    check_change -= 16'(out_pop_i);
  end

  // Newest floor of an enabled lane
  // Every stored time that an order check compares with is dropped once this time has passed it by 2^46 LSB or more.
  // A lane can send heartbeats alone for longer than 2^47 LSB, after which its next single would read as earlier
  // than the time it left behind. Raised floors count as well, because the gate can pass many of them between two
  // items that a lane takes.
  logic     [LINKS-1:0] check_taken;
  bx_time_t [LINKS-1:0] check_taken_time;
  bx_time_t             check_newest_q;
  logic                 check_newest_valid_q;
  bx_time_t             check_newest;
  logic                 check_newest_valid;

  function automatic logic check_aged(bx_time_t stored, bx_time_t newest);
    bx_time_t age;
    age = newest - stored;
    return age[TIME_W-1] || age[TIME_W-2];
  endfunction

  for (genvar lane = 0; lane < LINKS; lane++) begin : g_taken_check
    assign check_taken[lane] = g_leaf[lane].g_lane.u_lane.move || g_leaf[lane].g_lane.u_lane.raise;
    assign check_taken_time[lane] = g_leaf[lane].g_lane.u_lane.move ? lane_item_i[lane].single.timestamp : limit_i;
  end

  always_comb begin
    check_newest = check_newest_q;
    check_newest_valid = check_newest_valid_q;
    for (int unsigned lane = 0; lane < LINKS; lane++) begin
      if (check_taken[lane] && (!check_newest_valid || time_before(check_newest, check_taken_time[lane]))) begin
        check_newest = check_taken_time[lane];
        check_newest_valid = 1'b1;
      end
    end
  end

  // Start again once no lane is enabled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_newest_q <= '0;
      check_newest_valid_q <= 1'b0;
    end else begin
      check_newest_q <= check_newest;
      check_newest_valid_q <= check_newest_valid && (lane_enable_i != '0);
    end
  end

  // Last single out of the root
  bx_time_t             check_last_q;
  bx_link_t             check_last_link_q;
  logic                 check_last_valid_q;
  logic                 check_tie;
  bx_time_t             check_step;
  logic     [LINKS-1:0] check_enable_q;
  logic                 check_settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_inside_q <= '0;
      check_last_q <= '0;
      check_last_link_q <= '0;
      check_last_valid_q <= 1'b0;
      check_enable_q <= '0;
      check_settled_q <= 1'b1;
    end else begin
      check_inside_q <= check_inside_q + check_change;
      check_enable_q <= lane_enable_i;
      // Singles taken under other lane enables may still be inside, so wait for an empty tree
      if (lane_enable_i != check_enable_q) begin
        check_settled_q <= 1'b0;
      end else if (check_held == '0) begin
        check_settled_q <= 1'b1;
      end
      // Compare only singles popped since the tree settled, because singles taken under the earlier enables can
      // leave after a lane's new singles of a smaller key
      if (lane_enable_i != check_enable_q) begin
        check_last_valid_q <= 1'b0;
      end else if (out_pop_i && check_settled_q) begin
        check_last_q <= out_head_o.timestamp;
        check_last_link_q <= out_head_o.link;
        check_last_valid_q <= !check_aged(out_head_o.timestamp, check_newest);
      end else if (check_aged(check_last_q, check_newest)) begin
        check_last_valid_q <= 1'b0;
      end
    end
  end

  assign check_tie  = (out_head_o.timestamp == check_last_q);
  assign check_step = out_head_o.timestamp - check_last_q;

  PopOnlyValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_pop_i |-> out_valid_o);
  // Key order holds with link fields equal to lane indices, as link receive sets them
  KeyOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_pop_i && check_last_valid_q |->
      !check_step[TIME_W-1] &&
      (!check_tie || (out_head_o.link >= check_last_link_q)));
  SinglesConserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_held == check_inside_q);

  // Singles of each lane inside the nodes, and those of them taken before the lane's last enable
  logic     [LINKS-1:0][5:0] check_lane_inside_q;
  logic     [LINKS-1:0][5:0] check_lane_inside_next;
  logic     [LINKS-1:0][5:0] check_lane_old_q;
  bx_time_t [LINKS-1:0]      check_lane_last_q;
  logic     [LINKS-1:0]      check_lane_last_valid_q;
  logic     [LINKS-1:0]      check_lane_leaves;
  logic     [LINKS-1:0]      check_lane_aged;

  for (genvar lane = 0; lane < LINKS; lane++) begin : g_lane_order_check
    assign check_lane_leaves[lane] = out_pop_i && (out_head_o.link == LINK_W'(lane));
    assign check_lane_inside_next[lane] = check_lane_inside_q[lane] + 6'(port_pop[LEAVES+lane]) -
        6'(check_lane_leaves[lane]);
    assign check_lane_aged[lane] = check_lane_last_valid_q[lane] && check_aged(check_lane_last_q[lane], check_newest);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        check_lane_inside_q[lane] <= '0;
        check_lane_old_q[lane] <= '0;
        check_lane_last_q[lane] <= '0;
        check_lane_last_valid_q[lane] <= 1'b0;
      end else begin
        check_lane_inside_q[lane] <= check_lane_inside_next[lane];

        // Count the old singles out before checking the new ones
        if (!lane_enable_i[lane]) begin
          check_lane_old_q[lane] <= check_lane_inside_next[lane];
          check_lane_last_valid_q[lane] <= 1'b0;
        end else if (check_lane_leaves[lane] && (check_lane_old_q[lane] != '0)) begin
          check_lane_old_q[lane] <= check_lane_old_q[lane] - 1'b1;
        end else if (check_lane_leaves[lane]) begin
          check_lane_last_q[lane] <= out_head_o.timestamp;
          check_lane_last_valid_q[lane] <= !check_aged(out_head_o.timestamp, check_newest);
        end else if (check_lane_aged[lane]) begin
          check_lane_last_valid_q[lane] <= 1'b0;
        end
      end
    end

    // A lane's singles leave in order within each period the lane is enabled
    LaneLeavesInOrder :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        check_lane_leaves[lane] && lane_enable_i[lane] && (check_lane_old_q[lane] == '0) &&
        check_lane_last_valid_q[lane] |->
        !time_before(
        out_head_o.timestamp, check_lane_last_q[lane]
    ));
  end

  CoverLaneTimeAged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(check_lane_aged & lane_enable_i));

  // Node order once the tree has settled
  // A node floor can step back, and a node can take a smaller key than it took before, while singles taken under
  // the earlier lane enables are still inside, so these checks wait for the tree to settle as well.
  for (genvar node = 1; node < LEAVES; node++) begin : g_node_order_check
    logic     check_push;
    bx_time_t check_push_time;
    bx_time_t check_floor;
    logic     check_floor_valid;
    bx_time_t check_push_last_q;
    logic     check_push_last_valid_q;
    bx_time_t check_floor_before_q;
    logic     check_floor_valid_before_q;

    assign check_push = g_node[node].u_node.push;
    assign check_push_time = g_node[node].u_node.push_head.timestamp;
    assign check_floor = g_node[node].u_node.floor_q;
    assign check_floor_valid = g_node[node].u_node.floor_valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        check_push_last_q <= '0;
        check_push_last_valid_q <= 1'b0;
        check_floor_before_q <= '0;
        check_floor_valid_before_q <= 1'b0;
      end else begin
        check_floor_before_q <= check_floor;
        check_floor_valid_before_q <= check_floor_valid;
        if (lane_enable_i != check_enable_q) begin
          check_push_last_valid_q <= 1'b0;
        end else if (check_push && check_settled_q) begin
          check_push_last_q <= check_push_time;
          check_push_last_valid_q <= !check_aged(check_push_time, check_newest);
        end else if (check_aged(check_push_last_q, check_newest)) begin
          check_push_last_valid_q <= 1'b0;
        end
      end
    end

    PushOrdered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) check_push && check_push_last_valid_q |-> !time_before(
        check_push_time, check_push_last_q
    ));
    PushAboveFloor :
    assert property (@(posedge clk_i) disable iff (!rst_ni) check_push && check_floor_valid && check_settled_q |->
        !time_before(
        check_push_time, check_floor
    ));
    EntriesOrdered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (g_node[node].u_node.count_q == 2'd2) && check_settled_q |->
        !time_before(
        g_node[node].u_node.entry_q[1].timestamp, g_node[node].u_node.entry_q[0].timestamp
    ));
    FloorMonotonic :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        check_floor_valid && check_floor_valid_before_q && check_settled_q |->
        !time_before(
        check_floor, check_floor_before_q
    ));
  end

  // Every enabled lane has promised nothing before the single leaving the root, in key order
  for (genvar lane = 0; lane < LINKS; lane++) begin : g_floor_check
    PopWithinLaneFloor :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_pop_i && lane_enable_i[lane] && check_settled_q && (lane_enable_i == check_enable_q) |->
        port_floor_valid[LEAVES+lane] &&
        !time_before(
        port_floor[LEAVES+lane], out_head_o.timestamp
    ) && !((port_floor[LEAVES+lane] == out_head_o.timestamp) && (LINK_W'(lane) < out_head_o.link)));
  end
`endif

endmodule
