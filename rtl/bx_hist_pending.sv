// Histogram write-back pending table

module bx_hist_pending #(
    parameter  int unsigned DEPTH   = 32,
    parameter  int unsigned LINE_W  = 35,
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Push at the lookup stage when a victim is written back
    input logic              push_i,
    input logic [LINE_W-1:0] push_line_i,

    // Retire the oldest on its write response
    input  logic               pop_i,
    output logic [INDEX_W-1:0] head_o,

    // Parallel compare, leaving out the entry retired this cycle
    input  logic [ LINE_W-1:0] lookup_line_i,
    output logic               match_o,
    output logic [INDEX_W-1:0] match_index_o,

    output logic [COUNT_W-1:0] count_o
);

  logic [  DEPTH-1:0]             valid_q;
  logic [  DEPTH-1:0][LINE_W-1:0] line_q;
  logic [INDEX_W-1:0]             head_q;
  logic [INDEX_W-1:0]             tail_q;
  logic [COUNT_W-1:0]             count_q;
  logic [  DEPTH-1:0]             match;

  // Compare every pending line
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      match[i] = valid_q[i] && (line_q[i] == lookup_line_i) && !(pop_i && (head_q == INDEX_W'(i)));
    end
  end

  assign match_o = |match;

  always_comb begin
    match_index_o = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (match[i]) begin
        match_index_o = match_index_o | INDEX_W'(i);
      end
    end
  end

  assign head_o  = head_q;
  assign count_o = count_q;

  // Pointers, count and valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (push_i && (tail_q == INDEX_W'(i))) begin
          valid_q[i] <= 1'b1;
        end else if (pop_i && (head_q == INDEX_W'(i))) begin
          valid_q[i] <= 1'b0;
        end
      end
      if (push_i) begin
        tail_q <= (tail_q == INDEX_W'(DEPTH - 1)) ? '0 : tail_q + INDEX_W'(1);
      end
      if (pop_i) begin
        head_q <= (head_q == INDEX_W'(DEPTH - 1)) ? '0 : head_q + INDEX_W'(1);
      end
      count_q <= count_q + COUNT_W'(push_i) - COUNT_W'(pop_i);
    end
  end

  // Pending lines
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (push_i && (tail_q == INDEX_W'(i))) begin
        line_q[i] <= push_line_i;
      end
    end
  end

`ifndef SYNTHESIS
  NoOverflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> count_q != COUNT_W'(DEPTH) || pop_i);
  ResponseExpected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> count_q != '0);
  logic duplicate;
  always_comb begin
    duplicate = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      duplicate = duplicate || (valid_q[i] && (line_q[i] == push_line_i));
    end
  end
  OneWriteBackPerLine :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !duplicate);
  OneMatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(match));

  // Cover points
  CoverPendingFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_q == COUNT_W'(DEPTH));
  CoverLookupMatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) match_o);
`endif

endmodule
