// Borax-CP top-level testbench harness

// Flag a broken rule in the sticky fault bit, and print it
`define BX_RULE(index, ok, text) \
  assert (ok) else begin \
    faults[index] <= 1'b1; \
    $display("%0t protocol %s: %s", $time, NAME, text); \
  end

// AXI4 master checker
module tb_axi_master_check #(
    parameter string NAME = "axi",
    parameter int unsigned AX_BITS = 65,
    parameter int unsigned W_BITS = 289,
    parameter int unsigned ADDR_BITS = 40,
    parameter int unsigned AW_LEN_MAX = 15,
    parameter int unsigned AR_LEN_MAX = 15
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
    input  logic                 aw_valid,
    input  logic                 aw_ready,
    input  logic [  AX_BITS-1:0] aw,
    input  logic [ADDR_BITS-1:0] aw_addr,
    input  logic [          7:0] aw_len,
    input  logic [          2:0] aw_size,
    input  logic                 w_valid,
    input  logic                 w_ready,
    input  logic [   W_BITS-1:0] w,
    input  logic                 w_last,
    input  logic                 ar_valid,
    input  logic                 ar_ready,
    input  logic [  AX_BITS-1:0] ar,
    input  logic [ADDR_BITS-1:0] ar_addr,
    input  logic [          7:0] ar_len,
    input  logic [          2:0] ar_size,
    input  logic                 b_ready,
    input  logic                 r_ready,
    output logic [         14:0] faults = '0
);

  // Bursts the write channels may run apart before the checker loses track
  localparam int unsigned Apart = 256;

  logic aw_wait = 1'b0;
  logic w_wait = 1'b0;
  logic ar_wait = 1'b0;
  logic [AX_BITS-1:0] aw_held;
  logic [W_BITS-1:0] w_held;
  logic [AX_BITS-1:0] ar_held;
  logic [4:0] control;

  // Write bursts: AWLEN of each address taken, beats of each data burst ended before its address
  logic [15:0] aw_bursts = '0;
  logic [15:0] w_bursts = '0;
  logic [8:0] w_beat = '0;
  logic [7:0] aw_lens[Apart];
  logic [8:0] w_lens[Apart];
  logic [15:0] lead;
  logic aw_fire;
  logic w_fire;
  logic len_known;
  logic [7:0] len_now;
  logic [16:0] aw_end;
  logic [16:0] ar_end;

  // Gather the control signals first, because Icarus misreads $isunknown of a concatenation
  assign control = {aw_valid, w_valid, ar_valid, b_ready, r_ready};

  assign aw_fire = aw_valid && aw_ready;
  assign w_fire = w_valid && w_ready;

  // Find the AWLEN of the data burst in progress
  // The address may come before, with or after its data. A lead past half the counter range is data ahead.
  assign lead = aw_bursts - w_bursts;
  assign len_known = lead != 0 && lead < 16'h8000 || lead == 0 && aw_fire;
  assign len_now = lead == 0 ? aw_len : aw_lens[w_bursts[7:0]];

  // End of each burst within its 4 KiB page, from the start aligned to the beat size
  assign aw_end = (17'(aw_addr[11:0]) & (17'hFFF << aw_size)) + (17'(aw_len) + 17'd1 << aw_size);
  assign ar_end = (17'(ar_addr[11:0]) & (17'hFFF << ar_size)) + (17'(ar_len) + 17'd1 << ar_size);

  always @(posedge clk) begin
    if (clear) begin
      faults <= '0;
    end

    if (rst_n) begin
      // Hold each valid and its payload until the handshake
      if (aw_wait) begin
        `BX_RULE(0, aw_valid, "AWVALID fell before AWREADY")
        `BX_RULE(1, aw === aw_held, "AW payload changed while AWVALID waited")
      end
      if (w_wait) begin
        `BX_RULE(2, w_valid, "WVALID fell before WREADY")
        `BX_RULE(3, w === w_held, "W payload changed while WVALID waited")
      end
      if (ar_wait) begin
        `BX_RULE(4, ar_valid, "ARVALID fell before ARREADY")
        `BX_RULE(5, ar === ar_held, "AR payload changed while ARVALID waited")
      end

      // Check burst lengths and pages
      if (aw_valid) begin
        `BX_RULE(6, aw_len <= AW_LEN_MAX, $sformatf("AWLEN %0d above %0d", aw_len, AW_LEN_MAX))
        `BX_RULE(10, aw_end <= 17'd4096, $sformatf("AW burst at 0x%0h, AWLEN %0d crosses 4 KiB", aw_addr, aw_len))
      end
      if (ar_valid) begin
        `BX_RULE(7, ar_len <= AR_LEN_MAX, $sformatf("ARLEN %0d above %0d", ar_len, AR_LEN_MAX))
        `BX_RULE(11, ar_end <= 17'd4096, $sformatf("AR burst at 0x%0h, ARLEN %0d crosses 4 KiB", ar_addr, ar_len))
      end

      // Check WLAST against the AWLEN of its burst
      if (w_fire && len_known) begin
        `BX_RULE(12, w_last ? w_beat == 9'(len_now) : w_beat < 9'(len_now), $sformatf(
                 "WLAST %0d on beat %0d of a burst with AWLEN %0d", w_last, w_beat, len_now))
      end
      if (w_fire && !len_known) begin
        `BX_RULE(12, w_beat < 9'd256, $sformatf("no WLAST after %0d beats", w_beat))
      end

      // Check the data burst that ended before its address
      if (aw_fire && lead >= 16'h8000) begin
        `BX_RULE(13, w_lens[aw_bursts[7:0]] == 9'(aw_len), $sformatf(
                 "W burst of %0d beats for AWLEN %0d", w_lens[aw_bursts[7:0]] + 1, aw_len))
      end
      if (aw_fire && lead == 0 && !w_fire) begin
        `BX_RULE(13, w_beat <= 9'(aw_len), $sformatf(
                 "W burst of %0d beats so far for AWLEN %0d", w_beat, aw_len))
      end
      `BX_RULE(14, lead <= 16'(Apart) || lead >= 16'(-Apart), $sformatf(
               "write address and data %0d bursts apart, more than the checker tracks", $signed(lead)))

      // Check for unknown values
      `BX_RULE(8, !$isunknown(control), "valid or ready unknown")
      `BX_RULE(9, !(aw_valid === 1'b1 && $isunknown(aw) || w_valid === 1'b1 && $isunknown(w)
                    || ar_valid === 1'b1 && $isunknown(ar)), "payload unknown while its valid is high")
    end

    // Count write bursts, and drop them at reset with every transfer in flight
    if (!rst_n) begin
      aw_bursts <= '0;
      w_bursts <= '0;
      w_beat <= '0;
    end else begin
      if (aw_fire) begin
        aw_lens[aw_bursts[7:0]] <= aw_len;
        aw_bursts <= aw_bursts + 16'd1;
      end
      if (w_fire && w_last) begin
        w_lens[w_bursts[7:0]] <= w_beat;
        w_bursts <= w_bursts + 16'd1;
        w_beat <= '0;
      end else if (w_fire) begin
        w_beat <= w_beat + 9'd1;
      end
    end

    aw_wait <= rst_n && aw_valid && !aw_ready;
    w_wait  <= rst_n && w_valid && !w_ready;
    ar_wait <= rst_n && ar_valid && !ar_ready;
    aw_held <= aw;
    w_held  <= w;
    ar_held <= ar;
  end

endmodule

// AXI4-Lite slave checker
module tb_axil_slave_check #(
    parameter string NAME = "lite"
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        clear,
    input  logic        aw_valid,
    input  logic        aw_ready,
    input  logic        w_valid,
    input  logic        w_ready,
    input  logic        b_valid,
    input  logic        b_ready,
    input  logic [ 1:0] b_resp,
    input  logic        ar_valid,
    input  logic        ar_ready,
    input  logic        r_valid,
    input  logic        r_ready,
    input  logic [33:0] r,
    output logic [ 9:0] faults = '0
);

  // Handshakes since reset, modulo 2^8
  logic [7:0] addresses = '0;
  logic [7:0] beats = '0;
  logic [7:0] writes_done = '0;
  logic [7:0] reads = '0;
  logic [7:0] reads_done = '0;
  logic b_wait = 1'b0;
  logic r_wait = 1'b0;
  logic [1:0] b_held;
  logic [33:0] r_held;
  logic [7:0] addresses_open;
  logic [7:0] beats_open;
  logic [7:0] writes_open;
  logic [7:0] reads_open;
  logic [4:0] control;

  assign control = {aw_ready, w_ready, b_valid, ar_ready, r_valid};

  // A write is owed a response once both its address and its data handshakes are done
  assign addresses_open = addresses - writes_done;
  assign beats_open = beats - writes_done;
  assign writes_open = addresses_open < beats_open ? addresses_open : beats_open;
  assign reads_open = reads - reads_done;

  always @(posedge clk) begin
    if (clear) begin
      faults <= '0;
    end

    if (rst_n) begin
      // Hold each response until its handshake
      if (b_wait) begin
        `BX_RULE(0, b_valid, "BVALID fell before BREADY")
        `BX_RULE(1, b_resp === b_held, "BRESP changed while BVALID waited")
      end
      if (r_wait) begin
        `BX_RULE(2, r_valid, "RVALID fell before RREADY")
        `BX_RULE(3, r === r_held, "RDATA or RRESP changed while RVALID waited")
      end

      // Answer only requests taken in earlier cycles
      if (b_valid) begin
        `BX_RULE(4, writes_open != 0, "BVALID with no write owed a response")
      end
      if (r_valid) begin
        `BX_RULE(5, reads_open != 0, "RVALID with no read owed a response")
      end
      `BX_RULE(6, writes_open + reads_open <= 1, $sformatf(
               "%0d writes and %0d reads in service at once", writes_open, reads_open))

      // Check for unknown values
      `BX_RULE(7, !$isunknown(control), "valid or ready unknown")
      `BX_RULE(8, !(b_valid === 1'b1 && $isunknown(b_resp) || r_valid === 1'b1 && $isunknown(r)),
               "response unknown while its valid is high")

      // Answer OKAY or SLVERR
      if (b_valid) begin
        `BX_RULE(9, b_resp !== 2'b01 && b_resp !== 2'b11, $sformatf("BRESP %0d", b_resp))
      end
      if (r_valid) begin
        `BX_RULE(9, r[1:0] !== 2'b01 && r[1:0] !== 2'b11, $sformatf("RRESP %0d", r[1:0]))
      end
    end

    // Count handshakes, leaving out responses that were not owed
    if (!rst_n) begin
      addresses <= '0;
      beats <= '0;
      writes_done <= '0;
      reads <= '0;
      reads_done <= '0;
    end else begin
      addresses <= addresses + 8'(aw_valid && aw_ready);
      beats <= beats + 8'(w_valid && w_ready);
      writes_done <= writes_done + 8'(b_valid && b_ready && writes_open != 0);
      reads <= reads + 8'(ar_valid && ar_ready);
      reads_done <= reads_done + 8'(r_valid && r_ready && reads_open != 0);
    end

    b_wait <= rst_n && b_valid && !b_ready;
    r_wait <= rst_n && r_valid && !r_ready;
    b_held <= b_resp;
    r_held <= r;
  end

endmodule

// Known-value checker
module tb_known_check #(
    parameter string NAME = "output",
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic [WIDTH-1:0] value,
    output logic [      0:0] faults = '0
);

  always @(posedge clk) begin
    if (clear) begin
      faults <= '0;
    end
    if (rst_n) begin
      `BX_RULE(0, !$isunknown(value), "unknown after reset")
    end
  end

endmodule

`undef BX_RULE

// Leave out the harness when the checkers are compiled alone for their own tests
`ifndef BX_CHECKS_ONLY

module tb_top #(
    parameter bit FULL_BUILD = 1'b0,
    parameter bit SHALLOW_BUILD = 1'b0,
    localparam bx_pkg::bx_cfg_t BASE = FULL_BUILD ? bx_pkg::BX_CFG_DEFAULT :
        SHALLOW_BUILD ? bx_pkg::BX_CFG_SHALLOW : bx_pkg::BX_CFG_SMALL,

    // build sizes, each settable with -G
    parameter int unsigned LINKS = BASE.links,
    parameter int unsigned CRYSTALS_PER_LINK = BASE.crystals_per_link,
    parameter int unsigned WINDOW_DEPTH = BASE.window_depth,
    parameter int unsigned TOF_BINS_MAX = BASE.tof_bins_max,
    parameter int unsigned DELAY_DEPTH = BASE.delay_depth,

    localparam bx_pkg::bx_cfg_t CFG = '{
        links: LINKS,
        crystals_per_link: CRYSTALS_PER_LINK,
        window_depth: WINDOW_DEPTH,
        tof_bins_max: TOF_BINS_MAX,
        delay_depth: DELAY_DEPTH,
        hist_sets: BASE.hist_sets,
        hist_ways: BASE.hist_ways,
        hist_mshrs: BASE.hist_mshrs,
        hist_pending_depth: BASE.hist_pending_depth,
        hist_write_depth: BASE.hist_write_depth
    },
    localparam int unsigned L = CFG.links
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
    output logic       quiet_error,
    // sticky protocol faults: lite 41:32, lmode 31:17, hist 16:2, irq 1, tready 0
    input  logic        protocol_clear,
    output logic [41:0] protocol_faults,
    output logic        protocol_error
);

  bx_pkg::bx_link_req_t [L-1:0] link_req;
  bx_pkg::bx_link_rsp_t [L-1:0] link_rsp;
  bx_pkg::bx_lite_req_t lite_req;
  bx_pkg::bx_lite_rsp_t lite_rsp;
  bx_pkg::bx_lite_rsp_t dut_lite_rsp;
  bx_pkg::bx_axi_req_t hist_req;
  bx_pkg::bx_axi_rsp_t hist_rsp;
  bx_pkg::bx_axi_req_t lmode_req;
  bx_pkg::bx_axi_rsp_t lmode_rsp;
  logic [5:0] ready_draw;
  logic reset_gate;
  logic dut_rst_n;
  logic power_up;

  // Flatten links
  for (genvar l = 0; l < L; l++) begin : g_link
    assign link_req[l].tdata  = s_link_tdata[l*64+:64];
    assign link_req[l].tlast  = s_link_tlast[l];
    assign link_req[l].tvalid = s_link_tvalid[l];
    assign s_link_tready[l]   = link_rsp[l].tready;
  end

  // Hide the host port responses during power-up
  // The AXI4-Lite master of the testbench samples its handshakes from time zero, before the block's first reset.
  assign lite_rsp = power_up ? '0 : dut_lite_rsp;

  // Flatten host port
  assign lite_req.aw.addr = s_axil_awaddr;
  assign lite_req.aw.prot = s_axil_awprot;
  assign lite_req.aw_valid = s_axil_awvalid;
  assign lite_req.w.data = s_axil_wdata;
  assign lite_req.w.strb = s_axil_wstrb;
  assign lite_req.w_valid = s_axil_wvalid;
  assign lite_req.b_ready = s_axil_bready;
  assign lite_req.ar.addr = s_axil_araddr;
  assign lite_req.ar.prot = s_axil_arprot;
  assign lite_req.ar_valid = s_axil_arvalid;
  assign lite_req.r_ready = s_axil_rready;
  assign s_axil_awready = lite_rsp.aw_ready;
  assign s_axil_wready = lite_rsp.w_ready;
  assign s_axil_bresp = lite_rsp.b_resp;
  assign s_axil_bvalid = lite_rsp.b_valid;
  assign s_axil_arready = lite_rsp.ar_ready;
  assign s_axil_rdata = lite_rsp.r_data;
  assign s_axil_rresp = lite_rsp.r_resp;
  assign s_axil_rvalid = lite_rsp.r_valid;

  // Flatten histogram master
  assign m_axi_hist_awid = hist_req.aw.id;
  assign m_axi_hist_awaddr = hist_req.aw.addr;
  assign m_axi_hist_awlen = hist_req.aw.len;
  assign m_axi_hist_awsize = hist_req.aw.size;
  assign m_axi_hist_awburst = hist_req.aw.burst;
  assign m_axi_hist_awcache = hist_req.aw.cache;
  assign m_axi_hist_awprot = hist_req.aw.prot;
  assign m_axi_hist_awvalid = hist_req.aw_valid;
  assign m_axi_hist_wdata = hist_req.w.data;
  assign m_axi_hist_wstrb = hist_req.w.strb;
  assign m_axi_hist_wlast = hist_req.w.last;
  assign m_axi_hist_wvalid = hist_req.w_valid;
  assign m_axi_hist_bready = hist_req.b_ready;
  assign m_axi_hist_arid = hist_req.ar.id;
  assign m_axi_hist_araddr = hist_req.ar.addr;
  assign m_axi_hist_arlen = hist_req.ar.len;
  assign m_axi_hist_arsize = hist_req.ar.size;
  assign m_axi_hist_arburst = hist_req.ar.burst;
  assign m_axi_hist_arcache = hist_req.ar.cache;
  assign m_axi_hist_arprot = hist_req.ar.prot;
  assign m_axi_hist_arvalid = hist_req.ar_valid;
  assign m_axi_hist_rready = hist_req.r_ready;
  assign hist_rsp.aw_ready = m_axi_hist_awready;
  assign hist_rsp.w_ready = m_axi_hist_wready;
  assign hist_rsp.b.id = m_axi_hist_bid;
  assign hist_rsp.b.resp = m_axi_hist_bresp;
  assign hist_rsp.b_valid = m_axi_hist_bvalid;
  assign hist_rsp.ar_ready = m_axi_hist_arready;
  assign hist_rsp.r.id = m_axi_hist_rid;
  assign hist_rsp.r.data = m_axi_hist_rdata;
  assign hist_rsp.r.resp = m_axi_hist_rresp;
  assign hist_rsp.r.last = m_axi_hist_rlast;
  assign hist_rsp.r_valid = m_axi_hist_rvalid;

  // Flatten list-mode master
  assign m_axi_lmode_awid = lmode_req.aw.id;
  assign m_axi_lmode_awaddr = lmode_req.aw.addr;
  assign m_axi_lmode_awlen = lmode_req.aw.len;
  assign m_axi_lmode_awsize = lmode_req.aw.size;
  assign m_axi_lmode_awburst = lmode_req.aw.burst;
  assign m_axi_lmode_awcache = lmode_req.aw.cache;
  assign m_axi_lmode_awprot = lmode_req.aw.prot;
  assign m_axi_lmode_awvalid = lmode_req.aw_valid;
  assign m_axi_lmode_wdata = lmode_req.w.data;
  assign m_axi_lmode_wstrb = lmode_req.w.strb;
  assign m_axi_lmode_wlast = lmode_req.w.last;
  assign m_axi_lmode_wvalid = lmode_req.w_valid;
  assign m_axi_lmode_bready = lmode_req.b_ready;
  assign m_axi_lmode_arid = lmode_req.ar.id;
  assign m_axi_lmode_araddr = lmode_req.ar.addr;
  assign m_axi_lmode_arlen = lmode_req.ar.len;
  assign m_axi_lmode_arsize = lmode_req.ar.size;
  assign m_axi_lmode_arburst = lmode_req.ar.burst;
  assign m_axi_lmode_arcache = lmode_req.ar.cache;
  assign m_axi_lmode_arprot = lmode_req.ar.prot;
  assign m_axi_lmode_arvalid = lmode_req.ar_valid;
  assign m_axi_lmode_rready = lmode_req.r_ready;
  assign lmode_rsp.aw_ready = m_axi_lmode_awready;
  assign lmode_rsp.w_ready = m_axi_lmode_wready;
  assign lmode_rsp.b.id = m_axi_lmode_bid;
  assign lmode_rsp.b.resp = m_axi_lmode_bresp;
  assign lmode_rsp.b_valid = m_axi_lmode_bvalid;
  assign lmode_rsp.ar_ready = m_axi_lmode_arready;
  assign lmode_rsp.r.id = m_axi_lmode_rid;
  assign lmode_rsp.r.data = m_axi_lmode_rdata;
  assign lmode_rsp.r.resp = m_axi_lmode_rresp;
  assign lmode_rsp.r.last = m_axi_lmode_rlast;
  assign lmode_rsp.r_valid = m_axi_lmode_rvalid;

  // Hold list-mode write addresses
  // Tests set this variable through the simulator to hold off AW alone, and every other test leaves it low.
  logic lmode_aw_hold = 1'b0;

  // Hold histogram addresses
  // Tests set this variable through the simulator to hold AR and AW of the histogram master low.
  logic hist_addr_hold = 1'b0;

  // Draw memory readies
  always_ff @(posedge clk) begin
    for (int i = 0; i < 6; i++) begin
      ready_draw[i] <= ($urandom_range(99) >= {25'd0, mem_busy_percent});
    end
  end

  assign m_axi_hist_awready = ready_draw[0] && !mem_stall && !hist_addr_hold;
  assign m_axi_hist_wready = ready_draw[1] && !mem_stall;
  assign m_axi_hist_arready = ready_draw[2] && !mem_stall && !hist_addr_hold;
  assign m_axi_lmode_awready = ready_draw[3] && !mem_stall && !lmode_aw_hold;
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
  // The monitor samples the block's reset as data on purpose, to see outputs while the block is held in reset.
  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge clk) begin
    if (quiet_clear) begin
      quiet_error <= 1'b0;
    end else if (!dut_rst_n && ((|s_link_tready) || s_axil_awready || s_axil_wready || s_axil_bvalid
                            || s_axil_arready || s_axil_rvalid || irq || hist_req.aw_valid
                            || hist_req.w_valid || hist_req.ar_valid || hist_req.b_ready
                            || hist_req.r_ready || lmode_req.aw_valid || lmode_req.w_valid
                            || lmode_req.ar_valid || lmode_req.b_ready || lmode_req.r_ready)) begin
      quiet_error <= 1'b1;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  // Power-up reset
  // Hold the block's reset high for the first edges to load every synchronizer stage high, then pull it low between
  // edges so that every reset copy falls and every unit sees an edge. The flops start random, so the assertions stay
  // off until the block has spent one edge in reset, which also keeps their $past terms out of the random state.
  localparam int unsigned PowerUpEdges = 2;
  localparam int unsigned PowerUpLowEdges = 4;

  initial begin
    $assertoff;
    power_up   = 1'b1;
    reset_gate = 1'b0;

    // Load the synchronizer stages
    repeat (PowerUpEdges) @(posedge clk);

    // Pull the reset low between edges
    @(negedge clk);
    power_up = 1'b0;

    // Turn the assertions on after one edge in reset
    @(posedge clk);
    @(negedge clk);
    $asserton;

    // Follow rst_n after the shortest reset
    repeat (PowerUpLowEdges - 1) @(posedge clk);
    reset_gate <= 1'b1;
  end

  assign dut_rst_n = power_up || (rst_n && reset_gate);

  // Check the AXI ports
  tb_axi_master_check #(
      .NAME("hist"),
      .AW_LEN_MAX(0),
      .AR_LEN_MAX(0)
  ) u_hist_check (
      .clk,
      .rst_n(dut_rst_n),
      .clear(protocol_clear),
      .aw_valid(hist_req.aw_valid),
      .aw_ready(hist_rsp.aw_ready),
      .aw(hist_req.aw),
      .aw_addr(hist_req.aw.addr),
      .aw_len(hist_req.aw.len),
      .aw_size(hist_req.aw.size),
      .w_valid(hist_req.w_valid),
      .w_ready(hist_rsp.w_ready),
      .w(hist_req.w),
      .w_last(hist_req.w.last),
      .ar_valid(hist_req.ar_valid),
      .ar_ready(hist_rsp.ar_ready),
      .ar(hist_req.ar),
      .ar_addr(hist_req.ar.addr),
      .ar_len(hist_req.ar.len),
      .ar_size(hist_req.ar.size),
      .b_ready(hist_req.b_ready),
      .r_ready(hist_req.r_ready),
      .faults(protocol_faults[16:2])
  );

  tb_axi_master_check #(
      .NAME("lmode"),
      .AW_LEN_MAX(15),
      .AR_LEN_MAX(0)
  ) u_lmode_check (
      .clk,
      .rst_n(dut_rst_n),
      .clear(protocol_clear),
      .aw_valid(lmode_req.aw_valid),
      .aw_ready(lmode_rsp.aw_ready),
      .aw(lmode_req.aw),
      .aw_addr(lmode_req.aw.addr),
      .aw_len(lmode_req.aw.len),
      .aw_size(lmode_req.aw.size),
      .w_valid(lmode_req.w_valid),
      .w_ready(lmode_rsp.w_ready),
      .w(lmode_req.w),
      .w_last(lmode_req.w.last),
      .ar_valid(lmode_req.ar_valid),
      .ar_ready(lmode_rsp.ar_ready),
      .ar(lmode_req.ar),
      .ar_addr(lmode_req.ar.addr),
      .ar_len(lmode_req.ar.len),
      .ar_size(lmode_req.ar.size),
      .b_ready(lmode_req.b_ready),
      .r_ready(lmode_req.r_ready),
      .faults(protocol_faults[31:17])
  );

  tb_axil_slave_check #(
      .NAME("lite")
  ) u_lite_check (
      .clk,
      .rst_n(dut_rst_n),
      .clear(protocol_clear),
      .aw_valid(lite_req.aw_valid),
      .aw_ready(dut_lite_rsp.aw_ready),
      .w_valid(lite_req.w_valid),
      .w_ready(dut_lite_rsp.w_ready),
      .b_valid(dut_lite_rsp.b_valid),
      .b_ready(lite_req.b_ready),
      .b_resp(dut_lite_rsp.b_resp),
      .ar_valid(lite_req.ar_valid),
      .ar_ready(dut_lite_rsp.ar_ready),
      .r_valid(dut_lite_rsp.r_valid),
      .r_ready(lite_req.r_ready),
      .r({dut_lite_rsp.r_data, dut_lite_rsp.r_resp}),
      .faults(protocol_faults[41:32])
  );

  // Check the link and interrupt outputs
  tb_known_check #(
      .NAME("tready"),
      .WIDTH(L)
  ) u_tready_check (
      .clk,
      .rst_n(dut_rst_n),
      .clear(protocol_clear),
      .value(s_link_tready),
      .faults(protocol_faults[0:0])
  );

  tb_known_check #(
      .NAME("irq")
  ) u_irq_check (
      .clk,
      .rst_n(dut_rst_n),
      .clear(protocol_clear),
      .value(irq),
      .faults(protocol_faults[1:1])
  );

  assign protocol_error = |protocol_faults;

  bx_top #(
      .CFG(CFG)
  ) dut (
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

`endif
