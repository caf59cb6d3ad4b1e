// Coincidence window buffer

module bx_window #(
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT,
    localparam int unsigned Depth = CFG.window_depth,
    localparam int unsigned IndexWidth = bx_pkg::window_bits(CFG),
    localparam int unsigned CountWidth = $clog2(CFG.window_depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               push_i,
    input bx_pkg::bx_single_t push_single_i,
    input logic               pop_i,

    output bx_pkg::bx_single_t [     Depth-1:0] entries_o,
    output logic               [IndexWidth-1:0] head_o,
    output logic               [IndexWidth-1:0] tail_o,
    output logic               [CountWidth-1:0] count_o
);

  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(Depth - 1);

  logic [IndexWidth-1:0] head_q;
  logic [IndexWidth-1:0] tail_q;
  logic [CountWidth-1:0] count_q;
  bx_pkg::bx_single_t [Depth-1:0] entries_q;

  // Move pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= (tail_q == LastIndex) ? '0 : tail_q + 1'b1;
      end
      if (pop_i) begin
        head_q <= (head_q == LastIndex) ? '0 : head_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
    end
  end

  // Write the tail slot
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (push_i && (tail_q == IndexWidth'(slot))) begin
        entries_q[slot] <= push_single_i;
      end
    end
  end

  assign entries_o = entries_q;
  assign head_o = head_q;
  assign tail_o = tail_q;
  assign count_o = count_q;

`ifndef SYNTHESIS
  NoPushWhenFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> count_q != CountWidth'(Depth));
  NoPopWhenEmpty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> count_q != '0);
  CountInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth));
  PointersAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q != '0 && count_q != CountWidth'(Depth) |-> head_q != tail_q);

  // Cover points
  CoverFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_q == CountWidth'(Depth));
  CoverPointerWrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_i && (tail_q == LastIndex));
`endif

endmodule
