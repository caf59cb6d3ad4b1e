// Simulation model of fakeram7_2048x39

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] memory_q[2048];

  // Read the old word on every access and hold the output while disabled
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory_q[addr_in] <= wd_in;
      end
      rd_out <= memory_q[addr_in];
    end
  end

endmodule
