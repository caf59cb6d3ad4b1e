// Reset synchronizer

module bx_reset_sync #(
    parameter int unsigned COPIES = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic [COPIES-1:0] rst_no
);

  logic first_stage_q;

  // Assert at once, release after two edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_stage_q <= 1'b0;
    end else begin
      first_stage_q <= 1'b1;
    end
  end

  // Second stage, one flop per copy
  // Every copy is kept, because synthesis would otherwise merge the copies into one flop and one reset tree. The
  // copies share the first stage, so they all leave reset on the same edge.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    logic last_stage_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_stage_q <= 1'b0;
      end else begin
        last_stage_q <= first_stage_q;
      end
    end

    assign rst_no[copy] = last_stage_q;
  end

`ifndef SYNTHESIS
  StagesInOrder :
  assert property (@(posedge clk_i) |rst_no |-> first_stage_q);
  TwoEdgeRelease :
  assert property (@(posedge clk_i) $rose(rst_no[0]) |-> $past(first_stage_q));
  CopiesEqual :
  assert property (@(posedge clk_i) rst_no == {COPIES{rst_no[0]}});
`endif

endmodule
