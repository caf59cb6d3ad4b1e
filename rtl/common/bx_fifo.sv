// Synchronous FIFO

module bx_fifo #(
    parameter type item_t = logic [7:0],
    parameter int unsigned DEPTH = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                in_valid_i,
    output logic                in_ready_o,
    input  item_t               in_item_i,
    output logic                out_valid_o,
    input  logic                out_ready_i,
    output item_t               out_item_o,
    output logic  [COUNT_W-1:0] count_o
);

  // The oldest entry sits in an output register, the others in a ring of DEPTH - 1 entries.
  localparam int unsigned RING_DEPTH = DEPTH - 1;
  localparam int unsigned POINTER_W = (RING_DEPTH > 1) ? $clog2(RING_DEPTH) : 1;
  localparam logic [POINTER_W-1:0] LAST_POINTER = POINTER_W'(RING_DEPTH - 1);

  logic                   push;
  logic                   pop;
  logic                   ring_empty;
  logic                   bypass;
  logic                   ring_write;
  logic                   ring_read;
  logic  [   COUNT_W-1:0] count_d;
  logic  [   COUNT_W-1:0] count_q;
  logic                   full_q;
  logic                   head_valid_q;
  item_t                  head_q;
  item_t [RING_DEPTH-1:0] ring_q;
  logic  [ POINTER_W-1:0] write_pointer_q;
  logic  [ POINTER_W-1:0] read_pointer_q;

  // Handshakes
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Steer the incoming item
  assign ring_empty = (count_q <= COUNT_W'(1));
  assign bypass = push && ring_empty && (!head_valid_q || pop);
  assign ring_write = push && !bypass;
  assign ring_read = pop && !ring_empty;
  assign count_d = count_q + COUNT_W'(push) - COUNT_W'(pop);

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      full_q <= 1'b0;
      head_valid_q <= 1'b0;
      write_pointer_q <= '0;
      read_pointer_q <= '0;
    end else begin
      count_q <= count_d;
      full_q <= (count_d == COUNT_W'(DEPTH));
      head_valid_q <= ring_read || bypass || (head_valid_q && !pop);
      if (ring_write) begin
        write_pointer_q <= (write_pointer_q == LAST_POINTER) ? '0 : write_pointer_q + 1'b1;
      end
      if (ring_read) begin
        read_pointer_q <= (read_pointer_q == LAST_POINTER) ? '0 : read_pointer_q + 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < RING_DEPTH; i++) begin
      if (ring_write && (write_pointer_q == POINTER_W'(i))) begin
        ring_q[i] <= in_item_i;
      end
    end
    if (ring_read) begin
      head_q <= ring_q[read_pointer_q];
    end else if (bypass) begin
      head_q <= in_item_i;
    end
  end

  // Outputs
  // Gate ready with the reset to keep it low in reset and high in the first cycle after.
  // A full FIFO refuses a push even in a cycle that pops, so ready never depends on out_ready_i.
  assign in_ready_o = rst_ni && !full_q;
  assign out_valid_o = head_valid_q;
  assign out_item_o = head_q;
  assign count_o = count_q;

  if (DEPTH < 2) begin : g_depth_check
    $error("bx_fifo needs DEPTH >= 2");
  end

`ifndef SYNTHESIS
  OutputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_item_o
  ));
  if (DEPTH + 1 < 2 ** COUNT_W) begin : g_count_check
    CountRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= COUNT_W'(DEPTH));
  end
  ValidMatchesCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (count_o != '0));
  ReadyMatchesCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o == (count_o != COUNT_W'(DEPTH)));
  CountUp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && !pop |=> count_o == $past(
      count_o
  ) + 1'b1);
  CountDown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop && !push |=> count_o == $past(
      count_o
  ) - 1'b1);

  // Cover points
  CoverFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_q && in_valid_i);
  CoverBypass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bypass);
`endif

endmodule
