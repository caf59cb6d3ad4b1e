// Histogram merge proof harness

module hist_formal #(
    parameter int unsigned SETS = 2,
    parameter int unsigned WAYS = 1,
    parameter int unsigned MSHRS = 2,
    parameter int unsigned PENDING_DEPTH = 2,
    parameter int unsigned WRITE_DEPTH = 2,
    parameter int unsigned BIN_COUNTER_W = 2,
    parameter int unsigned COUNTERS = 2,
    parameter int unsigned ADDRESS_W = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 in_valid_i,
    input bx_pkg::bx_bin_item_t in_item_i,
    input bx_pkg::bx_axi_rsp_t  axi_rsp_i
);

  logic                      in_ready;
  bx_pkg::bx_axi_req_t       axi_req;
  logic                      done;
  logic                      error_event;
  bx_pkg::bx_counter_t [2:0] counters;
  logic                      initial_cycle_q = 1'b1;

  // Default build with the proof sizes
  localparam bx_pkg::bx_cfg_t CFG = '{
      links: bx_pkg::BX_CFG_DEFAULT.links,
      crystals_per_link: bx_pkg::BX_CFG_DEFAULT.crystals_per_link,
      window_depth: bx_pkg::BX_CFG_DEFAULT.window_depth,
      tof_bins_max: bx_pkg::BX_CFG_DEFAULT.tof_bins_max,
      delay_depth: bx_pkg::BX_CFG_DEFAULT.delay_depth,
      hist_sets: SETS,
      hist_ways: WAYS,
      hist_mshrs: MSHRS,
      hist_pending_depth: PENDING_DEPTH,
      hist_write_depth: WRITE_DEPTH
  };

  bx_hist #(
      .CFG(CFG),
      .BIN_COUNTER_W(BIN_COUNTER_W),
      .COUNTERS(COUNTERS),
      .ADDRESS_W(ADDRESS_W)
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

  // The write responses can be no more than the pending table and the write queue hold. The victim check reads
  // the write-back queue input inside the block.
  hist_check #(
      .BIN_COUNTER_W(BIN_COUNTER_W),
      .COUNTERS(COUNTERS),
      .ADDRESS_W(ADDRESS_W),
      .MSHRS(MSHRS),
      .WRITES_W($clog2(PENDING_DEPTH + WRITE_DEPTH + 2))
  ) u_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(in_valid_i),
      .in_ready_i(in_ready),
      .in_item_i(in_item_i),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp_i),
      .done_i(done),
      .push_i(u_hist.write_push),
      .push_line_i(u_hist.write_push_line),
      .push_data_i(u_hist.write_push_data)
  );

  // Reset in the first cycle only
  always @(posedge clk_i) begin
    initial_cycle_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !initial_cycle_q);
  end

  // Hold the close flag and the address bits the block reads until the item is accepted
  logic                 in_hold_q = 1'b0;
  logic [ADDRESS_W-1:1] in_address_q;
  logic                 in_close_q;

  always @(posedge clk_i) begin
    in_hold_q <= rst_ni && in_valid_i && !in_ready;
    in_address_q <= in_item_i.address[ADDRESS_W-1:1];
    in_close_q <= in_item_i.close;
  end

  always_comb begin
    if (in_hold_q) begin
      assume (in_valid_i && (in_item_i.address[ADDRESS_W-1:1] == in_address_q) && (in_item_i.close == in_close_q));
    end
  end


endmodule
