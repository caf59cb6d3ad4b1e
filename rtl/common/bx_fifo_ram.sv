// RAM-backed FIFO

module bx_fifo_ram #(
    parameter type item_t = logic [7:0],
    parameter int unsigned DEPTH = 32,
    parameter bit PREFER_MACRO = 1'b0,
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

  // Items wait in the RAM and leave through two prefetch registers, which hide the read latency. An item that finds
  // the RAM empty skips it and goes straight to the prefetch registers.
  localparam int unsigned WIDTH = $bits(item_t);
  localparam int unsigned POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [POINTER_W-1:0] LAST_POINTER = POINTER_W'(DEPTH - 1);

  logic                  push;
  logic                  pop;
  logic  [          1:0] committed;
  logic                  room;
  logic                  bypass;
  logic                  ram_write;
  logic                  ram_read;
  logic  [  COUNT_W-1:0] count_d;
  logic  [  COUNT_W-1:0] count_q;
  logic                  full_q;
  logic  [  COUNT_W-1:0] stored_q;
  logic                  reading_q;
  logic  [          1:0] staged_q;
  logic  [          1:0] kept;
  logic  [          1:0] entering;
  logic  [POINTER_W-1:0] write_pointer_q;
  logic  [POINTER_W-1:0] read_pointer_q;
  logic  [    WIDTH-1:0] ram_rdata;
  item_t                 first_in;
  item_t                 head_q;
  item_t                 spare_q;

  // Handshakes
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Count the prefetch slots taken after this cycle
  // The count includes this cycle's pop, so out_ready_i reaches the macro read enable. Two prefetch registers then
  // keep reads back to back, where a registered ready would need a third.
  assign committed = staged_q + 2'(reading_q) - 2'(pop);
  assign room = (committed < 2'd2);

  // Steer the incoming item and start reads
  assign bypass = push && (stored_q == '0) && room;
  assign ram_write = push && !bypass;
  assign ram_read = (stored_q != '0) && room;
  assign count_d = count_q + COUNT_W'(push) - COUNT_W'(pop);

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      full_q <= 1'b0;
      stored_q <= '0;
      reading_q <= 1'b0;
      staged_q <= '0;
      write_pointer_q <= '0;
      read_pointer_q <= '0;
    end else begin
      count_q <= count_d;
      full_q <= (count_d == COUNT_W'(DEPTH));
      stored_q <= stored_q + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      reading_q <= ram_read;
      staged_q <= kept + entering;
      if (ram_write) begin
        write_pointer_q <= (write_pointer_q == LAST_POINTER) ? '0 : write_pointer_q + 1'b1;
      end
      if (ram_read) begin
        read_pointer_q <= (read_pointer_q == LAST_POINTER) ? '0 : read_pointer_q + 1'b1;
      end
    end
  end

  // Storage
  // The RAM needs no forwarding or read data copy, because a word is read at the earliest in the cycle after its write
  // and its data is taken in the cycle after the read.
  bx_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .PREFER_MACRO(PREFER_MACRO),
      .BARE_MACRO(1'b1)
  ) u_ram (
      .clk_i(clk_i),
      .write_i(ram_write),
      .write_address_i(write_pointer_q),
      .wdata_i(in_item_i),
      .read_i(ram_read),
      .read_address_i(read_pointer_q),
      .rdata_o(ram_rdata)
  );

  // Fill the prefetch registers in order
  // A RAM item and a bypassed item can arrive in the same cycle, and the RAM item is the older one.
  assign kept = staged_q - 2'(pop);
  assign entering = 2'(reading_q) + 2'(bypass);
  assign first_in = reading_q ? item_t'(ram_rdata) : in_item_i;

  always_ff @(posedge clk_i) begin
    if (kept == 2'd0) begin
      head_q <= first_in;
    end else if (pop) begin
      head_q <= spare_q;
    end
    if (kept == 2'd0) begin
      spare_q <= in_item_i;
    end else if (kept == 2'd1) begin
      spare_q <= first_in;
    end
  end

  // Outputs
  // Gate ready with the reset to keep it low in reset and high in the first cycle after.
  assign in_ready_o = rst_ni && !full_q;
  assign out_valid_o = (staged_q != 2'd0);
  assign out_item_o = head_q;
  assign count_o = count_q;

  if (DEPTH < 2) begin : g_depth_check
    $error("bx_fifo_ram needs DEPTH >= 2");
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
  NoOverflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o == (count_o != COUNT_W'(DEPTH)));
  NoUnderflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> count_o != '0);
  StageRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 3'(staged_q) + 3'(reading_q) <= 3'd2);
  CountsAgree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q == stored_q + COUNT_W'(staged_q) + COUNT_W'(reading_q));
  CountUp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && !pop |=> count_o == $past(
      count_o
  ) + 1'b1);
  CountDown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop && !push |=> count_o == $past(
      count_o
  ) - 1'b1);
  ReadDelivers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reading_q |=> out_valid_o);
  NoIdleHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_valid_o && (count_o != '0) |=> out_valid_o || reading_q);

  // Cover points
  CoverFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_q && in_valid_i);
  CoverBypass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bypass);
  CoverTwoEntering :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entering == 2'd2);
  CoverStreaming :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ram_read && ram_write && pop);
`endif

endmodule
