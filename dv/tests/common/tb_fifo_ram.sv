// RAM-backed FIFO testbench harness

module tb_fifo_ram #(
    parameter  int unsigned WIDTH        = 8,
    parameter  int unsigned DEPTH        = 8,
    parameter  bit          PREFER_MACRO = 1'b0,
    localparam int unsigned COUNT_W      = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  logic [  WIDTH-1:0] in_item_i,
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output logic [  WIDTH-1:0] out_item_o,
    output logic [COUNT_W-1:0] count_o
);

  bx_fifo_ram #(
      .item_t      (logic [WIDTH-1:0]),
      .DEPTH       (DEPTH),
      .PREFER_MACRO(PREFER_MACRO)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_item_i  (in_item_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_item_o (out_item_o),
      .count_o    (count_o)
  );

endmodule
