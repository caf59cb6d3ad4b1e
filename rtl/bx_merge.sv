// Time-sort merge

module bx_merge #(
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT,
    localparam int unsigned LINKS = CFG.links
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                    [LINKS-1:0] lane_valid_i,
    output logic                    [LINKS-1:0] lane_ready_o,
    input  bx_pkg::bx_single_item_t [LINKS-1:0] lane_item_i,
    input  logic                    [LINKS-1:0] lane_enable_i,
    input  bx_pkg::bx_frame_ctl_t               frame_ctl_i,
    input  logic                                arm_i,
    input  bx_pkg::bx_time_t                    timebase_i,
    output logic                                out_valid_o,
    input  logic                                out_ready_i,
    output bx_pkg::bx_single_item_t             out_item_o,
    output logic                                frame_open_o,
    output logic                                frame_close_event_o,
    output bx_pkg::bx_counter_t     [      3:0] counters_o,
    input  logic                                counter_clear_i
);

  import bx_pkg::*;

  localparam int unsigned LANE_DEPTH = 32;
  localparam int unsigned LANE_COUNT_W = $clog2(LANE_DEPTH + 1);

  logic            [LINKS-1:0] fifo_valid;
  logic            [LINKS-1:0] fifo_ready;
  logic            [LINKS-1:0] fifo_out_valid;
  logic            [LINKS-1:0] fifo_out_ready;
  logic            [LINKS-1:0] flush_q;
  logic            [LINKS-1:0] hold_input;
  logic            [LINKS-1:0] purge;
  logic            [LINKS-1:0] head_valid;
  logic            [LINKS-1:0] head_ready;
  bx_single_item_t [LINKS-1:0] head_item;

  logic                        root_valid;
  bx_single_t                  root_head;
  bx_time_t                    root_floor;
  logic                        root_floor_valid;
  logic                        root_floor_raised;
  logic                        root_infinite;
  logic                        no_lane;
  logic                        root_pop;
  logic                        gate_taken;
  bx_time_t                    gate_taken_time;
  bx_time_t                    limit_q;
  logic                        limit_valid_q;
  bx_era_t                     timebase_era;
  bx_time_t                    timebase_q;
  bx_era_t                     timebase_era_q;

  // Lane FIFOs
  // Ask for macros, because two 32x46 register file tiles take far less area than 32 flop words of a lane.
  for (genvar lane = 0; lane < LINKS; lane++) begin : g_lane
    logic [LANE_COUNT_W-1:0] fifo_count;

    bx_fifo_ram #(
        .item_t(bx_single_item_t),
        .DEPTH(LANE_DEPTH),
        .PREFER_MACRO(1'b1)
    ) u_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(fifo_valid[lane]),
        .in_ready_o(fifo_ready[lane]),
        .in_item_i(lane_item_i[lane]),
        .out_valid_o(fifo_out_valid[lane]),
        .out_ready_i(fifo_out_ready[lane]),
        .out_item_o(head_item[lane]),
        .count_o(fifo_count)
    );

    // Flush the FIFO from a disable until it is empty
    // A lane enabled again before its FIFO has drained would otherwise pass the old items to the tree ahead of the
    // new floor, so new items wait at the input until the old ones are gone.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flush_q[lane] <= 1'b0;
      end else if (!lane_enable_i[lane]) begin
        flush_q[lane] <= 1'b1;
      end else if (fifo_count == '0) begin
        flush_q[lane] <= 1'b0;
      end
    end

    assign hold_input[lane] = lane_enable_i[lane] && flush_q[lane];
    assign purge[lane] = !lane_enable_i[lane] || flush_q[lane];

    // Discard flushed items at the FIFO output
    assign fifo_valid[lane] = lane_valid_i[lane] && !hold_input[lane];
    assign lane_ready_o[lane] = fifo_ready[lane] && !hold_input[lane];
    assign head_valid[lane] = fifo_out_valid[lane] && !purge[lane];
    assign fifo_out_ready[lane] = head_ready[lane] || purge[lane];
  end

  // Lane limit
  // Lanes take items up to 2^46 LSB past the gate's last single or floor. The limit is dropped while no lane is
  // enabled, because the time can move any distance before the next enable.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
      limit_valid_q <= 1'b0;
    end else if (gate_taken) begin
      limit_q <= gate_taken_time + {2'b01, {(TIME_W - 2) {1'b0}}};
      limit_valid_q <= 1'b1;
    end else if (lane_enable_i == '0) begin
      limit_valid_q <= 1'b0;
    end
  end

  // Merge tree
  bx_merge_tree #(
      .CFG(CFG)
  ) u_tree (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lane_enable_i(lane_enable_i),
      .limit_i(limit_q),
      .limit_valid_i(limit_valid_q),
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

  // Take the tree as infinite only while no lane is enabled, because a lane enabled a moment ago still reports an
  // infinite floor until its flag has climbed the tree.
  assign no_lane = root_infinite && (lane_enable_i == '0);

  // Count eras of the time base
  bx_time_era u_timebase_era (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .timebase_i(timebase_i),
      .era_o(timebase_era)
  );

  // Register the time base with its era
  // The reset gives the sample of the last reset cycle era 0, as the era counter does.
  always_ff @(posedge clk_i) begin
    timebase_q <= timebase_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timebase_era_q <= '0;
    end else begin
      timebase_era_q <= timebase_era;
    end
  end

  // Frame gate
  bx_frame_gate #(
      .CFG(CFG)
  ) u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(root_valid),
      .in_head_i(root_head),
      .in_floor_i(root_floor),
      .in_floor_valid_i(root_floor_valid),
      .in_floor_raised_i(root_floor_raised),
      .in_infinite_i(no_lane),
      .in_pop_o(root_pop),
      .taken_o(gate_taken),
      .taken_time_o(gate_taken_time),
      .timebase_i(timebase_q),
      .timebase_era_i(timebase_era_q),
      .era_reload_i(lane_enable_i == '0),
      .frame_ctl_i(frame_ctl_i),
      .arm_i(arm_i),
      .counter_clear_i(counter_clear_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_item_o(out_item_o),
      .frame_open_o(frame_open_o),
      .frame_close_event_o(frame_close_event_o),
      .counters_o(counters_o)
  );

`ifndef SYNTHESIS
  StreamHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_item_o
  ));

  // Cover points
  // Lanes with no single since the frame opened
  logic [LINKS-1:0] cover_silent_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_silent_q <= '1;
    end else if (!frame_open_o) begin
      cover_silent_q <= '1;
    end else begin
      for (int unsigned lane = 0; lane < LINKS; lane++) begin
        if (lane_valid_i[lane] && lane_ready_o[lane] && (lane_item_i[lane].kind == ITEM_SINGLE)) begin
          cover_silent_q[lane] <= 1'b0;
        end
      end
    end
  end

  CoverSilentLaneFrame :
  cover property (@(posedge clk_i) disable iff (!rst_ni) frame_close_event_o && (|(cover_silent_q & lane_enable_i)));
  CoverLaneFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(lane_valid_i & ~lane_ready_o));
  CoverFlushAfterEnable :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(hold_input & fifo_out_valid));
  CoverResetMidTraffic :
  cover property (@(posedge clk_i) rst_ni && out_valid_o ##1 !rst_ni);
`endif

endmodule
