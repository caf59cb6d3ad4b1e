// Histogram write-back channel

module bx_hist_write #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned LINE_W  = 35,
    parameter  int unsigned DATA_W  = 256,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Victims from the update stage
    input logic              push_i,
    input logic [LINE_W-1:0] push_line_i,
    input logic [DATA_W-1:0] push_data_i,

    output logic [COUNT_W-1:0] count_o,
    output logic               busy_o,
    output logic               sent_o,

    // Write address and data channels
    output logic              address_valid_o,
    input  logic              address_ready_i,
    output logic              data_valid_o,
    input  logic              data_ready_i,
    output logic [LINE_W-1:0] line_o,
    output logic [DATA_W-1:0] data_o
);

  typedef struct packed {
    logic [LINE_W-1:0] line;
    logic [DATA_W-1:0] data;
  } write_back_t;

  write_back_t write_in;
  write_back_t write_head;
  logic        write_valid;
  logic        write_ready;
  logic        write_pop;
  logic        address_done_q;
  logic        data_done_q;

  // Queue of victims not yet sent
  assign write_in = '{line: push_line_i, data: push_data_i};

  bx_fifo #(
      .item_t(write_back_t),
      .DEPTH (DEPTH)
  ) u_write_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(push_i),
      .in_ready_o(write_ready),
      .in_item_i(write_in),
      .out_valid_o(write_valid),
      .out_ready_i(write_pop),
      .out_item_o(write_head),
      .count_o(count_o)
  );

  assign busy_o = write_valid;
  assign sent_o = write_pop;

  // Send address and data independently, pop when both are taken
  assign address_valid_o = write_valid && !address_done_q;
  assign data_valid_o = write_valid && !data_done_q;
  assign write_pop = write_valid && (address_done_q || address_ready_i) && (data_done_q || data_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_done_q <= 1'b0;
      data_done_q <= 1'b0;
    end else if (write_pop) begin
      address_done_q <= 1'b0;
      data_done_q <= 1'b0;
    end else begin
      address_done_q <= address_done_q || (address_valid_o && address_ready_i);
      data_done_q <= data_done_q || (data_valid_o && data_ready_i);
    end
  end

  assign line_o = write_head.line;
  assign data_o = write_head.data;

`ifndef SYNTHESIS
  // The credits of the lookup stage keep the queue from filling
  WriteQueueRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> write_ready);
`endif

endmodule
