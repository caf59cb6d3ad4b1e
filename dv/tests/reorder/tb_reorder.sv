// Reorder testbench harness

module tb_reorder (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   in_valid_i,
    output logic                                                   in_ready_o,
    input  bx_pkg::bx_single_item_t                                in_item_i,
    input  bx_pkg::bx_era_t                                        in_era_i,
    output logic                                                   out_valid_o,
    input  logic                                                   out_ready_i,
    output bx_pkg::bx_single_item_t                                out_item_o,
    input  logic                                                   enable_i,
    input  bx_pkg::bx_time_t                                       timebase_i,
    input  logic                    [                        19:0] horizon_i,
    output bx_pkg::bx_time_t                                       lane_floor_o,
    output bx_pkg::bx_era_t                                        lane_floor_era_o,
    output bx_pkg::bx_counter_t     [bx_pkg::REORDER_COUNTERS-1:0] counters_o
);

  logic reset_seen;
  logic dut_rst_n;

  // Keep the design in reset until the bench has driven reset, because the simulator may see a
  // clock edge from random initial values before the bench writes its first inputs
  initial reset_seen = 1'b0;
  always @(negedge rst_ni) reset_seen <= 1'b1;
  assign dut_rst_n = rst_ni && reset_seen;

  bx_reorder #(
      .CFG(bx_pkg::BX_CFG_DEFAULT)
  ) u_reorder (
      .clk_i(clk_i),
      .rst_ni(dut_rst_n),
      .in_valid_i(in_valid_i),
      .in_ready_o(in_ready_o),
      .in_item_i(in_item_i),
      .in_era_i(in_era_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_item_o(out_item_o),
      .enable_i(enable_i),
      .timebase_i(timebase_i),
      .horizon_i(horizon_i),
      .lane_floor_o(lane_floor_o),
      .lane_floor_era_o(lane_floor_era_o),
      .counters_o(counters_o)
  );

endmodule
