// Histogram testbench harness

module tb_hist #(
    parameter int unsigned SETS = 16,
    parameter int unsigned WAYS = 4,
    parameter int unsigned MSHRS = 32,
    parameter int unsigned PENDING_DEPTH = 32,
    parameter int unsigned WRITE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic        in_valid,
    output logic        in_ready,
    input  logic        in_close,
    input  logic        in_class,
    input  logic [39:0] in_address,

    output logic         m_axi_hist_awvalid,
    input  logic         m_axi_hist_awready,
    output logic [  4:0] m_axi_hist_awid,
    output logic [ 39:0] m_axi_hist_awaddr,
    output logic [  7:0] m_axi_hist_awlen,
    output logic [  2:0] m_axi_hist_awsize,
    output logic [  1:0] m_axi_hist_awburst,
    output logic         m_axi_hist_wvalid,
    input  logic         m_axi_hist_wready,
    output logic [255:0] m_axi_hist_wdata,
    output logic [ 31:0] m_axi_hist_wstrb,
    output logic         m_axi_hist_wlast,
    input  logic         m_axi_hist_bvalid,
    output logic         m_axi_hist_bready,
    input  logic [  4:0] m_axi_hist_bid,
    input  logic [  1:0] m_axi_hist_bresp,
    output logic         m_axi_hist_arvalid,
    input  logic         m_axi_hist_arready,
    output logic [  4:0] m_axi_hist_arid,
    output logic [ 39:0] m_axi_hist_araddr,
    output logic [  7:0] m_axi_hist_arlen,
    output logic [  2:0] m_axi_hist_arsize,
    output logic [  1:0] m_axi_hist_arburst,
    input  logic         m_axi_hist_rvalid,
    output logic         m_axi_hist_rready,
    input  logic [  4:0] m_axi_hist_rid,
    input  logic [255:0] m_axi_hist_rdata,
    input  logic [  1:0] m_axi_hist_rresp,
    input  logic         m_axi_hist_rlast,

    output logic        done,
    output logic        error_event,
    output logic [31:0] saturated_prompt,
    output logic [31:0] saturated_delayed,
    output logic [31:0] hist_errors,
    input  logic        counter_clear
);

  // Default build with the cache sizes of this run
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

  bx_pkg::bx_bin_item_t in_item;
  bx_pkg::bx_axi_req_t axi_req;
  bx_pkg::bx_axi_rsp_t axi_rsp;
  bx_pkg::bx_counter_t [2:0] counters;

  // Input item
  assign in_item.close = in_close;
  assign in_item.bin_class = bx_pkg::bx_class_e'(in_class);
  assign in_item.address = in_address;

  // Requests
  assign m_axi_hist_awvalid = axi_req.aw_valid;
  assign m_axi_hist_awid = axi_req.aw.id;
  assign m_axi_hist_awaddr = axi_req.aw.addr;
  assign m_axi_hist_awlen = axi_req.aw.len;
  assign m_axi_hist_awsize = axi_req.aw.size;
  assign m_axi_hist_awburst = axi_req.aw.burst;
  assign m_axi_hist_wvalid = axi_req.w_valid;
  assign m_axi_hist_wdata = axi_req.w.data;
  assign m_axi_hist_wstrb = axi_req.w.strb;
  assign m_axi_hist_wlast = axi_req.w.last;
  assign m_axi_hist_bready = axi_req.b_ready;
  assign m_axi_hist_arvalid = axi_req.ar_valid;
  assign m_axi_hist_arid = axi_req.ar.id;
  assign m_axi_hist_araddr = axi_req.ar.addr;
  assign m_axi_hist_arlen = axi_req.ar.len;
  assign m_axi_hist_arsize = axi_req.ar.size;
  assign m_axi_hist_arburst = axi_req.ar.burst;
  assign m_axi_hist_rready = axi_req.r_ready;

  // Responses
  always_comb begin
    axi_rsp = '0;
    axi_rsp.aw_ready = m_axi_hist_awready;
    axi_rsp.w_ready = m_axi_hist_wready;
    axi_rsp.b_valid = m_axi_hist_bvalid;
    axi_rsp.b.id = m_axi_hist_bid;
    axi_rsp.b.resp = m_axi_hist_bresp;
    axi_rsp.ar_ready = m_axi_hist_arready;
    axi_rsp.r_valid = m_axi_hist_rvalid;
    axi_rsp.r.id = m_axi_hist_rid;
    axi_rsp.r.data = m_axi_hist_rdata;
    axi_rsp.r.resp = m_axi_hist_rresp;
    axi_rsp.r.last = m_axi_hist_rlast;
  end

  bx_hist #(
      .CFG(CFG),
      .axi_req_t(bx_pkg::bx_axi_req_t),
      .axi_rsp_t(bx_pkg::bx_axi_rsp_t)
  ) u_hist (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_valid_i(in_valid),
      .in_ready_o(in_ready),
      .in_item_i(in_item),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .done_o(done),
      .error_event_o(error_event),
      .counters_o(counters),
      .counter_clear_i(counter_clear)
  );

  // Merge check on the first counter of each frame, with the victims read inside the block
  hist_check #(
      .MSHRS(MSHRS)
  ) u_check (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_valid_i(in_valid),
      .in_ready_i(in_ready),
      .in_item_i(in_item),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp),
      .done_i(done),
      .push_i(u_hist.write_push),
      .push_line_i(u_hist.write_push_line),
      .push_data_i(u_hist.write_push_data)
  );

  // Table invariants of the merge proof
  hist_structure #(
      .SETS(SETS),
      .WAYS(WAYS),
      .MSHRS(MSHRS),
      .PENDING_DEPTH(PENDING_DEPTH),
      .WRITE_DEPTH(WRITE_DEPTH)
  ) u_structure (
      .clk_i(clk)
  );

  assign saturated_prompt = counters[0];
  assign saturated_delayed = counters[1];
  assign hist_errors = counters[2];

endmodule
