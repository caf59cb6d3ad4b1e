// Histogram merge proof harness

module hist_formal (
    input logic clk_i,
    input logic rst_ni,

    input logic                 in_valid_i,
    input bx_pkg::bx_bin_item_t in_item_i,
    input bx_pkg::bx_axi_rsp_t  axi_rsp_i
);

  localparam int unsigned MSHRS = 2;

  logic                            in_ready;
  bx_pkg::bx_axi_req_t             axi_req;
  logic                            done;
  logic                            error_event;
  bx_pkg::bx_counter_t [      2:0] counters;
  logic                            initial_cycle_q = 1'b1;
  logic                [MSHRS-1:0] reads_out_q = '0;
  logic                [      3:0] writes_out_q = '0;

  bx_hist #(
      .SETS(2),
      .WAYS(1),
      .MSHRS(MSHRS),
      .PENDING_DEPTH(2),
      .WRITE_DEPTH(2)
  ) u_hist (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(in_valid_i),
      .in_ready_o(in_ready),
      .in_item_i(in_item_i),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp_i),
      .done_o(done),
      .error_event_o(error_event),
      .counters_o(counters),
      .counter_clear_i(1'b0)
  );

  // Reset in the first cycle only
  always @(posedge clk_i) begin
    initial_cycle_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !initial_cycle_q);
  end

  // Four lines, so two sets of one way collide
  always_comb begin
    assume (in_item_i.address[39:7] == '0);
    assume (!in_item_i.close);
  end

  // Memory: read data only for reads outstanding, write responses only for writes sent
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (axi_req.ar_valid && axi_rsp_i.ar_ready) begin
        reads_out_q[axi_req.ar.id[0]] <= 1'b1;
      end
      if (axi_rsp_i.r_valid && axi_req.r_ready) begin
        reads_out_q[axi_rsp_i.r.id[0]] <= 1'b0;
      end
      writes_out_q <= writes_out_q + 4'(axi_req.aw_valid && axi_rsp_i.aw_ready)
          - 4'(axi_rsp_i.b_valid && axi_req.b_ready);
    end
  end

  always_comb begin
    assume (axi_rsp_i.r.id[4:1] == '0);
    if (axi_rsp_i.r_valid) begin
      assume (reads_out_q[axi_rsp_i.r.id[0]]);
      assume (axi_rsp_i.r.resp == 2'b00);
    end
    if (axi_rsp_i.b_valid) begin
      assume (writes_out_q != '0);
    end
  end

  // Stable input and read data while not accepted
  logic                 in_hold_q = 1'b0;
  bx_pkg::bx_bin_item_t in_item_q;
  logic                 read_hold_q = 1'b0;
  bx_pkg::bx_axi_r_t    read_q;

  always @(posedge clk_i) begin
    in_hold_q <= rst_ni && in_valid_i && !in_ready;
    in_item_q <= in_item_i;
    read_hold_q <= rst_ni && axi_rsp_i.r_valid && !axi_req.r_ready;
    read_q <= axi_rsp_i.r;
  end

  always_comb begin
    if (in_hold_q) begin
      assume (in_valid_i && (in_item_i == in_item_q));
    end
    if (read_hold_q) begin
      assume (axi_rsp_i.r_valid && (axi_rsp_i.r == read_q));
    end
  end

endmodule
