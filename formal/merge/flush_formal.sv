// Merge lane flush harness at four links

module flush_formal #(
    parameter int unsigned WINDOW = 2
) (
    input logic                   clk_i,
    input logic             [3:0] enable_in,
    input logic             [3:0] valid_in,
    input logic             [3:0] single_in,
    input bx_pkg::bx_time_t [3:0] time_in,
    input logic             [3:0] mark_a_in,
    input logic             [3:0] mark_b_in,
    input logic                   arm_in,
    input bx_pkg::bx_time_t       start_in,
    input bx_pkg::bx_time_t       stop_in,
    input bx_pkg::bx_era_t        start_era_in,
    input bx_pkg::bx_time_t       timebase_in,
    input logic                   out_ready_in
);

  import bx_pkg::*;

  `define MERGE_HARNESS_LANES
  `define MERGE_HARNESS_FLUSH
  `define MERGE_HARNESS_LABEL(name) Flush``name
  `include "merge_harness.svh"

  logic                        out_valid;
  bx_single_item_t             out_item;
  logic                        frame_close_event;
  logic                        tree_empty;

  logic            [LINKS-1:0] enable_q;
  logic            [LINKS-1:0] sent_valid_q;
  bx_time_t        [LINKS-1:0] sent_time_q;
  bx_time_t                    reference_q;
  logic                        busy_q;
  logic                        settled_q;
  logic                        steady;
  logic                        last_pop_valid_q;
  bx_time_t                    last_pop_time_q;
  bx_link_t                    last_pop_link_q;
  logic                        order_valid_q;

  bx_merge #(
      .CFG(CFG)
  ) u_merge (
      .clk_i(clk_i),
      .rst_ni(started),
      .lane_valid_i(valid_in),
      .lane_ready_o(lane_ready),
      .lane_item_i(lane_item),
      .lane_enable_i(enable_in),
      .frame_ctl_i('{frame_start: start_in, frame_stop: stop_in, start_era: start_era_in, default: '0}),
      .arm_i(arm_in),
      .timebase_i(timebase_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_in),
      .out_item_o(out_item),
      .frame_open_o(),
      .frame_close_event_o(frame_close_event),
      .counters_o(),
      .counter_clear_i(1'b0)
  );

  // Singles leaving each lane head for its node, and leaving the root
  for (genvar lane = 0; lane < LINKS; lane++) begin : g_lane_leave
    assign lane_leave[lane] = u_merge.u_tree.port_pop[LINKS+lane];
    assign lane_head[lane]  = u_merge.u_tree.port_head[LINKS+lane];
  end
  assign root_pop  = u_merge.root_pop;
  assign root_head = u_merge.root_head;

  // No single held in a lane head or node buffer
  logic [2*LINKS-1:1] buffer_empty;
  for (genvar lane = 0; lane < LINKS; lane++) begin : g_lane_empty
    assign buffer_empty[LINKS+lane] = (u_merge.u_tree.g_leaf[lane].g_lane.u_lane.count_q == 2'd0);
  end
  for (genvar node = 1; node < LINKS; node++) begin : g_node_empty
    assign buffer_empty[node] = (u_merge.u_tree.g_node[node].u_node.count_q == 2'd0);
  end
  assign tree_empty = &buffer_empty;

  assign steady = settled_q && (enable_in == enable_q);

  // Lane promises per enabled period, the live-time window and the frame protocol
  always_comb begin
    if (started) begin
      assume (!(arm_in && busy_q));
      for (int lane = 0; lane < LINKS; lane++) begin
        if (lane_accept[lane]) begin
          assume (bx_time_t'(time_in[lane] - reference_q) < bx_time_t'(WINDOW));
          if (sent_valid_q[lane] && enable_in[lane]) begin
            assume (!time_before(time_in[lane], sent_time_q[lane]));
          end
        end
      end
    end
  end

  // Harness bookkeeping
  always_ff @(posedge clk_i) begin
    enable_q <= enable_in;
    if (!started) begin
      sent_valid_q <= '0;
      busy_q <= 1'b0;
      settled_q <= 1'b1;
      order_valid_q <= 1'b0;
      last_pop_valid_q <= 1'b0;
      reference_q <= '1;
    end else begin
      // Restart each lane promise at a disable
      for (int lane = 0; lane < LINKS; lane++) begin
        if (!enable_in[lane]) begin
          sent_valid_q[lane] <= 1'b0;
        end else if (lane_accept[lane]) begin
          sent_valid_q[lane] <= 1'b1;
          sent_time_q[lane]  <= time_in[lane];
        end
      end

      // Settle once the tree has emptied under unchanged enables
      if (enable_in != enable_q) begin
        settled_q <= 1'b0;
      end else if (tree_empty) begin
        settled_q <= 1'b1;
      end

      // Move the window with the root, and compare only singles popped since the tree settled
      if (root_pop) begin
        reference_q <= root_head.timestamp;
        last_pop_valid_q <= 1'b1;
        last_pop_time_q <= root_head.timestamp;
        last_pop_link_q <= root_head.link;
      end
      order_valid_q <= steady && (order_valid_q || root_pop);
      if (arm_in) begin
        busy_q <= 1'b1;
      end else if (frame_close_event) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Key order and lane promises once the tree has emptied under the present enables
  always_comb begin
    if (started) begin
      if (root_pop && steady && order_valid_q) begin
        FlushKeyOrder :
        assert (!time_before(
            root_head.timestamp, last_pop_time_q
        ) && !((root_head.timestamp == last_pop_time_q) && (root_head.link < last_pop_link_q)));
      end
      if (root_pop && steady) begin
        for (int lane = 0; lane < LINKS; lane++) begin
          if (enable_in[lane]) begin
            assert (sent_valid_q[lane] && !time_before(sent_time_q[lane], root_head.timestamp) && !(
                    (sent_time_q[lane] == root_head.timestamp) && (LINK_W'(lane) < root_head.link)));
          end
        end
      end
    end
  end

  // Node order once the tree has settled, as bx_merge_tree checks it in simulation
  logic     [LINKS-1:1] node_step_back;
  logic     [LINKS-1:0] taken;
  bx_time_t [LINKS-1:0] taken_time;
  bx_time_t             newest_q;
  logic                 newest_valid_q;
  bx_time_t             newest;
  logic                 newest_valid;

  // Drop a stored push time once the newest lane time has passed it by a quarter of the range
  function automatic logic aged(bx_time_t stored, bx_time_t latest);
    bx_time_t age;
    age = latest - stored;
    return age[TIME_W-1] || age[TIME_W-2];
  endfunction

  // Track the newest floor of an enabled lane, raised floors included
  for (genvar lane = 0; lane < LINKS; lane++) begin : g_taken
    assign taken[lane] = u_merge.u_tree.g_leaf[lane].g_lane.u_lane.move ||
        u_merge.u_tree.g_leaf[lane].g_lane.u_lane.raise;
    assign taken_time[lane] = u_merge.u_tree.g_leaf[lane].g_lane.u_lane.move ?
        u_merge.u_tree.lane_item_i[lane].single.timestamp : u_merge.u_tree.limit_i;
  end

  always_comb begin
    newest = newest_q;
    newest_valid = newest_valid_q;
    for (int lane = 0; lane < LINKS; lane++) begin
      if (taken[lane] && (!newest_valid || time_before(newest, taken_time[lane]))) begin
        newest = taken_time[lane];
        newest_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!started) begin
      newest_valid_q <= 1'b0;
    end else begin
      newest_q <= newest;
      newest_valid_q <= newest_valid && (enable_in != '0);
    end
  end

  for (genvar node = 1; node < LINKS; node++) begin : g_node_order
    logic       push;
    bx_time_t   push_time;
    logic       floor_valid;
    bx_time_t   floor;
    logic [1:0] count;
    bx_time_t   first_time;
    bx_time_t   second_time;
    logic       floor_valid_q;
    bx_time_t   floor_q;
    logic       push_last_valid_q;
    bx_time_t   push_last_q;

    assign push = u_merge.u_tree.g_node[node].u_node.push;
    assign push_time = u_merge.u_tree.g_node[node].u_node.push_head.timestamp;
    assign floor_valid = u_merge.u_tree.g_node[node].u_node.floor_valid_q;
    assign floor = u_merge.u_tree.g_node[node].u_node.floor_q;
    assign count = u_merge.u_tree.g_node[node].u_node.count_q;
    assign first_time = u_merge.u_tree.g_node[node].u_node.entry_q[0].timestamp;
    assign second_time = u_merge.u_tree.g_node[node].u_node.entry_q[1].timestamp;

    // Keep the floor of the cycle before, and the last push since the tree settled
    always_ff @(posedge clk_i) begin
      if (!started) begin
        floor_valid_q <= 1'b0;
        push_last_valid_q <= 1'b0;
      end else begin
        floor_valid_q <= floor_valid;
        floor_q <= floor;
        if (enable_in != enable_q) begin
          push_last_valid_q <= 1'b0;
        end else if (push && settled_q) begin
          push_last_valid_q <= !aged(push_time, newest);
          push_last_q <= push_time;
        end else if (aged(push_last_q, newest)) begin
          push_last_valid_q <= 1'b0;
        end
      end
    end

    always_comb begin
      if (started) begin
        if (settled_q && floor_valid && floor_valid_q) begin
          FlushNodeFloorMonotonic : assert (!time_before(floor, floor_q));
        end
        if (settled_q && (count == 2'd2)) begin
          FlushNodeEntriesOrdered : assert (!time_before(second_time, first_time));
        end
        if (push && push_last_valid_q) begin
          FlushNodePushOrdered : assert (!time_before(push_time, push_last_q));
        end
        if (push && settled_q && floor_valid) begin
          FlushNodePushAboveFloor : assert (!time_before(push_time, floor));
        end
      end
    end

    assign node_step_back[node] = floor_valid && floor_valid_q && time_before(floor, floor_q);
  end

  // Reachability
  always_comb begin
    if (started) begin
      cover (|(u_merge.hold_input & valid_in));
      cover (!settled_q && |node_step_back);
      cover (pop_b && steady && order_valid_q && a_discarded_q && (a_link_q == b_link_q));
    end
  end

endmodule
