// Era of the time base

module bx_time_era (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  bx_pkg::bx_time_t  timebase_i,
    output bx_pkg::bx_era_t   era_o
);

  import bx_pkg::*;

  bx_time_t previous_q;
  bx_era_t  era_q;

  // Follow the port through reset too
  // Every instance then counts from the time base of the last reset cycle and gives the same era in the same cycle. A
  // unit that registers the time base must register era_o with it.
  always_ff @(posedge clk_i) begin
    previous_q <= timebase_i;
  end

  // Count a value below the one before as a wrap, because one cycle's step lies below 2^48
  assign era_o = era_q + ERA_W'(timebase_i < previous_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      era_q <= '0;
    end else begin
      era_q <= era_o;
    end
  end

endmodule
