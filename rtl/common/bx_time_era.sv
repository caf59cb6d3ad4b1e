// Era of the time base

// Counts the wraps of timebase_i past 2^48 since the last reset cycle. The time base never steps backwards and one
// cycle's step lies below 2^48, so a wrap shows as a value below the one of the cycle before. era_o is the era of the
// timebase_i of this cycle. Every instance fed from the block's time base gives the same era for the same cycle,
// because each counts from the time base of the last reset cycle; a unit that registers the time base registers
// era_o with it.
module bx_time_era (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  bx_pkg::bx_time_t  timebase_i,
    output bx_pkg::bx_era_t   era_o
);

  import bx_pkg::*;

  bx_time_t previous_q;
  bx_era_t  era_q;

  // The previous time base follows the port through reset, so the first cycle after it compares with the last reset cycle
  always_ff @(posedge clk_i) begin
    previous_q <= timebase_i;
  end

  assign era_o = era_q + ERA_W'(timebase_i < previous_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      era_q <= '0;
    end else begin
      era_q <= era_o;
    end
  end

endmodule
