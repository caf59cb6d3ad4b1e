// Merge tree conservation harness with lane enables changing

module flush_tree_formal (
    input logic                   clk_i,
    input logic             [3:0] enable_in,
    input logic             [3:0] valid_in,
    input logic             [3:0] single_in,
    input bx_pkg::bx_time_t [3:0] time_in,
    input logic             [3:0] mark_a_in,
    input logic             [3:0] mark_b_in,
    input logic                   pop_in,
    input bx_pkg::bx_time_t       limit_in,
    input logic                   limit_valid_in
);

  import bx_pkg::*;

  `define MERGE_HARNESS_LANES
  `define MERGE_HARNESS_FLUSH
  `define MERGE_HARNESS_LABEL(name) Tree``name
  `include "merge_harness.svh"

  localparam int unsigned NODES = LINKS - 1;

  logic                        root_valid;
  logic       [LINKS-1:0][1:0] lane_count;
  bx_single_t [LINKS-1:0][1:0] lane_entry;
  logic       [  NODES:1][1:0] node_count;
  bx_single_t [  NODES:1][1:0] node_entry;
  logic       [       4:0]     inside_q;
  logic       [       4:0]     inside_next;

  bx_merge_tree #(
      .CFG(CFG)
  ) u_tree (
      .clk_i(clk_i),
      .rst_ni(started),
      .lane_enable_i(enable_in),
      .limit_i(limit_in),
      .limit_valid_i(limit_valid_in),
      .lane_valid_i(valid_in),
      .lane_ready_o(lane_ready),
      .lane_item_i(lane_item),
      .out_valid_o(root_valid),
      .out_head_o(root_head),
      .out_floor_o(),
      .out_floor_valid_o(),
      .out_floor_raised_o(),
      .out_infinite_o(),
      .out_pop_i(root_pop)
  );

  assign root_pop = pop_in && root_valid;

  // Buffer state of the lane heads and nodes
  for (genvar lane = 0; lane < LINKS; lane++) begin : g_lane_state
    assign lane_count[lane] = u_tree.g_leaf[lane].g_lane.u_lane.count_q;
    assign lane_entry[lane] = u_tree.g_leaf[lane].g_lane.u_lane.entry_q;
    assign lane_leave[lane] = u_tree.port_pop[LINKS+lane];
    assign lane_head[lane]  = u_tree.port_head[LINKS+lane];
  end
  for (genvar node = 1; node <= NODES; node++) begin : g_node_state
    assign node_count[node] = u_tree.g_node[node].u_node.count_q;
    assign node_entry[node] = u_tree.g_node[node].u_node.entry_q;
  end

  // Singles held after this cycle, less those a disable discards from the lane heads
  always_comb begin
    inside_next = inside_q - 5'(root_pop);
    for (int lane = 0; lane < LINKS; lane++) begin
      inside_next += 5'(lane_accept[lane] && single_in[lane] && enable_in[lane]);
      if (!enable_in[lane]) begin
        inside_next -= 5'(lane_count[lane]);
      end
    end
  end

  // Harness bookkeeping
  always_ff @(posedge clk_i) begin
    if (!started) begin
      inside_q <= '0;
    end else begin
      inside_q <= inside_next;
    end
  end

  // Helper invariants for k-induction
  // Buffer position of a tracked single, smaller nearer the root
  function automatic int rank_of(bx_crystal_t mark);
    int rank;
    rank = 0;
    for (int node = 1; node <= NODES; node++) begin
      for (int slot = 0; slot < 2; slot++) begin
        if ((slot < node_count[node]) && (node_entry[node][slot].crystal == mark)) begin
          rank = ((node == 1) ? 0 : 2) + slot;
        end
      end
    end
    for (int lane = 0; lane < LINKS; lane++) begin
      for (int slot = 0; slot < 2; slot++) begin
        if ((slot < lane_count[lane]) && (lane_entry[lane][slot].crystal == mark)) begin
          rank = 4 + slot;
        end
      end
    end
    return rank;
  endfunction

  logic [4:0] held;
  logic [2:0] lane_a;
  logic [2:0] lane_b;
  logic [2:0] node_a;
  logic [2:0] node_b;

  // Count the singles held, and the tracked ones in lane heads and in nodes
  always_comb begin
    held   = '0;
    lane_a = '0;
    lane_b = '0;
    node_a = '0;
    node_b = '0;
    for (int lane = 0; lane < LINKS; lane++) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (slot < lane_count[lane]) begin
          held += 5'd1;
          lane_a += 3'(lane_entry[lane][slot].crystal == MARK_A);
          lane_b += 3'(lane_entry[lane][slot].crystal == MARK_B);
        end
      end
    end
    for (int node = 1; node <= NODES; node++) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (slot < node_count[node]) begin
          held += 5'd1;
          node_a += 3'(node_entry[node][slot].crystal == MARK_A);
          node_b += 3'(node_entry[node][slot].crystal == MARK_B);
        end
      end
    end
  end

  always_comb begin
    if (started) begin
      TreeSinglesConserved : assert (held == inside_q);

      // Each tracked single is held once, in its lane head until it leaves and in a node until it is popped
      assert (lane_a == 3'(a_entered_q && !a_left_q && !a_discarded_q));
      assert (node_a == 3'(a_left_q && !a_popped_q));
      assert (lane_b == 3'(b_entered_q && !b_left_q && !b_discarded_q));
      assert (node_b == 3'(b_left_q && !b_popped_q));
      assert (!a_left_q || (a_entered_q && !a_discarded_q));
      assert (!b_left_q || (b_entered_q && !b_discarded_q));
      assert (!a_popped_q || a_left_q);
      assert (!b_popped_q || b_left_q);
      assert (!a_entered_q || b_entered_q || a_first_q);

      for (int lane = 0; lane < LINKS; lane++) begin
        assert (lane_count[lane] != 2'd3);
        for (int slot = 0; slot < 2; slot++) begin
          if (slot < lane_count[lane]) begin
            assert (lane_entry[lane][slot].link == LINK_W'(lane));
            assert (lane_entry[lane][slot].crystal != (MARK_A | MARK_B));
            if (lane_entry[lane][slot].crystal == MARK_A) begin
              assert ((lane_entry[lane][slot].timestamp == a_time_q) && (a_link_q == LINK_W'(lane)));
            end
            if (lane_entry[lane][slot].crystal == MARK_B) begin
              assert ((lane_entry[lane][slot].timestamp == b_time_q) && (b_link_q == LINK_W'(lane)));
            end
          end
        end
      end
      for (int node = 1; node <= NODES; node++) begin
        assert (node_count[node] != 2'd3);
        for (int slot = 0; slot < 2; slot++) begin
          if (slot < node_count[node]) begin
            assert (below(node, int'(node_entry[node][slot].link)));
            assert (node_entry[node][slot].crystal != (MARK_A | MARK_B));
            if (node_entry[node][slot].crystal == MARK_A) begin
              assert ((node_entry[node][slot].timestamp == a_time_q) && (node_entry[node][slot].link == a_link_q));
            end
            if (node_entry[node][slot].crystal == MARK_B) begin
              assert ((node_entry[node][slot].timestamp == b_time_q) && (node_entry[node][slot].link == b_link_q));
            end
          end
        end
      end

      // A tracked pair of one lane sits in arrival order, the earlier one nearer the root
      if (a_inside && b_inside && (a_link_q == b_link_q)) begin
        assert (a_first_q ? (rank_of(MARK_A) < rank_of(MARK_B)) : (rank_of(MARK_B) < rank_of(MARK_A)));
      end
    end
  end

  // Reachability
  always_comb begin
    if (started) begin
      cover (pop_a && b_inside && (a_link_q == b_link_q));
    end
  end

endmodule
