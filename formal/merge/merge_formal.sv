// Merge proof harness at four links

module merge_formal #(
    parameter int unsigned FIFO_DEPTH = 2,
    parameter int unsigned WINDOW = 4,
    parameter bit WITH_GATE = 1,
    parameter bit ORDER_CHECKS = 1,
    parameter bit HELPERS = 0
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
    input bx_pkg::bx_era_t        timebase_era_in,
    input logic                   out_ready_in,
    input logic                   pop_in
);

  import bx_pkg::*;

  `define MERGE_HARNESS_LANES
  `include "merge_harness.svh"

  logic            [LINKS-1:0] head_valid;
  logic            [LINKS-1:0] head_ready;
  bx_single_item_t [LINKS-1:0] head_item;

  logic                        root_valid;
  bx_time_t                    root_floor;
  logic                        root_floor_valid;
  logic                        root_floor_raised;
  logic                        root_infinite;

  logic                        out_valid;
  bx_single_item_t             out_item;
  logic                        out_take;
  logic                        frame_open;
  logic                        frame_close_event;
  bx_counter_t     [      3:0] counters;

  logic            [LINKS-1:0] enable_q;
  logic            [LINKS-1:0] sent_valid_q;
  bx_time_t        [LINKS-1:0] sent_time_q;
  bx_time_t                    reference_q;
  logic                        busy_q;

  logic                        last_pop_valid_q;
  bx_time_t                    last_pop_time_q;
  bx_link_t                    last_pop_link_q;
  logic                        last_out_valid_q;
  bx_time_t                    last_out_time_q;
  logic                        last_out_single_q;
  bx_link_t                    last_out_link_q;

  logic                        a_emitted_q;
  logic                        b_emitted_q;

  logic            [      4:0] inside_q;
  logic            [      1:0] age_q;
  logic            [      2:0] lane_push_count;
  logic                        out_a;
  logic                        out_b;
  logic                        a_before_b;
  logic                        b_before_a;
  logic                        gate_single_done;
  logic                        gate_emit_single;
  logic            [      2:0] gate_dropped;
  logic                        gate_merged;
  logic                        gate_emit;

  // Lanes, tree and gate wired as in bx_merge, with shallower lane FIFOs
  for (genvar lane = 0; lane < LINKS; lane++) begin : g_lane
    if (FIFO_DEPTH > 0) begin : g_fifo
      bx_fifo_ram #(
          .item_t(bx_single_item_t),
          .DEPTH(FIFO_DEPTH),
          .PREFER_MACRO(1'b1)
      ) u_fifo (
          .clk_i(clk_i),
          .rst_ni(started),
          .in_valid_i(valid_in[lane]),
          .in_ready_o(lane_ready[lane]),
          .in_item_i(lane_item[lane]),
          .out_valid_o(head_valid[lane]),
          .out_ready_i(head_ready[lane]),
          .out_item_o(head_item[lane]),
          .count_o()
      );
    end else begin : g_direct
      assign head_valid[lane] = valid_in[lane];
      assign lane_ready[lane] = head_ready[lane];
      assign head_item[lane]  = lane_item[lane];
    end
  end

  // Hold the lane limit at the far end of the window, so no lane waits on it here
  bx_merge_tree #(
      .CFG(CFG)
  ) u_tree (
      .clk_i(clk_i),
      .rst_ni(started),
      .lane_enable_i(enable_in),
      .limit_i(reference_q + bx_time_t'(WINDOW - 1)),
      .limit_valid_i(1'b1),
      .lane_valid_i(head_valid),
      .lane_ready_o(head_ready),
      .lane_item_i(head_item),
      .out_valid_o(root_valid),
      .out_head_o(root_head),
      .out_floor_o(root_floor),
      .out_floor_valid_o(root_floor_valid),
      .out_floor_raised_o(root_floor_raised),
      .out_infinite_o(root_infinite),
      .out_pop_i(root_pop)
  );

  if (WITH_GATE) begin : g_gate
    bx_frame_gate #(
        .CFG(CFG)
    ) u_gate (
        .clk_i(clk_i),
        .rst_ni(started),
        .in_valid_i(root_valid),
        .in_head_i(root_head),
        .in_floor_i(root_floor),
        .in_floor_valid_i(root_floor_valid),
        .in_floor_raised_i(root_floor_raised),
        .in_infinite_i(root_infinite && (enable_in == '0)),
        .in_pop_o(root_pop),
        .taken_o(),
        .taken_time_o(),
        .timebase_i(timebase_in),
        .timebase_era_i(timebase_era_in),
        .era_reload_i(enable_in == '0),
        .frame_ctl_i('{frame_start: start_in, frame_stop: stop_in, start_era: start_era_in, default: '0}),
        .arm_i(arm_in),
        .counter_clear_i(1'b0),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready_in),
        .out_item_o(out_item),
        .frame_open_o(frame_open),
        .frame_close_event_o(frame_close_event),
        .counters_o(counters)
    );

    // Gate decisions on the staged single
    assign gate_single_done = u_gate.stage_valid_q && u_gate.stage_single_q && u_gate.stage_done;
    assign gate_emit_single = u_gate.emit && (u_gate.emit_item.kind == ITEM_SINGLE);
    assign gate_dropped = u_gate.count_up[2:0];
    assign gate_merged = u_gate.count_up[3];
    assign gate_emit = u_gate.emit;
  end else begin : g_no_gate
    assign root_pop = pop_in && root_valid;
    assign out_valid = 1'b0;
    assign out_item = '0;
    assign frame_open = 1'b0;
    assign frame_close_event = 1'b0;
    assign counters = '0;
    assign gate_single_done = 1'b0;
    assign gate_emit_single = 1'b0;
    assign gate_dropped = '0;
    assign gate_merged = 1'b0;
    assign gate_emit = 1'b0;
  end

  assign out_take = out_valid && out_ready_in;

  // Singles entering the lanes, and tracked singles at the gate output
  always_comb begin
    lane_push_count = '0;
    for (int lane = 0; lane < LINKS; lane++) begin
      lane_push_count += 3'(lane_accept[lane] && single_in[lane] && enable_in[lane]);
    end
  end
  assign out_a = out_take && (out_item.kind == ITEM_SINGLE) && (out_item.single.crystal == MARK_A);
  assign out_b = out_take && (out_item.kind == ITEM_SINGLE) && (out_item.single.crystal == MARK_B);

  // Order the tracked pair by (time, link, arrival)
  assign a_before_b = time_before(
      a_time_q, b_time_q
  ) || ((a_time_q == b_time_q) && ((a_link_q < b_link_q) || ((a_link_q == b_link_q) && a_first_q)));
  assign b_before_a = time_before(
      b_time_q, a_time_q
  ) ||
      ((a_time_q == b_time_q) && ((b_link_q < a_link_q) || ((a_link_q == b_link_q) && !a_first_q)));

  // Lane promises, the live-time window, static enables and the frame protocol
  always_comb begin
    if (started) begin
      assume (enable_in == enable_q);
      assume (!(arm_in && busy_q));
      for (int lane = 0; lane < LINKS; lane++) begin
        if (!enable_in[lane]) begin
          assume (!valid_in[lane]);
        end
        if (valid_in[lane]) begin
          assume (bx_time_t'(time_in[lane] - reference_q) < bx_time_t'(WINDOW));
        end
        if (lane_accept[lane]) begin
          if (sent_valid_q[lane]) begin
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
      last_pop_valid_q <= 1'b0;
      last_out_valid_q <= 1'b0;
      a_emitted_q <= 1'b0;
      b_emitted_q <= 1'b0;
      reference_q <= '1;
      inside_q <= '0;
      age_q <= '0;
    end else begin
      if (age_q != 2'd3) begin
        age_q <= age_q + 1'b1;
      end
      inside_q <= inside_q + 5'(lane_push_count) - 5'(root_pop);
      // Record lane promises
      for (int lane = 0; lane < LINKS; lane++) begin
        if (lane_accept[lane]) begin
          sent_valid_q[lane] <= 1'b1;
          sent_time_q[lane]  <= time_in[lane];
        end
      end

      // Move the window with the root
      if (root_pop) begin
        reference_q <= root_head.timestamp;
        last_pop_valid_q <= 1'b1;
        last_pop_time_q <= root_head.timestamp;
        last_pop_link_q <= root_head.link;
      end
      a_emitted_q <= a_emitted_q || out_a;
      b_emitted_q <= b_emitted_q || out_b;

      // Track the frame and the last output within it
      if (arm_in) begin
        busy_q <= 1'b1;
      end else if (frame_close_event) begin
        busy_q <= 1'b0;
      end
      if (out_take && (out_item.kind == ITEM_OPEN)) begin
        last_out_valid_q <= 1'b0;
      end else if (out_take && (out_item.kind inside {ITEM_SINGLE, ITEM_MARKER})) begin
        last_out_valid_q  <= 1'b1;
        last_out_time_q   <= out_item.single.timestamp;
        last_out_single_q <= (out_item.kind == ITEM_SINGLE);
        last_out_link_q   <= out_item.single.link;
      end
    end
  end

  // Root order, floor promises and tracked singles
  always_comb begin
    if (ORDER_CHECKS && started && root_pop) begin
      if (last_pop_valid_q) begin
        RootKeyOrder :
        assert (!time_before(
            root_head.timestamp, last_pop_time_q
        ) && !((root_head.timestamp == last_pop_time_q) && (root_head.link < last_pop_link_q)));
      end
      for (int lane = 0; lane < LINKS; lane++) begin
        if (enable_q[lane]) begin
          assert (sent_valid_q[lane] && !time_before(sent_time_q[lane], root_head.timestamp) && !(
                  (sent_time_q[lane] == root_head.timestamp) && (LINK_W'(lane) < root_head.link)));
        end
      end
      RootMarkValid : assert (root_head.crystal != (MARK_A | MARK_B));
    end
    if (ORDER_CHECKS && started && pop_a) begin
      RootOnceA :
      assert (a_entered_q && !a_popped_q && (root_head.timestamp == a_time_q) &&
              (root_head.link == a_link_q));
      if (b_entered_q && !b_popped_q) begin
        RootPairOrderA : assert (!b_before_a);
      end
    end
    if (ORDER_CHECKS && started && pop_b) begin
      RootOnceB :
      assert (b_entered_q && !b_popped_q && (root_head.timestamp == b_time_q) &&
              (root_head.link == b_link_q));
      if (a_entered_q && !a_popped_q) begin
        RootPairOrderB : assert (!a_before_b);
      end
    end
    if (ORDER_CHECKS && started && !root_valid && root_floor_valid) begin
      if (last_pop_valid_q) begin
        FloorAfterPops : assert (!time_before(root_floor, last_pop_time_q));
      end
      for (int lane = 0; lane < LINKS; lane++) begin
        if (enable_q[lane]) begin
          assert (sent_valid_q[lane] && !time_before(sent_time_q[lane], root_floor));
        end
      end
    end
  end

  // Gate conservation and output order
  always_comb begin
    if (started) begin
      GateLeavesOnce :
      assert (gate_single_done ? ($countones(
          {gate_emit_single, gate_dropped}
      ) == 1) : !gate_emit_single && (gate_dropped == '0));
      GateCountsMerged : assert (gate_merged == gate_emit_single);
      GateNoOverwrite : assert (!gate_emit || !out_valid || out_ready_in);
    end
    if (ORDER_CHECKS && started) begin
      if (out_a) begin
        GateOnceA : assert (a_popped_q && !a_emitted_q);
      end
      if (out_b) begin
        GateOnceB : assert (b_popped_q && !b_emitted_q);
      end
      if (out_take && (out_item.kind inside {ITEM_SINGLE, ITEM_MARKER}) && last_out_valid_q) begin
        GateOrder :
        assert (!time_before(
            out_item.single.timestamp, last_out_time_q
        ) && !((out_item.kind == ITEM_SINGLE) && last_out_single_q &&
               (out_item.single.timestamp == last_out_time_q) &&
               (out_item.single.link < last_out_link_q)));
      end
      if (out_take && (out_item.kind == ITEM_MARKER)) begin
        for (int lane = 0; lane < LINKS; lane++) begin
          if (enable_q[lane]) begin
            assert (sent_valid_q[lane] &&
                    !time_before(sent_time_q[lane], out_item.single.timestamp));
          end
        end
      end
    end
  end

  // Helper invariants for k-induction on the lanes and tree alone
  // Every live time lies in the window from the last single popped, so times and keys are compared as distances from
  // it. A floor is a time alone, and a key joins time and link.
  if (HELPERS && ((FIFO_DEPTH == 0) || (FIFO_DEPTH == 2))) begin : g_invariants
    localparam int unsigned NODES = LINKS - 1;
    localparam int unsigned KEY_W = TIME_W + LINK_W;

    logic       [  LINKS-1:0][1:0] lane_count;
    bx_single_t [  LINKS-1:0][1:0] lane_entry;
    bx_time_t   [  LINKS-1:0]      lane_floor;
    logic       [  LINKS-1:0]      lane_floor_valid;
    logic       [  LINKS-1:0]      lane_enabled;
    logic       [  LINKS-1:0]      lane_raised;
    logic       [    NODES:1][1:0] node_count;
    bx_single_t [    NODES:1][1:0] node_entry;
    bx_time_t   [    NODES:1]      node_floor;
    logic       [    NODES:1]      node_floor_valid;
    logic       [    NODES:1]      node_infinite;
    logic       [    NODES:1]      node_raised;
    bx_time_t   [2*LINKS-1:2]      port_bound;

    for (genvar lane = 0; lane < LINKS; lane++) begin : g_lane_state
      assign lane_count[lane] = u_tree.g_leaf[lane].g_lane.u_lane.count_q;
      assign lane_entry[lane] = u_tree.g_leaf[lane].g_lane.u_lane.entry_q;
      assign lane_floor[lane] = u_tree.g_leaf[lane].g_lane.u_lane.floor_q;
      assign lane_floor_valid[lane] = u_tree.g_leaf[lane].g_lane.u_lane.floor_valid_q;
      assign lane_enabled[lane] = u_tree.g_leaf[lane].g_lane.u_lane.enabled_q;
      assign lane_raised[lane] = u_tree.g_leaf[lane].g_lane.u_lane.floor_raised_q;
    end
    for (genvar node = 1; node <= NODES; node++) begin : g_node_state
      assign node_count[node] = u_tree.g_node[node].u_node.count_q;
      assign node_entry[node] = u_tree.g_node[node].u_node.entry_q;
      assign node_floor[node] = u_tree.g_node[node].u_node.floor_q;
      assign node_floor_valid[node] = u_tree.g_node[node].u_node.floor_valid_q;
      assign node_infinite[node] = u_tree.g_node[node].u_node.infinite_q;
      assign node_raised[node] = u_tree.g_node[node].u_node.floor_raised_q;
    end

    // Nodes with an enabled lane below them, and ports with no head and an infinite floor
    logic [NODES:1] node_live;
    logic [2*LINKS-1:1] port_open;

    assign node_live = {|enable_q[3:2], |enable_q[1:0], |enable_q};
    assign port_open = u_tree.port_infinite & ~u_tree.port_valid;

    // Bound of each port below the root, its head or else its floor
    for (genvar port = 2; port < 2 * LINKS; port++) begin : g_port_bound
      assign port_bound[port] = u_tree.port_valid[port] ? u_tree.port_head[port].timestamp : u_tree.port_floor[port];
    end

    // Lane FIFO contents, oldest first
    logic            [LINKS-1:0][1:0] fifo_count;
    bx_single_item_t [LINKS-1:0][1:0] fifo_item;

    if (FIFO_DEPTH == 2) begin : g_fifo_state
      for (genvar lane = 0; lane < LINKS; lane++) begin : g_lane_fifo
        logic            [1:0] staged;
        logic                  reading;
        logic            [1:0] stored;
        logic                  read_pointer;
        logic                  write_pointer;
        bx_single_item_t [1:0] words;
        bx_single_item_t [1:0] items;

        assign staged = g_lane[lane].g_fifo.u_fifo.staged_q;
        assign reading = g_lane[lane].g_fifo.u_fifo.reading_q;
        assign stored = g_lane[lane].g_fifo.u_fifo.stored_q;
        assign read_pointer = g_lane[lane].g_fifo.u_fifo.read_pointer_q;
        assign write_pointer = g_lane[lane].g_fifo.u_fifo.write_pointer_q;
        assign words[0] = bx_single_item_t'(g_lane[lane].g_fifo.u_fifo.u_ram.g_array.memory_q[0]);
        assign words[1] = bx_single_item_t'(g_lane[lane].g_fifo.u_fifo.u_ram.g_array.memory_q[1]);

        // Order the prefetch registers, the word being read and the stored words
        always_comb begin
          int position;
          items = '0;
          position = 0;
          if (staged != 2'd0) begin
            items[0] = g_lane[lane].g_fifo.u_fifo.head_q;
            position = 1;
          end
          if (staged == 2'd2) begin
            items[1] = g_lane[lane].g_fifo.u_fifo.spare_q;
            position = 2;
          end
          if (reading) begin
            if (position < 2) items[position] = bx_single_item_t'(g_lane[lane].g_fifo.u_fifo.u_ram.g_array.rdata_q);
            position += 1;
          end
          for (int word = 0; word < 2; word++) begin
            if (word < stored) begin
              if (position < 2) items[position] = words[read_pointer^1'(word)];
              position += 1;
            end
          end
        end

        assign fifo_count[lane] = g_lane[lane].g_fifo.u_fifo.count_q;
        assign fifo_item[lane]  = items;

        // Prefetch, read and stored counts add up, and the pointers are as far apart as the stored words
        always_comb begin
          if (started) begin
            assert (3'(fifo_count[lane]) == (3'(staged) + 3'(reading) + 3'(stored)));
            assert ((fifo_count[lane] != 2'd3) && (staged != 2'd3) && (stored != 2'd3));
            assert (g_lane[lane].g_fifo.u_fifo.full_q == (fifo_count[lane] == 2'd2));
            assert (write_pointer == (read_pointer ^ stored[0]));
            if (age_q == 2'd0) begin
              assert (fifo_count[lane] == 2'd0);
            end
          end
        end
      end
    end else begin : g_no_fifo_state
      assign fifo_count = '0;
      assign fifo_item  = '0;
    end

    // Distance from the last single popped
    function automatic bx_time_t ahead(bx_time_t value);
      return value - reference_q;
    endfunction

    function automatic logic [KEY_W-1:0] key(bx_time_t time_value, bx_link_t link);
      return {ahead(time_value), link};
    endfunction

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
          if ((slot < fifo_count[lane]) && (fifo_item[lane][slot].single.crystal == mark)) begin
            rank = 6 + slot;
          end
        end
      end
      return rank;
    endfunction

    logic [KEY_W-1:0] pop_key;
    logic [4:0] held;
    logic [4:0] held_a;
    logic [4:0] held_b;

    assign pop_key = {bx_time_t'(0), last_pop_link_q};

    // Count the singles held, and those with a mark
    always_comb begin
      held   = '0;
      held_a = '0;
      held_b = '0;
      for (int lane = 0; lane < LINKS; lane++) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (slot < lane_count[lane]) begin
            held += 5'd1;
            held_a += 5'(lane_entry[lane][slot].crystal == MARK_A);
            held_b += 5'(lane_entry[lane][slot].crystal == MARK_B);
          end
          if ((slot < fifo_count[lane]) && (fifo_item[lane][slot].kind == ITEM_SINGLE)) begin
            held += 5'd1;
            held_a += 5'(fifo_item[lane][slot].single.crystal == MARK_A);
            held_b += 5'(fifo_item[lane][slot].single.crystal == MARK_B);
          end
        end
      end
      for (int node = 1; node <= NODES; node++) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (slot < node_count[node]) begin
            held += 5'd1;
            held_a += 5'(node_entry[node][slot].crystal == MARK_A);
            held_b += 5'(node_entry[node][slot].crystal == MARK_B);
          end
        end
      end
    end

    always_comb begin
      if (started) begin
        // Reset state, then the infinite flags of the first cycles
        if (age_q == 2'd0) begin
          assert ((inside_q == '0) && (sent_valid_q == '0) && !a_entered_q && !b_entered_q);
          assert ((lane_count == '0) && (lane_floor_valid == '0) && (lane_enabled == '0));
          assert ((node_count == '0) && (node_floor_valid == '0) && (node_infinite == '0));
        end else begin
          assert (lane_enabled == enable_q);
        end
        if (age_q == 2'd1) begin
          assert ((node_count == '0) && (node_floor_valid == '0) && (node_infinite == 3'b110));
        end
        if (age_q == 2'd2) begin
          assert ((node_count[1] == '0) && !node_floor_valid[1] && (node_infinite == {~node_live[3:2], 1'b1}));
        end
        if (age_q == 2'd3) begin
          assert (node_infinite == ~node_live);
        end
        if (age_q != 2'd3) begin
          assert (!last_pop_valid_q);
        end

        // No floor is raised, because every item lies within the limit
        assert ((lane_raised == '0) && (node_raised == '0));

        // Window reference
        if (last_pop_valid_q) begin
          assert (reference_q == last_pop_time_q);
          assert (lane_floor_valid == enable_q);
          assert (node_floor_valid == node_live);
        end else begin
          assert (reference_q == '1);
        end

        // Lane FIFOs hold their own items in order, from the lane floor up to the promise
        for (int lane = 0; lane < LINKS; lane++) begin
          if (!enable_q[lane]) begin
            assert ((fifo_count[lane] == '0) && (lane_count[lane] == '0) && !lane_floor_valid[lane] &&
                    !sent_valid_q[lane]);
          end
          if (sent_valid_q[lane]) begin
            assert (ahead(sent_time_q[lane]) < WINDOW);
          end
          if (fifo_count[lane] == 2'd0) begin
            assert (lane_floor_valid[lane] == sent_valid_q[lane]);
            if (sent_valid_q[lane]) begin
              assert (lane_floor[lane] == sent_time_q[lane]);
            end
          end else begin
            assert (sent_valid_q[lane]);
            assert (fifo_item[lane][fifo_count[lane]-1].single.timestamp == sent_time_q[lane]);
          end
          for (int slot = 0; slot < 2; slot++) begin
            if (slot < fifo_count[lane]) begin
              assert (fifo_item[lane][slot].kind inside {ITEM_SINGLE, ITEM_MARKER});
              assert (fifo_item[lane][slot].single.link == LINK_W'(lane));
              assert (fifo_item[lane][slot].single.crystal != (MARK_A | MARK_B));
              if (fifo_item[lane][slot].single.crystal != '0) begin
                assert (fifo_item[lane][slot].kind == ITEM_SINGLE);
              end
              if (fifo_item[lane][slot].single.crystal == MARK_A) begin
                assert ((fifo_item[lane][slot].single.timestamp == a_time_q) && (a_link_q == LINK_W'(lane)));
              end
              if (fifo_item[lane][slot].single.crystal == MARK_B) begin
                assert ((fifo_item[lane][slot].single.timestamp == b_time_q) && (b_link_q == LINK_W'(lane)));
              end
              assert (ahead(fifo_item[lane][slot].single.timestamp) <= ahead(sent_time_q[lane]));
              if (lane_floor_valid[lane]) begin
                assert (ahead(lane_floor[lane]) <= ahead(fifo_item[lane][slot].single.timestamp));
              end
              if (last_pop_valid_q) begin
                assert (pop_key <= key(fifo_item[lane][slot].single.timestamp, LINK_W'(lane)));
              end
            end
          end
          if (fifo_count[lane] == 2'd2) begin
            assert (ahead(fifo_item[lane][0].single.timestamp) <= ahead(fifo_item[lane][1].single.timestamp));
          end
        end

        // Lane heads hold their own singles in order, up to their floor
        for (int lane = 0; lane < LINKS; lane++) begin
          assert (lane_count[lane] != 2'd3);
          if (lane_count[lane] != 2'd0) begin
            assert (lane_floor_valid[lane]);
          end
          if (lane_floor_valid[lane]) begin
            assert (sent_valid_q[lane] && (ahead(lane_floor[lane]) <= ahead(sent_time_q[lane])));
            if (last_pop_valid_q) begin
              assert (pop_key <= key(lane_floor[lane], LINK_W'(lane)));
            end
          end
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
              assert (ahead(lane_entry[lane][slot].timestamp) <= ahead(lane_floor[lane]));
              if (last_pop_valid_q) begin
                assert (pop_key <= key(lane_entry[lane][slot].timestamp, LINK_W'(lane)));
              end
            end
          end
          if (lane_count[lane] == 2'd2) begin
            assert (ahead(lane_entry[lane][0].timestamp) <= ahead(lane_entry[lane][1].timestamp));
          end
        end

        // Node floors are bounded once both sides are, and never pass a bound below them
        for (int node = 1; node <= NODES; node++) begin
          assert (node_count[node] != 2'd3);
          if (node_count[node] != 2'd0) begin
            assert (node_floor_valid[node]);
          end
          if (!node_live[node]) begin
            assert ((node_count[node] == '0) && !node_floor_valid[node]);
          end
          if (node_floor_valid[node]) begin
            assert (ahead(node_floor[node]) < WINDOW);
            if (node == 1) begin
              assert ((node_floor_valid[2] || !node_live[2]) && (node_floor_valid[3] || !node_live[3]));
            end
            for (int side = 0; side < 2; side++) begin
              if (!port_open[2*node+side]) begin
                assert (ahead(node_floor[node]) <= ahead(port_bound[2*node+side]));
              end
            end
            for (int lane = 0; lane < LINKS; lane++) begin
              if (below(node, lane) && enable_q[lane]) begin
                assert (lane_floor_valid[lane] && (ahead(node_floor[node]) <= ahead(lane_floor[lane])));
              end
            end
          end
        end

        // Node buffers hold their own lanes' singles in key order, ahead of everything below them
        for (int node = 1; node <= NODES; node++) begin
          for (int slot = 0; slot < 2; slot++) begin
            if (slot < node_count[node]) begin
              assert (node_entry[node][slot].crystal != (MARK_A | MARK_B));
              if (node_entry[node][slot].crystal == MARK_A) begin
                assert ((node_entry[node][slot].timestamp == a_time_q) && (node_entry[node][slot].link == a_link_q));
              end
              if (node_entry[node][slot].crystal == MARK_B) begin
                assert ((node_entry[node][slot].timestamp == b_time_q) && (node_entry[node][slot].link == b_link_q));
              end
              assert (below(node, int'(node_entry[node][slot].link)) && enable_q[node_entry[node][slot].link]);
              assert (ahead(node_entry[node][slot].timestamp) <= ahead(node_floor[node]));
              if (last_pop_valid_q) begin
                assert (pop_key <= key(node_entry[node][slot].timestamp, node_entry[node][slot].link));
              end
              for (int lane = 0; lane < LINKS; lane++) begin
                if (below(node, lane) && enable_q[lane]) begin
                  assert (key(node_entry[node][slot].timestamp, node_entry[node][slot].link) <=
                          key(lane_floor[lane], LINK_W'(lane)));
                  for (int lower = 0; lower < 2; lower++) begin
                    if (lower < lane_count[lane]) begin
                      assert (key(node_entry[node][slot].timestamp, node_entry[node][slot].link) <=
                              key(lane_entry[lane][lower].timestamp, LINK_W'(lane)));
                    end
                  end
                end
              end
              if (node == 1) begin
                for (int child = 2; child <= NODES; child++) begin
                  if (node_live[child]) begin
                    assert (ahead(node_entry[node][slot].timestamp) <= ahead(node_floor[child]));
                  end
                  for (int lower = 0; lower < 2; lower++) begin
                    if (lower < node_count[child]) begin
                      assert (key(node_entry[node][slot].timestamp, node_entry[node][slot].link) <=
                              key(node_entry[child][lower].timestamp, node_entry[child][lower].link));
                    end
                  end
                end
              end
            end
          end
          if (node_count[node] == 2'd2) begin
            assert (key(node_entry[node][0].timestamp, node_entry[node][0].link) <=
                    key(node_entry[node][1].timestamp, node_entry[node][1].link));
          end
        end

        // Every single inside is held once, and the tracked pair keeps its arrival order
        assert ((!a_popped_q || a_entered_q) && (!b_popped_q || b_entered_q));
        assert (!a_entered_q || b_entered_q || a_first_q);
        assert (held == inside_q);
        assert (held_a == 5'(a_entered_q && !a_popped_q));
        assert (held_b == 5'(b_entered_q && !b_popped_q));
        if (a_entered_q && !a_popped_q && b_entered_q && !b_popped_q && (a_link_q == b_link_q) &&
            (a_time_q == b_time_q)) begin
          assert (a_first_q ? (rank_of(MARK_A) < rank_of(MARK_B)) : (rank_of(MARK_B) < rank_of(MARK_A)));
        end
      end
    end

    // Gate stage and output register, behind the root and ahead of the items already emitted
    if (WITH_GATE) begin : g_gate_state
      // Distance from a point two pops behind the last single popped, which every item in the gate and the last one
      // emitted lie beyond
      localparam bx_time_t NEAR = bx_time_t'(2 * (WINDOW - 1));

      function automatic bx_time_t near(bx_time_t value);
        return value - reference_q + NEAR;
      endfunction

      // An item taken before the given number of pops lies no further behind the last single popped than those pops
      // can have moved it
      function automatic logic behind(bx_time_t value, logic [1:0] pops);
        return bx_time_t'(value - reference_q + bx_time_t'(pops) * bx_time_t'(WINDOW - 1)) <
            bx_time_t'(WINDOW) + bx_time_t'(pops) * bx_time_t'(WINDOW - 1);
      endfunction

      logic            stage_valid;
      logic            stage_single;
      bx_time_t        stage_time;
      bx_single_t      stage_head;
      logic            out_held;
      logic            out_single;
      bx_single_item_t out_entry;
      logic            compared;

      assign stage_valid = g_gate.u_gate.stage_valid_q && !g_gate.u_gate.stage_infinite_q;
      assign stage_single = g_gate.u_gate.stage_single_q;
      assign stage_time = g_gate.u_gate.stage_time_q;
      assign stage_head = g_gate.u_gate.stage_head_q;
      assign out_entry = g_gate.u_gate.out_item_q;
      assign out_held = g_gate.u_gate.out_valid_q && (out_entry.kind inside {ITEM_SINGLE, ITEM_MARKER});
      assign out_single = g_gate.u_gate.out_valid_q && (out_entry.kind == ITEM_SINGLE);
      assign compared = last_out_valid_q && (g_gate.u_gate.state_q == 2'd2) &&
          !(g_gate.u_gate.out_valid_q && (out_entry.kind == ITEM_OPEN));

      always_comb begin
        if (started) begin
          // Reset state, and no infinite floor while every lane is enabled
          if (age_q == 2'd0) begin
            assert (!g_gate.u_gate.stage_valid_q && !g_gate.u_gate.out_valid_q && !last_out_valid_q);
            assert (g_gate.u_gate.state_q == 2'd0);
          end
          if (enable_q != '0) begin
            assert (!g_gate.u_gate.stage_valid_q || !g_gate.u_gate.stage_infinite_q);
          end
          assert ((!a_emitted_q || a_popped_q) && (!b_emitted_q || b_popped_q));

          // Frame items in the output register match the gate state
          if (g_gate.u_gate.out_valid_q && (out_entry.kind == ITEM_OPEN)) begin
            assert (g_gate.u_gate.state_q == 2'd2);
          end
          if (g_gate.u_gate.out_valid_q && (out_entry.kind == ITEM_CLOSE)) begin
            assert ((g_gate.u_gate.state_q == 2'd3) && busy_q);
          end
          if (g_gate.u_gate.state_q inside {2'd1, 2'd2}) begin
            assert (busy_q);
          end

          // No raised floor reaches the gate
          assert (!g_gate.u_gate.stage_raised_q && !g_gate.u_gate.last_floor_raised_q);

          // A staged single is the last single popped
          if (stage_valid && stage_single) begin
            assert (last_pop_valid_q && (stage_time == stage_head.timestamp) &&
                    (stage_head.timestamp == last_pop_time_q) && (stage_head.link == last_pop_link_q));
            assert (stage_head.crystal != (MARK_A | MARK_B));
            if (stage_head.crystal == MARK_A) begin
              assert (a_popped_q && !a_emitted_q && (stage_head.timestamp == a_time_q) && (stage_head.link == a_link_q));
            end
            if (stage_head.crystal == MARK_B) begin
              assert (b_popped_q && !b_emitted_q && (stage_head.timestamp == b_time_q) && (stage_head.link == b_link_q));
            end
          end

          // A staged floor, or an output marker with nothing staged, lies between the last single popped and the root
          if (stage_valid && !stage_single) begin
            assert (node_floor_valid[1] && (ahead(stage_time) <= ahead(node_floor[1])));
            for (int slot = 0; slot < 2; slot++) begin
              if (slot < node_count[1]) begin
                assert (ahead(stage_time) <= ahead(node_entry[1][slot].timestamp));
              end
            end
          end
          if (out_held && !out_single && !stage_valid) begin
            assert (node_floor_valid[1] && (ahead(out_entry.single.timestamp) <= ahead(node_floor[1])));
            for (int slot = 0; slot < 2; slot++) begin
              if (slot < node_count[1]) begin
                assert (ahead(out_entry.single.timestamp) <= ahead(node_entry[1][slot].timestamp));
              end
            end
          end

          // The output register holds a single or marker no later than the staged item and the last single popped
          if (out_held) begin
            assert (g_gate.u_gate.state_q == 2'd2);
            assert (near(out_entry.single.timestamp) < NEAR + WINDOW);
            assert (behind(out_entry.single.timestamp, stage_valid && stage_single));
            if (!out_single) begin
              for (int lane = 0; lane < LINKS; lane++) begin
                if (enable_q[lane]) begin
                  assert (lane_floor_valid[lane] &&
                          (near(out_entry.single.timestamp) <= near(lane_floor[lane])));
                end
              end
            end
            if (stage_valid) begin
              assert (near(out_entry.single.timestamp) <= near(stage_time));
              if (out_single && stage_single && (out_entry.single.timestamp == stage_time)) begin
                assert (out_entry.single.link <= stage_head.link);
              end
            end
          end
          if (out_single) begin
            assert (last_pop_valid_q && (near(out_entry.single.timestamp) <= NEAR));
            if (out_entry.single.timestamp == last_pop_time_q) begin
              assert (out_entry.single.link <= last_pop_link_q);
            end
            if (!stage_valid || !stage_single) begin
              assert ((out_entry.single.timestamp == last_pop_time_q) && (out_entry.single.link == last_pop_link_q));
            end
            assert (out_entry.single.crystal != (MARK_A | MARK_B));
            if (out_entry.single.crystal == MARK_A) begin
              assert (a_popped_q && !a_emitted_q && (out_entry.single.timestamp == a_time_q) &&
                      (out_entry.single.link == a_link_q) && !(stage_valid && stage_single && (stage_head.crystal == MARK_A)));
            end
            if (out_entry.single.crystal == MARK_B) begin
              assert (b_popped_q && !b_emitted_q && (out_entry.single.timestamp == b_time_q) &&
                      (out_entry.single.link == b_link_q) && !(stage_valid && stage_single && (stage_head.crystal == MARK_B)));
            end
          end

          // Items emitted in the open frame precede the output register and the staged item
          if (out_held && last_out_valid_q) begin
            assert (near(last_out_time_q) <= near(out_entry.single.timestamp));
            if (out_single && last_out_single_q && (last_out_time_q == out_entry.single.timestamp)) begin
              assert (last_out_link_q <= out_entry.single.link);
            end
          end
          if (compared) begin
            assert (near(last_out_time_q) < NEAR + WINDOW);
            assert (behind(last_out_time_q, 2'(stage_valid && stage_single) + 2'(out_single)));

            // With nothing staged or held, the last item emitted is the last one taken from the root
            if (!stage_valid && !out_held) begin
              if (last_out_single_q) begin
                assert (last_pop_valid_q && (last_out_time_q == last_pop_time_q) && (last_out_link_q == last_pop_link_q));
              end else begin
                assert (node_floor_valid[1] && (ahead(last_out_time_q) <= ahead(node_floor[1])));
                for (int slot = 0; slot < 2; slot++) begin
                  if (slot < node_count[1]) begin
                    assert (ahead(last_out_time_q) <= ahead(node_entry[1][slot].timestamp));
                  end
                end
              end
            end
            if (stage_valid && !out_held) begin
              assert (near(last_out_time_q) <= near(stage_time));
              if (stage_single && last_out_single_q && (last_out_time_q == stage_time)) begin
                assert (last_out_link_q <= stage_head.link);
              end
            end
          end
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (started) begin
      cover (out_b && a_emitted_q && (a_link_q != b_link_q) && (a_time_q == b_time_q));
      cover (out_a && b_emitted_q && (a_link_q == b_link_q));
      cover (pop_b && a_popped_q && (b_time_q < a_time_q));
      cover (lane_ready == '0);
      cover (u_tree.g_node[1].u_node.count_q == 2'd2 && u_tree.g_node[2].u_node.count_q == 2'd2 &&
             u_tree.g_node[3].u_node.count_q == 2'd2);
      cover (out_take && (out_item.kind == ITEM_CLOSE));
      cover (out_take && (out_item.kind == ITEM_MARKER));
    end
  end

endmodule
