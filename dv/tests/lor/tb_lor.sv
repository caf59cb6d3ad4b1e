// bx_lor testbench harness

module tb_lor
  import bx_pkg::*;
#(
    parameter int unsigned LINKS = 24,
    parameter int unsigned CRYSTALS = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                             prompt_valid_i,
    output logic                             prompt_ready_o,
    input  logic [$bits(bx_pair_item_t)-1:0] prompt_item_i,

    input  logic                             delayed_valid_i,
    output logic                             delayed_ready_o,
    input  logic [$bits(bx_pair_item_t)-1:0] delayed_item_i,

    input logic [12:0] transaxial_count_i,
    input logic [11:0] radial_bins_i,
    input logic [MAX_LINKS*12-1:0] module_base_i,
    input logic [9:0] tof_width_i,
    input logic [TOF_BIN_W-1:0] tof_bins_i,
    input logic [ADDR_W-1:0] hist_base_prompt_i,
    input logic [ADDR_W-1:0] hist_base_delayed_i,

    input  logic        map_valid_i,
    output logic        map_ready_o,
    input  logic        map_write_i,
    input  logic [15:0] map_address_i,
    input  logic [63:0] map_data_i,
    output logic        map_rsp_valid_o,
    output logic [63:0] map_rsp_data_o,

    input  logic        ring_valid_i,
    output logic        ring_ready_o,
    input  logic        ring_write_i,
    input  logic [15:0] ring_address_i,
    input  logic [63:0] ring_data_i,
    output logic        ring_rsp_valid_o,
    output logic [63:0] ring_rsp_data_o,

    output logic              bin_valid_o,
    input  logic              bin_ready_i,
    output logic              bin_close_o,
    output logic              bin_class_o,
    output logic [ADDR_W-1:0] bin_address_o,

    output logic                               record_valid_o,
    input  logic                               record_ready_i,
    output logic [$bits(bx_record_item_t)-1:0] record_item_o,

    output logic [31:0] ring_drops_o,
    output logic [31:0] radial_drops_o,
    input  logic        counter_clear_i
);

  localparam bx_cfg_t CFG = '{
      links: LINKS,
      crystals_per_link: CRYSTALS,
      window_depth: 32,
      tof_bins_max: 41,
      delay_depth: 1024,
      hist_sets: bx_pkg::BX_CFG_DEFAULT.hist_sets,
      hist_ways: bx_pkg::BX_CFG_DEFAULT.hist_ways,
      hist_mshrs: bx_pkg::BX_CFG_DEFAULT.hist_mshrs,
      hist_pending_depth: bx_pkg::BX_CFG_DEFAULT.hist_pending_depth,
      hist_write_depth: bx_pkg::BX_CFG_DEFAULT.hist_write_depth
  };

  // Hold the unit in reset until the testbench has asserted reset once, because the ports start with random values.
  logic reset_seen = 1'b0;
  logic rst_n;

  always @(negedge rst_ni) begin
    reset_seen = 1'b1;
  end

  assign rst_n = rst_ni && reset_seen;

  // Assemble the settings
  bx_settings_t settings;

  always_comb begin
    settings = '0;
    settings.transaxial_count = transaxial_count_i;
    settings.radial_bins = radial_bins_i;
    settings.module_base = module_base_i;
    settings.tof_width = tof_width_i;
    settings.tof_bins = tof_bins_i;
    settings.hist_base_prompt = hist_base_prompt_i;
    settings.hist_base_delayed = hist_base_delayed_i;
  end

  bx_table_req_t map_req;
  bx_table_rsp_t map_rsp;
  bx_table_req_t ring_req;
  bx_table_rsp_t ring_rsp;
  bx_bin_item_t bin_item;
  bx_counter_t [1:0] counters;

  assign map_req = '{write: map_write_i, address: map_address_i, data: map_data_i};
  assign ring_req = '{write: ring_write_i, address: ring_address_i, data: ring_data_i};
  assign map_rsp_data_o = map_rsp.data;
  assign ring_rsp_data_o = ring_rsp.data;
  assign bin_close_o = bin_item.close;
  assign bin_class_o = bin_item.bin_class;
  assign bin_address_o = bin_item.address;
  assign ring_drops_o = counters[0];
  assign radial_drops_o = counters[1];

  bx_lor #(
      .CFG(CFG)
  ) u_lor (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .prompt_valid_i(prompt_valid_i),
      .prompt_ready_o(prompt_ready_o),
      .prompt_item_i(prompt_item_i),
      .delayed_valid_i(delayed_valid_i),
      .delayed_ready_o(delayed_ready_o),
      .delayed_item_i(delayed_item_i),
      .settings_i(settings),
      .map_valid_i(map_valid_i),
      .map_ready_o(map_ready_o),
      .map_req_i(map_req),
      .map_rsp_valid_o(map_rsp_valid_o),
      .map_rsp_o(map_rsp),
      .ring_valid_i(ring_valid_i),
      .ring_ready_o(ring_ready_o),
      .ring_req_i(ring_req),
      .ring_rsp_valid_o(ring_rsp_valid_o),
      .ring_rsp_o(ring_rsp),
      .bin_valid_o(bin_valid_o),
      .bin_ready_i(bin_ready_i),
      .bin_item_o(bin_item),
      .record_valid_o(record_valid_o),
      .record_ready_i(record_ready_i),
      .record_item_o(record_item_o),
      .counters_o(counters),
      .counter_clear_i(counter_clear_i)
  );

endmodule
