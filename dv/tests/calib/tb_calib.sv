// Calibration testbench harness

module tb_calib
  import bx_pkg::*;
#(
    parameter int unsigned LINK_INDEX = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        in_valid,
    output logic        in_ready,
    input  logic [ 1:0] in_kind,
    input  logic [47:0] in_timestamp,
    input  logic [ 4:0] in_link,
    input  logic [17:0] in_crystal,
    input  logic [ 9:0] in_energy,
    input  logic [15:0] in_era,

    output logic        out_valid,
    input  logic        out_ready,
    output logic [ 1:0] out_kind,
    output logic [47:0] out_timestamp,
    output logic [ 4:0] out_link,
    output logic [17:0] out_crystal,
    output logic [ 9:0] out_energy,
    output logic [15:0] out_era,

    input  logic        table_valid,
    output logic        table_ready,
    input  logic        table_write,
    input  logic [15:0] table_address,
    input  logic [63:0] table_data,
    output logic        table_rsp_valid,
    output logic [63:0] table_rsp_data,

    input logic        swap_arm,
    input logic [47:0] swap_time,
    input logic [15:0] swap_era,
    input logic [47:0] lane_floor,
    input logic [15:0] lane_floor_era,
    input logic [47:0] timebase,
    input logic [19:0] watchdog_limit,

    output logic                         swap_pending,
    output logic [CALIB_COUNTERS*32-1:0] counters
);

  logic reset_seen;
  logic dut_rst_n;
  bx_single_item_t in_item;
  bx_single_item_t out_item;
  bx_table_req_t table_req;
  bx_table_rsp_t table_rsp;
  bx_counter_t [CALIB_COUNTERS-1:0] counter_values;

  // Keep the design in reset until the bench has driven reset, because the simulator may see a
  // clock edge from random initial values before the bench writes its first inputs
  initial reset_seen = 1'b0;
  always @(negedge rst_ni) reset_seen <= 1'b1;
  assign dut_rst_n = rst_ni && reset_seen;

  // Flatten the structs
  assign in_item.kind = bx_item_kind_e'(in_kind);
  assign in_item.single = '{
          timestamp: in_timestamp,
          link: in_link,
          crystal: in_crystal,
          energy: in_energy
      };
  assign out_kind = out_item.kind;
  assign out_timestamp = out_item.single.timestamp;
  assign out_link = out_item.single.link;
  assign out_crystal = out_item.single.crystal;
  assign out_energy = out_item.single.energy;
  assign table_req = '{write: table_write, address: table_address, data: table_data};
  assign table_rsp_data = table_rsp.data;
  assign counters = counter_values;

  bx_calib #(
      .CFG(BX_CFG_DEFAULT),
      .LINK_INDEX(LINK_INDEX)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(dut_rst_n),
      .in_valid_i(in_valid),
      .in_ready_o(in_ready),
      .in_item_i(in_item),
      .in_era_i(in_era),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_item_o(out_item),
      .out_era_o(out_era),
      .table_valid_i(table_valid),
      .table_ready_o(table_ready),
      .table_req_i(table_req),
      .table_rsp_valid_o(table_rsp_valid),
      .table_rsp_o(table_rsp),
      .swap_arm_i(swap_arm),
      .swap_time_i(swap_time),
      .swap_era_i(swap_era),
      .lane_floor_i(lane_floor),
      .lane_floor_era_i(lane_floor_era),
      .timebase_i(timebase),
      .watchdog_limit_i(watchdog_limit),
      .swap_pending_o(swap_pending),
      .counters_o(counter_values)
  );

endmodule
