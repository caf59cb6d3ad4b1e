// Shared merge harness parts

  localparam int unsigned LINKS = 4;
  localparam bx_cfg_t CFG = '{
      links: LINKS,
      crystals_per_link: BX_CFG_DEFAULT.crystals_per_link,
      window_depth: BX_CFG_DEFAULT.window_depth,
      tof_bins_max: BX_CFG_DEFAULT.tof_bins_max,
      delay_depth: BX_CFG_DEFAULT.delay_depth,
      hist_sets: BX_CFG_DEFAULT.hist_sets,
      hist_ways: BX_CFG_DEFAULT.hist_ways,
      hist_mshrs: BX_CFG_DEFAULT.hist_mshrs,
      hist_pending_depth: BX_CFG_DEFAULT.hist_pending_depth,
      hist_write_depth: BX_CFG_DEFAULT.hist_write_depth
  };

// Marks, lane items and tracked singles, for a harness that defines MERGE_HARNESS_LANES
`ifdef MERGE_HARNESS_LANES
  // Tracked singles carry their mark in the crystal field
  localparam bx_crystal_t MARK_A = bx_crystal_t'(1);
  localparam bx_crystal_t MARK_B = bx_crystal_t'(2);

  logic                        started = 1'b0;

  logic            [LINKS-1:0] lane_ready;
  bx_single_item_t [LINKS-1:0] lane_item;
  logic            [LINKS-1:0] lane_accept;
  bx_single_t                  root_head;
  logic                        root_pop;

  logic                        a_enter;
  logic                        a_entered_q;
  logic                        a_first_q;
  logic                        a_popped_q;
  bx_time_t                    a_time_q;
  bx_link_t                    a_link_q;
  logic                        b_enter;
  logic                        b_entered_q;
  logic                        b_popped_q;
  bx_time_t                    b_time_q;
  bx_link_t                    b_link_q;
  logic                        pop_a;
  logic                        pop_b;

  always_ff @(posedge clk_i) started <= 1'b1;

  // Lane items from the harness inputs, with the link field equal to the lane as link receive sets it
  always_comb begin
    for (int lane = 0; lane < LINKS; lane++) begin
      lane_item[lane].kind = single_in[lane] ? ITEM_SINGLE : ITEM_MARKER;
      lane_item[lane].single.timestamp = time_in[lane];
      lane_item[lane].single.link = LINK_W'(lane);
      lane_item[lane].single.crystal = (mark_a_in[lane] ? MARK_A : '0) | (mark_b_in[lane] ? MARK_B : '0);
      lane_item[lane].single.energy = '0;
    end
  end
  assign lane_accept = valid_in & lane_ready;

  // Tracked singles entering a lane and leaving the root
  always_comb begin
    a_enter = 1'b0;
    b_enter = 1'b0;
    for (int lane = 0; lane < LINKS; lane++) begin
      a_enter |= lane_accept[lane] && mark_a_in[lane];
      b_enter |= lane_accept[lane] && mark_b_in[lane];
    end
  end
  assign pop_a = root_pop && (root_head.crystal == MARK_A);
  assign pop_b = root_pop && (root_head.crystal == MARK_B);

  // Marks used once and only on singles
  always_comb begin
    if (started) begin
      assume ((mark_a_in & (mark_a_in - 1'b1)) == '0);
      assume ((mark_b_in & (mark_b_in - 1'b1)) == '0);
      for (int lane = 0; lane < LINKS; lane++) begin
        if (mark_a_in[lane] || mark_b_in[lane]) begin
          assume (valid_in[lane] && single_in[lane]);
          assume (!(mark_a_in[lane] && mark_b_in[lane]));
        end
        if (mark_a_in[lane]) begin
          assume (!a_entered_q);
        end
        if (mark_b_in[lane]) begin
          assume (!b_entered_q);
        end
      end
    end
  end

  // Record the tracked singles on entry and at the root
  always_ff @(posedge clk_i) begin
    if (!started) begin
      a_entered_q <= 1'b0;
      a_popped_q <= 1'b0;
      b_entered_q <= 1'b0;
      b_popped_q <= 1'b0;
    end else begin
      for (int lane = 0; lane < LINKS; lane++) begin
        if (lane_accept[lane] && mark_a_in[lane]) begin
          a_time_q <= time_in[lane];
          a_link_q <= LINK_W'(lane);
        end
        if (lane_accept[lane] && mark_b_in[lane]) begin
          b_time_q <= time_in[lane];
          b_link_q <= LINK_W'(lane);
        end
      end
      if (a_enter) begin
        a_entered_q <= 1'b1;
        a_first_q   <= !b_entered_q;
      end
      if (b_enter) begin
        b_entered_q <= 1'b1;
      end
      a_popped_q <= a_popped_q || pop_a;
      b_popped_q <= b_popped_q || pop_b;
    end
  end

  // Lanes feeding a node of the four-link heap, leaves numbered from LINKS
  function automatic logic below(int node, int lane);
    return ((LINKS + lane) >> ((node == 1) ? 2 : 1)) == node;
  endfunction
`endif

// Discards at a lane disable, for a harness that also defines MERGE_HARNESS_FLUSH and MERGE_HARNESS_LABEL
`ifdef MERGE_HARNESS_FLUSH
  logic            [LINKS-1:0] lane_leave;
  bx_single_t      [LINKS-1:0] lane_head;

  logic                        a_enter_enabled;
  logic                        a_left_q;
  logic                        a_discarded_q;
  logic                        a_leave;
  logic                        a_inside;
  logic                        b_enter_enabled;
  logic                        b_left_q;
  logic                        b_discarded_q;
  logic                        b_leave;
  logic                        b_inside;

  // Enable of the lane a tracked single enters, and tracked singles leaving a lane head
  always_comb begin
    a_enter_enabled = 1'b0;
    b_enter_enabled = 1'b0;
    a_leave = 1'b0;
    b_leave = 1'b0;
    for (int lane = 0; lane < LINKS; lane++) begin
      if (lane_accept[lane] && mark_a_in[lane]) begin
        a_enter_enabled = enable_in[lane];
      end
      if (lane_accept[lane] && mark_b_in[lane]) begin
        b_enter_enabled = enable_in[lane];
      end
      a_leave |= lane_leave[lane] && (lane_head[lane].crystal == MARK_A);
      b_leave |= lane_leave[lane] && (lane_head[lane].crystal == MARK_B);
    end
  end
  assign a_inside = a_entered_q && !a_discarded_q && !a_popped_q;
  assign b_inside = b_entered_q && !b_discarded_q && !b_popped_q;

  // Discard a tracked single at a disable until it leaves its lane head
  always_ff @(posedge clk_i) begin
    if (!started) begin
      a_left_q <= 1'b0;
      a_discarded_q <= 1'b0;
      b_left_q <= 1'b0;
      b_discarded_q <= 1'b0;
    end else begin
      if (a_enter) begin
        a_discarded_q <= !a_enter_enabled;
      end else if (a_entered_q && !a_left_q && !enable_in[a_link_q]) begin
        a_discarded_q <= 1'b1;
      end
      if (b_enter) begin
        b_discarded_q <= !b_enter_enabled;
      end else if (b_entered_q && !b_left_q && !enable_in[b_link_q]) begin
        b_discarded_q <= 1'b1;
      end
      a_left_q <= a_left_q || a_leave;
      b_left_q <= b_left_q || b_leave;
    end
  end

  // Tracked singles leave their lane head and the root at most once, and in arrival order within a lane unless the
  // earlier one was discarded. Each harness names these checks through MERGE_HARNESS_LABEL.
  always_comb begin
    if (started) begin
      if (a_leave) begin
        `MERGE_HARNESS_LABEL(LeaveOnceA) : assert (a_entered_q && !a_left_q && !a_discarded_q);
      end
      if (b_leave) begin
        `MERGE_HARNESS_LABEL(LeaveOnceB) : assert (b_entered_q && !b_left_q && !b_discarded_q);
      end
      if (pop_a) begin
        `MERGE_HARNESS_LABEL(PopOnceA) :
        assert (a_inside && a_left_q && (root_head.timestamp == a_time_q) && (root_head.link == a_link_q));
      end
      if (pop_b) begin
        `MERGE_HARNESS_LABEL(PopOnceB) :
        assert (b_inside && b_left_q && (root_head.timestamp == b_time_q) && (root_head.link == b_link_q));
      end
      if (pop_b && a_inside && (a_link_q == b_link_q)) begin
        `MERGE_HARNESS_LABEL(LaneOrderA) : assert (!a_first_q);
      end
      if (pop_a && b_inside && (a_link_q == b_link_q)) begin
        `MERGE_HARNESS_LABEL(LaneOrderB) : assert (a_first_q);
      end
    end
  end

  // Discards and lane order
  always_comb begin
    if (started) begin
      cover (pop_b && a_discarded_q && (a_link_q == b_link_q));
      cover (pop_a && !enable_in[a_link_q]);
    end
  end
`endif

`undef MERGE_HARNESS_LANES
`undef MERGE_HARNESS_FLUSH
`undef MERGE_HARNESS_LABEL
