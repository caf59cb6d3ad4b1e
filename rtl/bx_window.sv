// Coincidence window buffer

module bx_window #(
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT,
    localparam int unsigned DEPTH = CFG.window_depth,
    localparam int unsigned INDEX_WIDTH = bx_pkg::window_bits(CFG),
    localparam int unsigned COUNT_WIDTH = $clog2(CFG.window_depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               push_i,
    input bx_pkg::bx_single_t push_single_i,
    input logic               pop_i,

    output bx_pkg::bx_single_t [      DEPTH-1:0] entries_o,
    output logic               [INDEX_WIDTH-1:0] head_o,
    output logic               [INDEX_WIDTH-1:0] tail_o,
    output logic               [COUNT_WIDTH-1:0] count_o
);

  localparam logic [INDEX_WIDTH-1:0] LAST_INDEX = INDEX_WIDTH'(DEPTH - 1);

  logic [INDEX_WIDTH-1:0] head_q;
  logic [INDEX_WIDTH-1:0] tail_q;
  logic [COUNT_WIDTH-1:0] count_q;
  bx_pkg::bx_single_t [DEPTH-1:0] entries_q;

  // Move pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= (tail_q == LAST_INDEX) ? '0 : tail_q + 1'b1;
      end
      if (pop_i) begin
        head_q <= (head_q == LAST_INDEX) ? '0 : head_q + 1'b1;
      end
      count_q <= count_q + COUNT_WIDTH'(push_i) - COUNT_WIDTH'(pop_i);
    end
  end

  // Write the tail slot
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (push_i && (tail_q == INDEX_WIDTH'(slot))) begin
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> count_q != COUNT_WIDTH'(DEPTH));
  NoPopWhenEmpty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> count_q != '0);
  CountInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= COUNT_WIDTH'(DEPTH));
  PointersAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q != '0 && count_q != COUNT_WIDTH'(DEPTH) |-> head_q != tail_q);

  // Cover points
  CoverFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_q == COUNT_WIDTH'(DEPTH));
  CoverPointerWrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_i && (tail_q == LAST_INDEX));
`endif

endmodule
