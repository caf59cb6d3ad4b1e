// Statistics dump burst commands

module bx_stats_burst
  import bx_pkg::*;
#(
    parameter  int unsigned BEATS   = 64,
    localparam int unsigned BEATS_W = $clog2(BEATS + 1)
) (
    input logic clk_i,
    // The assertions sample the reset in their disable condition, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic     start_i,
    // Bits 4:0 of the base are zero by register definition
    /* verilator lint_off UNUSEDSIGNAL */
    input bx_addr_t base_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic           cmd_valid_o,
    input  logic           cmd_ready_i,
    output bx_addr_t       cmd_address_o,
    output logic     [3:0] cmd_len_o,
    output logic           cmd_final_o,
    output logic           busy_o
);

  localparam int unsigned BEAT_ADDRESS_W = ADDR_W - 5;
  localparam int unsigned PAGE_BEATS = 128;
  localparam int unsigned MAX_BURST = 16;

  logic [BEAT_ADDRESS_W-1:0] next_beat_q;
  logic [       BEATS_W-1:0] remaining_q;
  logic                      cmd_valid_q;
  logic [BEAT_ADDRESS_W-1:0] cmd_beat_q;
  logic [               3:0] cmd_len_q;
  logic                      cmd_final_q;
  logic                      load;
  logic [               7:0] page_room;
  logic [               4:0] length;

  // Size the next burst: 16 beats, the rest of the dump or the rest of the 4 KiB page
  assign page_room = 8'(PAGE_BEATS) - 8'(next_beat_q[6:0]);

  always_comb begin
    length = 5'(MAX_BURST);
    if (remaining_q < BEATS_W'(MAX_BURST)) begin
      length = 5'(remaining_q);
    end
    if (8'(length) > page_room) begin
      length = 5'(page_room);
    end
  end

  assign load = (remaining_q != '0) && (!cmd_valid_q || cmd_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      cmd_valid_q <= 1'b0;
    end else begin
      if (start_i) begin
        remaining_q <= BEATS_W'(BEATS);
      end else if (load) begin
        remaining_q <= remaining_q - BEATS_W'(length);
      end
      if (load) begin
        cmd_valid_q <= 1'b1;
      end else if (cmd_ready_i) begin
        cmd_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      next_beat_q <= base_i[ADDR_W-1:5];
    end else if (load) begin
      next_beat_q <= next_beat_q + BEAT_ADDRESS_W'(length);
    end
    if (load) begin
      cmd_beat_q  <= next_beat_q;
      cmd_len_q   <= 4'(length - 5'd1);
      cmd_final_q <= (remaining_q == BEATS_W'(length));
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_address_o = {cmd_beat_q, 5'b0};
  assign cmd_len_o = cmd_len_q;
  assign cmd_final_o = cmd_final_q;
  assign busy_o = cmd_valid_q || (remaining_q != '0);

`ifndef SYNTHESIS
  CommandHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(
      cmd_address_o
  ) && $stable(
      cmd_len_o
  ) && $stable(
      cmd_final_o
  ));
  NoPageCrossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_o |-> 32'(cmd_address_o[11:5]) + 32'(cmd_len_o) < PAGE_BEATS);
  StartWhenIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);
  BurstNotEmpty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> length != '0);

  // Cover points
  CoverPageSplit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load && (8'(length) == page_room) && (remaining_q > BEATS_W'(length)));
`endif

endmodule
