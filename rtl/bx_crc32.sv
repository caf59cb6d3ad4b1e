// CRC-32 over 64-bit words

module bx_crc32 (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        start_i,
    input  logic        update_i,
    input  logic [63:0] data_i,
    output logic [31:0] crc_o
);

  localparam logic [31:0] POLYNOMIAL = 32'hEDB8_8320;
  localparam logic [31:0] INITIAL = 32'hFFFF_FFFF;

  logic [31:0] remainder_q;
  logic [31:0] seed;

  // Fold one word in, bit 0 first
  function automatic logic [31:0] fold_word(logic [31:0] remainder, logic [63:0] data);
    logic [31:0] state;
    logic feedback;
    state = remainder;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      feedback = state[0] ^ data[bit_index];
      state = (state >> 1) ^ (feedback ? POLYNOMIAL : 32'h0);
    end
    return state;
  endfunction

  // Restart on the first word of a message
  assign seed = start_i ? INITIAL : remainder_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remainder_q <= INITIAL;
    end else if (update_i) begin
      remainder_q <= fold_word(seed, data_i);
    end
  end

  assign crc_o = ~remainder_q;

endmodule
