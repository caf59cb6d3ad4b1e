// Sinogram index and counter address pipeline

module bx_lor_index
  import bx_pkg::*;
#(
    localparam int unsigned PLANE_VIEW_W = 31,
    localparam int unsigned RADIAL_W = 12
) (
    input logic clk_i,
    input logic rst_ni,

    input logic advance_i,

    input logic                               in_valid_i,
    input bx_record_item_t                    in_record_i,
    input logic            [PLANE_VIEW_W-1:0] in_plane_view_i,
    input logic            [    RADIAL_W-1:0] in_radial_i,

    input logic     [ RADIAL_W-1:0] radial_bins_i,
    input logic     [TOF_BIN_W-1:0] tof_bins_i,
    input bx_addr_t                 hist_base_prompt_i,
    input bx_addr_t                 hist_base_delayed_i,

    output logic            out_valid_o,
    output bx_record_item_t out_record_o,
    output bx_addr_t        out_address_o
);

  // The index only matters modulo 2^39, because the address doubles it modulo 2^40.
  localparam int unsigned INDEX_W = ADDR_W - 1;
  localparam int unsigned PIECE_W = 16;

  // Shift the stage valid bits
  localparam int unsigned STAGES = 5;
  logic [STAGES:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (advance_i) begin
      valid_q <= {valid_q[STAGES-1:1], in_valid_i};
    end
  end

  // Stage 1: multiply by the radial bins
  bx_record_item_t                                     record1_q;
  logic            [             PIECE_W+RADIAL_W-1:0] radial_low1_q;
  logic            [PLANE_VIEW_W-PIECE_W+RADIAL_W-1:0] radial_high1_q;
  logic            [                     RADIAL_W-1:0] radial1_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      record1_q <= in_record_i;
      radial_low1_q <= in_plane_view_i[PIECE_W-1:0] * radial_bins_i;
      radial_high1_q <= in_plane_view_i[PLANE_VIEW_W-1:PIECE_W] * radial_bins_i;
      radial1_q <= in_radial_i;
    end
  end

  // Stage 2: add the radial bin
  bx_record_item_t               record2_q;
  logic            [INDEX_W-1:0] sinogram2_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      record2_q <= record1_q;
      sinogram2_q <= INDEX_W'(radial_low1_q) + (INDEX_W'(radial_high1_q) << PIECE_W) +
          INDEX_W'(radial1_q);
    end
  end

  // Stage 3: multiply by the TOF bins
  bx_record_item_t                                   record3_q;
  logic            [          PIECE_W+TOF_BIN_W-1:0] tof_low3_q;
  logic            [          PIECE_W+TOF_BIN_W-1:0] tof_middle3_q;
  logic            [INDEX_W-2*PIECE_W+TOF_BIN_W-1:0] tof_high3_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      record3_q <= record2_q;
      tof_low3_q <= sinogram2_q[PIECE_W-1:0] * tof_bins_i;
      tof_middle3_q <= sinogram2_q[2*PIECE_W-1:PIECE_W] * tof_bins_i;
      tof_high3_q <= sinogram2_q[INDEX_W-1:2*PIECE_W] * tof_bins_i;
    end
  end

  // Stage 4: add the TOF bin, pick the class base
  bx_record_item_t               record4_q;
  logic            [INDEX_W-1:0] index4_q;
  bx_addr_t                      base4_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      record4_q <= record3_q;
      index4_q <= INDEX_W'(tof_low3_q) + (INDEX_W'(tof_middle3_q) << PIECE_W) +
          (INDEX_W'(tof_high3_q) << (2 * PIECE_W)) + INDEX_W'(record3_q.tof_bin);
      base4_q <= (record3_q.pair_class == CLASS_DELAYED) ? hist_base_delayed_i : hist_base_prompt_i;
    end
  end

  // Stage 5: counter address
  bx_record_item_t record5_q;
  bx_addr_t        address5_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      record5_q  <= record4_q;
      address5_q <= (record4_q.kind == ITEM_SINGLE) ? base4_q + {index4_q, 1'b0} : '0;
    end
  end

  assign out_valid_o   = valid_q[STAGES];
  assign out_record_o  = record5_q;
  assign out_address_o = address5_q;

`ifndef SYNTHESIS
  OutputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !advance_i |=> out_valid_o && $stable(
      out_record_o
  ) && $stable(
      out_address_o
  ));
`endif

endmodule
