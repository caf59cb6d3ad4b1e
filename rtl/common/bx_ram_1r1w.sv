// One-read one-write RAM

module bx_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 write_i,
    input  logic [ADDRESS_W-1:0] write_address_i,
    input  logic [    WIDTH-1:0] wdata_i,
    input  logic                 read_i,
    input  logic [ADDRESS_W-1:0] read_address_i,
    output logic [    WIDTH-1:0] rdata_o
);

  // A read of the address written in the same cycle returns the old word, and rdata_o holds between reads.

`ifdef BX_FAKERAM
  localparam int unsigned ARRAY_MAX_BITS = 4096;
  localparam bit USE_FLOPS = (WIDTH * DEPTH) > ARRAY_MAX_BITS;
`else
  localparam bit USE_FLOPS = 1'b0;
`endif

  logic [WIDTH-1:0] rdata_q;

  // Behavioural array
  if (!USE_FLOPS) begin : g_array
    logic [WIDTH-1:0] memory_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        memory_q[write_address_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        rdata_q <= memory_q[read_address_i];
      end
    end
  end

  // Flop array
  // The platform has no two-port macro with timing views, so a large array is built from flops that the flow does
  // not treat as a memory.
  if (USE_FLOPS) begin : g_flops
    logic [DEPTH-1:0][WIDTH-1:0] storage_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (write_i && (write_address_i == ADDRESS_W'(i))) begin
          storage_q[i] <= wdata_i;
        end
      end
      if (read_i) begin
        rdata_q <= storage_q[read_address_i];
      end
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  if (DEPTH < 2 ** ADDRESS_W) begin : g_range_check
    WriteInRange :
    assert property (@(posedge clk_i) write_i |-> write_address_i <= ADDRESS_W'(DEPTH - 1));
    ReadInRange :
    assert property (@(posedge clk_i) read_i |-> read_address_i <= ADDRESS_W'(DEPTH - 1));
  end
`endif

endmodule
