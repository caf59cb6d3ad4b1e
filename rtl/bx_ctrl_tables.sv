// Host table windows and table ports

module bx_ctrl_tables
  import bx_pkg::*;
#(
    parameter bx_cfg_t CFG = BX_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [23:2] address_i,
    input logic [31:0] wdata_i,
    input logic        write_i,
    input logic        read_i,
    input logic        request_i,
    input logic        locked_i,
    input logic        swap_pending_i,

    output logic        hit_o,
    output logic        refused_o,
    output logic        launch_o,
    output logic        ready_o,
    output logic        rsp_valid_o,
    output logic        rsp_write_o,
    output logic [31:0] read_data_o,

    output logic          [CFG.links-1:0] calib_valid_o,
    input  logic          [CFG.links-1:0] calib_ready_i,
    output bx_table_req_t [CFG.links-1:0] calib_req_o,
    input  logic          [CFG.links-1:0] calib_rsp_valid_i,
    input  bx_table_rsp_t [CFG.links-1:0] calib_rsp_i,

    output logic          map_valid_o,
    input  logic          map_ready_i,
    output bx_table_req_t map_req_o,
    input  logic          map_rsp_valid_i,
    input  bx_table_rsp_t map_rsp_i,
    output logic          ring_valid_o,
    input  logic          ring_ready_i,
    output bx_table_req_t ring_req_o,
    input  logic          ring_rsp_valid_i,
    input  bx_table_rsp_t ring_rsp_i
);

  localparam int unsigned LINKS = CFG.links;
  localparam int unsigned LINK_INDEX_W = link_bits(CFG);

  typedef enum logic [1:0] {
    TARGET_CALIB,
    TARGET_MAP,
    TARGET_RING
  } table_target_e;

  table_target_e table_target_q;
  logic [LINK_INDEX_W-1:0] table_link_q;
  bx_table_req_t table_req_q;
  logic table_high_q;
  logic [31:0] calib_staging_q;

  logic in_ring_table;
  logic in_crystal_map;
  logic in_calib;
  logic [LINK_INDEX_W-1:0] calib_link_index;
  logic [15:0] word_address;
  logic stage_write;
  logic table_rsp_valid;
  bx_table_rsp_t table_rsp;

  // Decode the table windows
  assign in_ring_table = (address_i[23:11] == 13'h0008);
  assign in_crystal_map = (address_i[23:15] == 9'h001)
      && (32'(address_i[14:2]) < CFG.crystals_per_link);
  assign calib_link_index = LINK_INDEX_W'(address_i[23:16] - 8'h10);
  assign in_calib = (address_i[23:16] >= 8'h10) && (32'(address_i[23:16]) < 32'h10 + LINKS)
      && (32'(address_i[15:3]) < CFG.crystals_per_link);
  assign word_address = in_ring_table ? 16'(address_i[10:2]) : 16'(address_i[14:2]);

  // Refuse writes to a locked table, and calibration writes while a swap is pending
  // A calibration entry is 64 bits, so its low word waits in the staging register.
  assign hit_o = in_ring_table || in_crystal_map || in_calib;
  assign refused_o = in_calib ? swap_pending_i : locked_i;
  assign stage_write = in_calib && !address_i[2];
  assign launch_o = hit_o && !refused_o && !stage_write;

  // Load the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_target_q <= TARGET_CALIB;
      table_link_q <= '0;
      table_req_q <= '0;
      table_high_q <= 1'b0;
      calib_staging_q <= '0;
    end else if (write_i && hit_o && !refused_o) begin
      if (in_ring_table || in_crystal_map) begin
        table_target_q <= in_ring_table ? TARGET_RING : TARGET_MAP;
        table_req_q.write <= 1'b1;
        table_req_q.address <= word_address;
        table_req_q.data <= {32'd0, wdata_i};
      end else if (stage_write) begin
        calib_staging_q <= wdata_i;
      end else begin
        table_target_q <= TARGET_CALIB;
        table_link_q <= calib_link_index;
        table_req_q.write <= 1'b1;
        table_req_q.address <= 16'(address_i[15:3]);
        table_req_q.data <= {wdata_i, calib_staging_q};
      end
    end else if (read_i && hit_o) begin
      table_req_q.write <= 1'b0;
      table_req_q.data  <= '0;
      if (in_ring_table || in_crystal_map) begin
        table_target_q <= in_ring_table ? TARGET_RING : TARGET_MAP;
        table_req_q.address <= word_address;
        table_high_q <= 1'b0;
      end else begin
        table_target_q <= TARGET_CALIB;
        table_link_q <= calib_link_index;
        table_req_q.address <= 16'(address_i[15:3]);
        table_high_q <= address_i[2];
      end
    end
  end

  // Route the request to its table
  always_comb begin
    calib_valid_o = '0;
    calib_req_o = '0;
    map_valid_o = 1'b0;
    map_req_o = table_req_q;
    ring_valid_o = 1'b0;
    ring_req_o = table_req_q;
    for (int link = 0; link < LINKS; link++) begin
      calib_req_o[link] = table_req_q;
      calib_valid_o[link] = request_i && (table_target_q == TARGET_CALIB)
          && (table_link_q == LINK_INDEX_W'(link));
    end
    map_valid_o  = request_i && (table_target_q == TARGET_MAP);
    ring_valid_o = request_i && (table_target_q == TARGET_RING);
  end

  // Select the response of that table
  always_comb begin
    ready_o = 1'b0;
    table_rsp_valid = 1'b0;
    table_rsp = '0;
    unique case (table_target_q)
      TARGET_MAP: begin
        ready_o = map_ready_i;
        table_rsp_valid = map_rsp_valid_i;
        table_rsp = map_rsp_i;
      end
      TARGET_RING: begin
        ready_o = ring_ready_i;
        table_rsp_valid = ring_rsp_valid_i;
        table_rsp = ring_rsp_i;
      end
      default: begin
        ready_o = calib_ready_i[table_link_q];
        table_rsp_valid = calib_rsp_valid_i[table_link_q];
        table_rsp = calib_rsp_i[table_link_q];
      end
    endcase
  end

  // Return the addressed word, and a map entry in its low 16 bits
  always_comb begin
    read_data_o = table_high_q ? table_rsp.data[63:32] : table_rsp.data[31:0];
    if (table_target_q == TARGET_MAP) begin
      read_data_o = {16'd0, table_rsp.data[15:0]};
    end
  end

  assign rsp_valid_o = table_rsp_valid;
  assign rsp_write_o = table_req_q.write;

`ifndef SYNTHESIS
  // Table requests hold until accepted
  RequestHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_i && !ready_o |=> $stable(
      table_req_q
  ));
  DecodeOneWay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_i && read_i));

  // Cover points
  CoverCalibWriteRefused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_i && in_calib && swap_pending_i);
`endif

endmodule
