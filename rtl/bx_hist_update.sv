// Histogram line update

module bx_hist_update #(
    parameter  int unsigned COUNTERS  = 16,
    parameter  int unsigned COUNTER_W = 16,
    localparam int unsigned LINE_BITS = COUNTERS * COUNTER_W,
    localparam int unsigned INDEX_W   = $clog2(COUNTERS)
) (
    // Operation
    input logic               increment_i,
    input logic               allocate_i,
    input logic               refill_i,
    input logic [INDEX_W-1:0] counter_i,

    // Old line or delta, and returned data
    input logic [LINE_BITS-1:0] old_i,
    input logic [LINE_BITS-1:0] delta_i,
    input logic [LINE_BITS-1:0] data_i,

    output logic [LINE_BITS-1:0]                new_o,
    output logic [ COUNTERS-1:0][COUNTER_W-1:0] excess_o
);

  localparam logic [COUNTER_W-1:0] COUNTER_MAX = '1;

  logic [COUNTERS-1:0][COUNTER_W-1:0] old_counters;
  logic [COUNTERS-1:0][COUNTER_W-1:0] delta_counters;
  logic [COUNTERS-1:0][COUNTER_W-1:0] data_counters;
  logic [COUNTERS-1:0][COUNTER_W-1:0] new_counters;

  assign old_counters   = old_i;
  assign delta_counters = delta_i;
  assign data_counters  = data_i;

  always_comb begin
    for (int unsigned i = 0; i < COUNTERS; i++) begin
      logic [COUNTER_W:0] sum;
      sum = {1'b0, data_counters[i]} + {1'b0, delta_counters[i]};
      new_counters[i] = old_counters[i];
      excess_o[i] = '0;

      // Add one to the chosen counter, stopping at the maximum
      if (increment_i && (counter_i == INDEX_W'(i))) begin
        if (old_counters[i] == COUNTER_MAX) begin
          excess_o[i] = COUNTER_W'(1);
        end else begin
          new_counters[i] = old_counters[i] + COUNTER_W'(1);
        end
      end

      // Start a delta line at one
      if (allocate_i) begin
        new_counters[i] = (counter_i == INDEX_W'(i)) ? COUNTER_W'(1) : '0;
      end

      // Fold the deltas into the returned line
      if (refill_i) begin
        if (sum[COUNTER_W]) begin
          new_counters[i] = COUNTER_MAX;
          excess_o[i] = sum[COUNTER_W-1:0] + COUNTER_W'(1);
        end else begin
          new_counters[i] = sum[COUNTER_W-1:0];
        end
      end
    end
  end

  assign new_o = new_counters;

endmodule
