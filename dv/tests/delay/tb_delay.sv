// Delayed coincidence engine test harness

module tb_delay #(
    parameter int unsigned WINDOW_DEPTH = 32,
    parameter int unsigned DELAY_DEPTH  = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  logic [82:0] in_item_i,

    input logic [  9:0] window_i,
    input logic [ 16:0] delay_i,
    input logic [  1:0] policy_i,
    input logic [575:0] sector_accept_i,

    output logic         out_valid_o,
    input  logic         out_ready_i,
    output logic [212:0] out_item_o,

    output logic [191:0] counters_o,
    input  logic         counter_clear_i
);

  localparam bx_pkg::bx_cfg_t Config = '{
      links: 24,
      crystals_per_link: 8192,
      window_depth: WINDOW_DEPTH,
      tof_bins_max: 41,
      delay_depth: DELAY_DEPTH,
      hist_sets: bx_pkg::BX_CFG_DEFAULT.hist_sets,
      hist_ways: bx_pkg::BX_CFG_DEFAULT.hist_ways,
      hist_mshrs: bx_pkg::BX_CFG_DEFAULT.hist_mshrs,
      hist_pending_depth: bx_pkg::BX_CFG_DEFAULT.hist_pending_depth,
      hist_write_depth: bx_pkg::BX_CFG_DEFAULT.hist_write_depth
  };

  // Hold the engine in reset until the bench has applied one, because the simulator
  // starts with random state and a high reset input.
  logic reset_seen;
  logic rst_n;

  initial reset_seen = 1'b0;

  always @(negedge rst_ni) begin
    reset_seen <= 1'b1;
  end

  assign rst_n = rst_ni && reset_seen;

  bx_pkg::bx_pair_item_t out_item;
  bx_pkg::bx_counter_t [5:0] counters;

  bx_delay #(
      .CFG(Config)
  ) u_delay (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .in_valid_i     (in_valid_i),
      .in_ready_o     (in_ready_o),
      .in_item_i      (bx_pkg::bx_single_item_t'(in_item_i)),
      .window_i       (window_i),
      .delay_i        (delay_i),
      .policy_i       (bx_pkg::bx_policy_e'(policy_i)),
      .sector_accept_i(sector_accept_i),
      .out_valid_o    (out_valid_o),
      .out_ready_i    (out_ready_i),
      .out_item_o     (out_item),
      .counters_o     (counters),
      .counter_clear_i(counter_clear_i)
  );

  assign out_item_o = out_item;
  assign counters_o = counters;

endmodule
