// TOF width reciprocal

module bx_lor_recip #(
    parameter int unsigned WIDTH_W = 10,
    parameter int unsigned FRACTION_BITS = 16,
    localparam int unsigned QUOTIENT_W = FRACTION_BITS + 1,
    localparam int unsigned STEP_W = $clog2(QUOTIENT_W + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [WIDTH_W-1:0] width_i,

    output logic                  ready_o,
    output logic [QUOTIENT_W-1:0] reciprocal_o
);

  // Restoring division of 2^FRACTION_BITS by the width, one quotient bit per cycle. It restarts whenever the width
  // differs from the one it last divided by, and ready_o stays low until the new quotient is complete.
  logic [WIDTH_W-1:0] divisor_q;
  logic [WIDTH_W-1:0] remainder_q;
  logic [QUOTIENT_W-1:0] quotient_q;
  logic [STEP_W-1:0] steps_q;
  logic busy_q;
  logic start;

  // Shift in the next dividend bit
  logic [WIDTH_W:0] shifted;
  logic [WIDTH_W:0] difference;
  logic fits;

  assign start = !busy_q && (width_i != divisor_q);
  assign shifted = {remainder_q[WIDTH_W-1:0], (steps_q == STEP_W'(QUOTIENT_W))};
  assign difference = shifted - {1'b0, divisor_q};
  assign fits = (shifted >= {1'b0, divisor_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      divisor_q <= '0;
      remainder_q <= '0;
      quotient_q <= '0;
      steps_q <= STEP_W'(QUOTIENT_W);
      busy_q <= 1'b0;
    end else if (start) begin
      divisor_q <= width_i;
      remainder_q <= '0;
      quotient_q <= '0;
      steps_q <= STEP_W'(QUOTIENT_W);
      busy_q <= 1'b1;
    end else if (busy_q) begin
      remainder_q <= WIDTH_W'(fits ? difference : shifted);
      quotient_q <= {quotient_q[QUOTIENT_W-2:0], fits};
      steps_q <= steps_q - 1'b1;
      busy_q <= (steps_q != STEP_W'(1));
    end
  end

  assign ready_o = !busy_q && !start;
  assign reciprocal_o = quotient_q;

`ifndef SYNTHESIS
  StepsBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) steps_q <= STEP_W'(QUOTIENT_W));
  ReadyHolds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o |=> $stable(reciprocal_o));
`endif

endmodule
