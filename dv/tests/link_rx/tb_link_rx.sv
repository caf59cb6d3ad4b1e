// Link receiver testbench harness

module tb_link_rx
  import bx_pkg::*;
#(
    parameter int unsigned LINK_INDEX = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [63:0] link_tdata,
    input  logic        link_tlast,
    input  logic        link_tvalid,
    output logic        link_tready,

    input logic        enable,
    input logic [47:0] timebase,
    input logic [19:0] watchdog_limit,
    input logic [19:0] horizon,

    output logic        out_valid,
    input  logic        out_ready,
    output logic [ 1:0] out_kind,
    output logic [47:0] out_timestamp,
    output logic [ 4:0] out_link,
    output logic [17:0] out_crystal,
    output logic [ 9:0] out_energy,
    output logic [15:0] out_era,

    output logic                           stalled,
    output logic [LINK_RX_COUNTERS*32-1:0] counters,
    output logic                           error_event,
    output logic                           watchdog_event
);

  logic reset_seen;
  logic dut_rst_n;
  bx_link_req_t link_req;
  bx_link_rsp_t link_rsp;
  bx_single_item_t out_item;
  bx_counter_t [LINK_RX_COUNTERS-1:0] counter_values;

  // Keep the design in reset until the bench has driven reset, because the simulator may see a
  // clock edge from random initial values before the bench writes its first inputs
  initial reset_seen = 1'b0;
  always @(negedge rst_ni) reset_seen <= 1'b1;
  assign dut_rst_n = rst_ni && reset_seen;

  // Flatten the structs
  assign link_req = '{tdata: link_tdata, tlast: link_tlast, tvalid: link_tvalid};
  assign link_tready = link_rsp.tready;
  assign out_kind = out_item.kind;
  assign out_timestamp = out_item.single.timestamp;
  assign out_link = out_item.single.link;
  assign out_crystal = out_item.single.crystal;
  assign out_energy = out_item.single.energy;
  assign counters = counter_values;

  bx_link_rx #(
      .CFG(BX_CFG_DEFAULT),
      .LINK_INDEX(LINK_INDEX)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(dut_rst_n),
      .link_req_i(link_req),
      .link_rsp_o(link_rsp),
      .enable_i(enable),
      .timebase_i(timebase),
      .watchdog_limit_i(watchdog_limit),
      .horizon_i(horizon),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_item_o(out_item),
      .out_era_o(out_era),
      .stalled_o(stalled),
      .counters_o(counter_values),
      .error_event_o(error_event),
      .watchdog_event_o(watchdog_event)
  );

endmodule
