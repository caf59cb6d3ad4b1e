// Merge testbench harness

module tb_merge #(
    parameter int unsigned LINKS = 4
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                    [LINKS-1:0] lane_valid_i,
    output logic                    [LINKS-1:0] lane_ready_o,
    input  bx_pkg::bx_single_item_t [LINKS-1:0] lane_item_i,
    input  logic                    [LINKS-1:0] lane_enable_i,
    input  bx_pkg::bx_time_t                    frame_start_i,
    input  bx_pkg::bx_time_t                    frame_stop_i,
    input  bx_pkg::bx_era_t                     start_era_i,
    input  logic                                arm_i,
    input  bx_pkg::bx_time_t                    timebase_i,
    output logic                                out_valid_o,
    input  logic                                out_ready_i,
    output bx_pkg::bx_single_item_t             out_item_o,
    output logic                                frame_open_o,
    output logic                                frame_close_event_o,
    output bx_pkg::bx_counter_t     [      3:0] counters_o
);

  localparam bx_pkg::bx_cfg_t CFG = '{
      links: LINKS,
      crystals_per_link: bx_pkg::BX_CFG_DEFAULT.crystals_per_link,
      window_depth: bx_pkg::BX_CFG_DEFAULT.window_depth,
      tof_bins_max: bx_pkg::BX_CFG_DEFAULT.tof_bins_max,
      delay_depth: bx_pkg::BX_CFG_DEFAULT.delay_depth,
      hist_sets: bx_pkg::BX_CFG_DEFAULT.hist_sets,
      hist_ways: bx_pkg::BX_CFG_DEFAULT.hist_ways,
      hist_mshrs: bx_pkg::BX_CFG_DEFAULT.hist_mshrs,
      hist_pending_depth: bx_pkg::BX_CFG_DEFAULT.hist_pending_depth,
      hist_write_depth: bx_pkg::BX_CFG_DEFAULT.hist_write_depth
  };

  bx_pkg::bx_frame_ctl_t frame_ctl;

  logic reset_seen;
  logic dut_rst_n;

  // Keep the design in reset until the bench has driven reset, because the simulator may see a
  // clock edge from random initial values before the bench writes its first inputs
  initial reset_seen = 1'b0;
  always @(negedge rst_ni) reset_seen <= 1'b1;
  assign dut_rst_n = rst_ni && reset_seen;

  // Frame registers as the control unit holds them
  always_comb begin
    frame_ctl = '0;
    frame_ctl.frame_armed = 1'b1;
    frame_ctl.frame_start = frame_start_i;
    frame_ctl.frame_stop = frame_stop_i;
    frame_ctl.start_era = start_era_i;
  end

  bx_merge #(
      .CFG(CFG)
  ) u_merge (
      .clk_i(clk_i),
      .rst_ni(dut_rst_n),
      .lane_valid_i(lane_valid_i),
      .lane_ready_o(lane_ready_o),
      .lane_item_i(lane_item_i),
      .lane_enable_i(lane_enable_i),
      .frame_ctl_i(frame_ctl),
      .arm_i(arm_i),
      .timebase_i(timebase_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_item_o(out_item_o),
      .frame_open_o(frame_open_o),
      .frame_close_event_o(frame_close_event_o),
      .counters_o(counters_o),
      .counter_clear_i(arm_i)
  );

endmodule
