// Simulation model of fakeregfile_32x46

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  logic [45:0] memory_q[32];

  // Write the masked bits on the rising write clock
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read on the rising read clock
  // The library defines no result for an edge without a read or for a read of the word written at the same edge,
  // so both give unknown data here. The collision test assumes that rclk and wclk are the same clock.
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) begin
      rdata_out <= memory_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
