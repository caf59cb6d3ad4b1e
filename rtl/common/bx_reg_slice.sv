// Register slice

module bx_reg_slice #(
    parameter type item_t = logic [7:0]
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  item_t in_item_i,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output item_t out_item_o
);

  logic  push;
  logic  pop;
  logic  main_free;
  logic  main_valid_q;
  logic  skid_valid_q;
  item_t main_q;
  item_t skid_q;

  // Handshakes
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign main_free = !main_valid_q || pop;

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (main_free) begin
      main_valid_q <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;
    end
  end

  // Data
  always_ff @(posedge clk_i) begin
    if (main_free) begin
      main_q <= skid_valid_q ? skid_q : in_item_i;
    end
    if (push && !main_free) begin
      skid_q <= in_item_i;
    end
  end

  // Outputs
  // Gate ready with the reset to keep it low in reset and high in the first cycle after.
  assign in_ready_o  = rst_ni && !skid_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_item_o  = main_q;

`ifndef SYNTHESIS
  OutputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_item_o
  ));
  SkidBehindMain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> main_valid_q);
  SkidOnStall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && out_valid_o && !out_ready_i |=> !in_ready_o);

  // Cover points
  CoverSkid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q);
`endif

endmodule
