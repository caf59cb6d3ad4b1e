// Gate-level testbench harness

module tb_gates #(
    parameter int unsigned L = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [47:0] timebase,
    input logic [3:0] gate,

    // links
    input  logic [L*64-1:0] s_link_tdata,
    input  logic [   L-1:0] s_link_tlast,
    input  logic [   L-1:0] s_link_tvalid,
    output logic [   L-1:0] s_link_tready,

    // host
    input  logic [31:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [31:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic        irq,

    // histogram master
    output logic [  4:0] m_axi_hist_awid,
    output logic [ 39:0] m_axi_hist_awaddr,
    output logic [  7:0] m_axi_hist_awlen,
    output logic [  2:0] m_axi_hist_awsize,
    output logic [  1:0] m_axi_hist_awburst,
    output logic [  3:0] m_axi_hist_awcache,
    output logic [  2:0] m_axi_hist_awprot,
    output logic         m_axi_hist_awvalid,
    output logic         m_axi_hist_awready,
    output logic [255:0] m_axi_hist_wdata,
    output logic [ 31:0] m_axi_hist_wstrb,
    output logic         m_axi_hist_wlast,
    output logic         m_axi_hist_wvalid,
    output logic         m_axi_hist_wready,
    input  logic [  4:0] m_axi_hist_bid,
    input  logic [  1:0] m_axi_hist_bresp,
    input  logic         m_axi_hist_bvalid,
    output logic         m_axi_hist_bready,
    output logic [  4:0] m_axi_hist_arid,
    output logic [ 39:0] m_axi_hist_araddr,
    output logic [  7:0] m_axi_hist_arlen,
    output logic [  2:0] m_axi_hist_arsize,
    output logic [  1:0] m_axi_hist_arburst,
    output logic [  3:0] m_axi_hist_arcache,
    output logic [  2:0] m_axi_hist_arprot,
    output logic         m_axi_hist_arvalid,
    output logic         m_axi_hist_arready,
    input  logic [  4:0] m_axi_hist_rid,
    input  logic [255:0] m_axi_hist_rdata,
    input  logic [  1:0] m_axi_hist_rresp,
    input  logic         m_axi_hist_rlast,
    input  logic         m_axi_hist_rvalid,
    output logic         m_axi_hist_rready,

    // list-mode master
    output logic [  4:0] m_axi_lmode_awid,
    output logic [ 39:0] m_axi_lmode_awaddr,
    output logic [  7:0] m_axi_lmode_awlen,
    output logic [  2:0] m_axi_lmode_awsize,
    output logic [  1:0] m_axi_lmode_awburst,
    output logic [  3:0] m_axi_lmode_awcache,
    output logic [  2:0] m_axi_lmode_awprot,
    output logic         m_axi_lmode_awvalid,
    output logic         m_axi_lmode_awready,
    output logic [255:0] m_axi_lmode_wdata,
    output logic [ 31:0] m_axi_lmode_wstrb,
    output logic         m_axi_lmode_wlast,
    output logic         m_axi_lmode_wvalid,
    output logic         m_axi_lmode_wready,
    input  logic [  4:0] m_axi_lmode_bid,
    input  logic [  1:0] m_axi_lmode_bresp,
    input  logic         m_axi_lmode_bvalid,
    output logic         m_axi_lmode_bready,
    output logic [  4:0] m_axi_lmode_arid,
    output logic [ 39:0] m_axi_lmode_araddr,
    output logic [  7:0] m_axi_lmode_arlen,
    output logic [  2:0] m_axi_lmode_arsize,
    output logic [  1:0] m_axi_lmode_arburst,
    output logic [  3:0] m_axi_lmode_arcache,
    output logic [  2:0] m_axi_lmode_arprot,
    output logic         m_axi_lmode_arvalid,
    output logic         m_axi_lmode_arready,
    input  logic [  4:0] m_axi_lmode_rid,
    input  logic [255:0] m_axi_lmode_rdata,
    input  logic [  1:0] m_axi_lmode_rresp,
    input  logic         m_axi_lmode_rlast,
    input  logic         m_axi_lmode_rvalid,
    output logic         m_axi_lmode_rready,

    // memory backpressure: percent of cycles with a ready low, and a full stall
    input  logic [6:0] mem_busy_percent,
    input  logic       mem_stall,
    // handshakes this cycle: lmode r b ar w aw, hist r b ar w aw
    output logic [9:0] mem_fire,
    // set when an output was active while the block was held in reset
    input  logic       quiet_clear,
    output logic       quiet_error
);

  localparam int unsigned AX_W = 5 + 40 + 8 + 3 + 2 + 4 + 3;
  localparam int unsigned AXI_REQ_W = 2 * AX_W + (256 + 32 + 1) + 5;
  localparam int unsigned AXI_RSP_W = (5 + 2) + (5 + 256 + 2 + 1) + 5;
  localparam int unsigned LITE_REQ_W = 2 * (32 + 3) + (32 + 4) + 5;
  localparam int unsigned LITE_RSP_W = 32 + 2 + 2 + 5;

  logic [L*66-1:0] link_req;
  logic [L-1:0] link_rsp;
  logic [LITE_REQ_W-1:0] lite_req;
  logic [LITE_RSP_W-1:0] lite_rsp;
  logic [LITE_RSP_W-1:0] dut_lite_rsp;
  logic [AXI_REQ_W-1:0] hist_req;
  logic [AXI_RSP_W-1:0] hist_rsp;
  logic [AXI_REQ_W-1:0] lmode_req;
  logic [AXI_RSP_W-1:0] lmode_rsp;
  logic [5:0] ready_draw;
  logic reset_gate;
  logic dut_rst_n;
  logic power_up;

  // Pack links
  // The netlist keeps each struct port as one vector, with the first field in the top bits.
  for (genvar l = 0; l < L; l++) begin : g_link
    assign link_req[l*66+:66] = {s_link_tdata[l*64+:64], s_link_tlast[l], s_link_tvalid[l]};
    assign s_link_tready[l]   = link_rsp[l];
  end

  // Hide the host port responses during power-up
  // The AXI4-Lite master of the testbench samples its handshakes from time zero, before the block's first reset.
  assign lite_rsp = power_up ? '0 : dut_lite_rsp;

  // Pack host port
  assign lite_req = {
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_rready
  };
  assign {s_axil_awready, s_axil_wready, s_axil_bresp, s_axil_bvalid, s_axil_arready, s_axil_rdata,
          s_axil_rresp, s_axil_rvalid} = lite_rsp;

  // Unpack histogram master
  assign {m_axi_hist_awid, m_axi_hist_awaddr, m_axi_hist_awlen, m_axi_hist_awsize, m_axi_hist_awburst,
          m_axi_hist_awcache, m_axi_hist_awprot, m_axi_hist_awvalid, m_axi_hist_wdata, m_axi_hist_wstrb,
          m_axi_hist_wlast, m_axi_hist_wvalid, m_axi_hist_bready, m_axi_hist_arid, m_axi_hist_araddr,
          m_axi_hist_arlen, m_axi_hist_arsize, m_axi_hist_arburst, m_axi_hist_arcache, m_axi_hist_arprot,
          m_axi_hist_arvalid, m_axi_hist_rready} = hist_req;
  assign hist_rsp = {
    m_axi_hist_awready,
    m_axi_hist_wready,
    m_axi_hist_bid,
    m_axi_hist_bresp,
    m_axi_hist_bvalid,
    m_axi_hist_arready,
    m_axi_hist_rid,
    m_axi_hist_rdata,
    m_axi_hist_rresp,
    m_axi_hist_rlast,
    m_axi_hist_rvalid
  };

  // Unpack list-mode master
  assign {m_axi_lmode_awid, m_axi_lmode_awaddr, m_axi_lmode_awlen, m_axi_lmode_awsize, m_axi_lmode_awburst,
          m_axi_lmode_awcache, m_axi_lmode_awprot, m_axi_lmode_awvalid, m_axi_lmode_wdata, m_axi_lmode_wstrb,
          m_axi_lmode_wlast, m_axi_lmode_wvalid, m_axi_lmode_bready, m_axi_lmode_arid, m_axi_lmode_araddr,
          m_axi_lmode_arlen, m_axi_lmode_arsize, m_axi_lmode_arburst, m_axi_lmode_arcache, m_axi_lmode_arprot,
          m_axi_lmode_arvalid, m_axi_lmode_rready} = lmode_req;
  assign lmode_rsp = {
    m_axi_lmode_awready,
    m_axi_lmode_wready,
    m_axi_lmode_bid,
    m_axi_lmode_bresp,
    m_axi_lmode_bvalid,
    m_axi_lmode_arready,
    m_axi_lmode_rid,
    m_axi_lmode_rdata,
    m_axi_lmode_rresp,
    m_axi_lmode_rlast,
    m_axi_lmode_rvalid
  };

  // Draw memory readies
  always @(posedge clk) begin
    for (int i = 0; i < 6; i++) begin
      ready_draw[i] <= ($urandom_range(99) >= {25'd0, mem_busy_percent});
    end
  end

  assign m_axi_hist_awready = ready_draw[0] && !mem_stall;
  assign m_axi_hist_wready = ready_draw[1] && !mem_stall;
  assign m_axi_hist_arready = ready_draw[2] && !mem_stall;
  assign m_axi_lmode_awready = ready_draw[3] && !mem_stall;
  assign m_axi_lmode_wready = ready_draw[4] && !mem_stall;
  assign m_axi_lmode_arready = ready_draw[5] && !mem_stall;

  // Report handshakes
  assign mem_fire = {
    m_axi_lmode_rvalid && m_axi_lmode_rready,
    m_axi_lmode_bvalid && m_axi_lmode_bready,
    m_axi_lmode_arvalid && m_axi_lmode_arready,
    m_axi_lmode_wvalid && m_axi_lmode_wready,
    m_axi_lmode_awvalid && m_axi_lmode_awready,
    m_axi_hist_rvalid && m_axi_hist_rready,
    m_axi_hist_bvalid && m_axi_hist_bready,
    m_axi_hist_arvalid && m_axi_hist_arready,
    m_axi_hist_wvalid && m_axi_hist_wready,
    m_axi_hist_awvalid && m_axi_hist_awready
  };

  // Watch outputs in reset
  // An unknown output counts as active, so the flag also catches control state that reset does not reach.
  always @(posedge clk) begin
    if (quiet_clear) begin
      quiet_error <= 1'b0;
    end else if (!dut_rst_n && ((|s_link_tready) || s_axil_awready || s_axil_wready || s_axil_bvalid
                            || s_axil_arready || s_axil_rvalid || irq || m_axi_hist_awvalid
                            || m_axi_hist_wvalid || m_axi_hist_arvalid || m_axi_hist_bready
                            || m_axi_hist_rready || m_axi_lmode_awvalid || m_axi_lmode_wvalid
                            || m_axi_lmode_arvalid || m_axi_lmode_bready || m_axi_lmode_rready) !== 1'b0) begin
      quiet_error <= 1'b1;
    end
  end

  // Power-up reset
  // Hold the netlist's reset high for the first edges to load every synchronizer stage high, then pull it low
  // between edges so that every reset copy falls. The flops start unknown, and only a falling edge clears them.
  localparam int unsigned PowerUpEdges = 2;
  localparam int unsigned PowerUpLowEdges = 4;

  initial begin
    power_up   = 1'b1;
    reset_gate = 1'b0;

    // Load the synchronizer stages
    repeat (PowerUpEdges) @(posedge clk);

    // Pull the reset low between edges
    @(negedge clk);
    power_up = 1'b0;

    // Follow rst_n after the shortest reset
    repeat (PowerUpLowEdges) @(posedge clk);
    reset_gate <= 1'b1;
  end

  assign dut_rst_n = power_up || (rst_n && reset_gate);

  bx_top dut (
      .clk_i(clk),
      .rst_ni(dut_rst_n),
      .link_req_i(link_req),
      .link_rsp_o(link_rsp),
      .lite_req_i(lite_req),
      .lite_rsp_o(dut_lite_rsp),
      .irq_o(irq),
      .hist_req_o(hist_req),
      .hist_rsp_i(hist_rsp),
      .lmode_req_o(lmode_req),
      .lmode_rsp_i(lmode_rsp),
      .gate_i(gate),
      .timebase_i(timebase)
  );

endmodule
