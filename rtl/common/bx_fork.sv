// Two-way stream fork with a FIFO per branch

module bx_fork #(
    parameter type item_t = logic [7:0],
    parameter int unsigned DEPTH = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  item_t in_item_i,

    output logic  a_valid_o,
    input  logic  a_ready_i,
    output item_t a_item_o,

    output logic  b_valid_o,
    input  logic  b_ready_i,
    output item_t b_item_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic a_in_ready;
  logic b_in_ready;
  logic [COUNT_W-1:0] a_count;
  logic [COUNT_W-1:0] b_count;

  // Transfer only when both branches can take the item
  assign in_ready_o = a_in_ready && b_in_ready;

  bx_fifo #(
      .item_t(item_t),
      .DEPTH (DEPTH)
  ) u_a_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i && b_in_ready),
      .in_ready_o (a_in_ready),
      .in_item_i  (in_item_i),
      .out_valid_o(a_valid_o),
      .out_ready_i(a_ready_i),
      .out_item_o (a_item_o),
      .count_o    (a_count)
  );

  bx_fifo #(
      .item_t(item_t),
      .DEPTH (DEPTH)
  ) u_b_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i && a_in_ready),
      .in_ready_o (b_in_ready),
      .in_item_i  (in_item_i),
      .out_valid_o(b_valid_o),
      .out_ready_i(b_ready_i),
      .out_item_o (b_item_o),
      .count_o    (b_count)
  );

`ifndef SYNTHESIS
  // Both branches see every item
  BothBranchesTake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (in_valid_i && in_ready_o) |-> (a_in_ready && b_in_ready));
  InputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_item_i
  ));
  CountsInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (32'(a_count) <= DEPTH) && (32'(b_count) <= DEPTH));
`endif

endmodule
