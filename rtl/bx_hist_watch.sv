// Histogram merge watch

module bx_hist_watch #(
    parameter int unsigned LINE_W = 35,
    parameter int unsigned COUNTERS = 16,
    parameter int unsigned COUNTER_W = 16,
    localparam int unsigned DATA_W = COUNTERS * COUNTER_W,
    localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS)
) (
    input logic clk_i,
    // The assertions sample the asynchronous reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Accepted increments and refills entering the pipeline
    input logic                       increment_i,
    input logic [         LINE_W-1:0] increment_line_i,
    input logic [COUNTER_INDEX_W-1:0] increment_counter_i,
    input logic                       refill_i,
    input logic [         LINE_W-1:0] refill_line_i,

    // Update stage
    input bx_hist_pkg::ram_kind_e              update_kind_i,
    input logic                   [DATA_W-1:0] old_delta_i
);

  import bx_hist_pkg::*;

  localparam logic [31:0] DELTA_MAX = 32'({COUNTER_W{1'b1}});

  logic [         LINE_W-1:0]                watch_line;
  logic [COUNTER_INDEX_W-1:0]                watch_counter;
  logic                                      watch_armed_q;
  logic [         LINE_W-1:0]                watch_line_q;
  logic [COUNTER_INDEX_W-1:0]                watch_counter_q;
  logic                                      in_watch;
  logic                                      in_watch_line;
  logic [                2:0]                counter_watch_q;
  logic [                2:0]                line_watch_q;
  logic [               31:0]                watch_in_q;
  logic [               31:0]                watch_line_adds_q;
  logic [               31:0]                watch_folded_q;
  logic [               31:0]                watch_delta_q;
  logic [               31:0]                watch_in_flight;
  logic [       COUNTERS-1:0][COUNTER_W-1:0] old_deltas;
  logic                                      watch_conserved;
  logic                                      watch_delta_ok;
  logic                                      watch_allocate_ok;

  // Watch the first counter incremented after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_armed_q <= 1'b0;
      watch_line_q <= '0;
      watch_counter_q <= '0;
    end else if (increment_i && !watch_armed_q) begin
      watch_armed_q <= 1'b1;
      watch_line_q <= increment_line_i;
      watch_counter_q <= increment_counter_i;
    end
  end

  assign watch_line = watch_armed_q ? watch_line_q : increment_line_i;
  assign watch_counter = watch_armed_q ? watch_counter_q : increment_counter_i;

  // Follow the watched line and counter through the three stages
  assign in_watch_line = (increment_i && (increment_line_i == watch_line)) || (refill_i && (refill_line_i == watch_line));
  assign in_watch = increment_i && (increment_line_i == watch_line) && (increment_counter_i == watch_counter);
  assign watch_in_flight = 32'(counter_watch_q[0]) + 32'(counter_watch_q[1]) + 32'(counter_watch_q[2]);
  assign old_deltas = old_delta_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_watch_q <= '0;
      line_watch_q <= '0;
      watch_in_q <= '0;
      watch_line_adds_q <= '0;
      watch_folded_q <= '0;
      watch_delta_q <= '0;
    end else begin
      counter_watch_q <= {counter_watch_q[1:0], in_watch};
      line_watch_q <= {line_watch_q[1:0], in_watch_line};
      watch_in_q <= watch_in_q + 32'(in_watch);
      if (counter_watch_q[2] && (update_kind_i == RAM_LINE)) begin
        watch_line_adds_q <= watch_line_adds_q + 32'd1;
      end
      if (line_watch_q[2] && (update_kind_i == RAM_ALLOCATE)) begin
        watch_delta_q <= 32'(counter_watch_q[2]);
      end else if (counter_watch_q[2] && (update_kind_i == RAM_DELTA)) begin
        watch_delta_q <= watch_delta_q + 32'd1;
      end else if (line_watch_q[2] && (update_kind_i == RAM_REFILL)) begin
        watch_folded_q <= watch_folded_q + watch_delta_q;
        watch_delta_q  <= '0;
      end
    end
  end

  // Every increment is counted once, in a line or in a delta
  assign watch_conserved = watch_in_q == watch_line_adds_q + watch_folded_q + watch_delta_q + watch_in_flight;
  assign watch_delta_ok = !(line_watch_q[2] && ((update_kind_i == RAM_REFILL)
      || (counter_watch_q[2] && (update_kind_i == RAM_DELTA))) && (watch_delta_q < DELTA_MAX))
      || (32'(old_deltas[watch_counter]) == watch_delta_q);
  assign watch_allocate_ok = !(line_watch_q[2] && (update_kind_i == RAM_ALLOCATE)) || (watch_delta_q == '0);

  MergeConserves :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_conserved);
  DeltaMatches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_delta_ok);
  AllocateFresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_allocate_ok);

endmodule
