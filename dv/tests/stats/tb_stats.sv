// Statistics testbench harness

module tb_stats
  import bx_pkg::*;
#(
    parameter int unsigned LINKS = 4,
    parameter int unsigned CRYSTALS = 256,
    localparam int unsigned ITEM_W = $bits(bx_single_item_t)
) (
    input logic clk,
    input logic rst_n,

    input logic [       LINKS-1:0] lane_valid,
    input logic [       LINKS-1:0] lane_ready,
    input logic [LINKS*ITEM_W-1:0] lane_item,
    input logic [ LINKS*ERA_W-1:0] lane_era,

    input logic                  frame_armed,
    input logic [          47:0] frame_start,
    input logic [     ERA_W-1:0] start_era,
    input logic [          47:0] frame_stop,
    input logic                  arm,
    input logic                  close_done,
    input logic [AXI_ADDR_W-1:0] stats_base,

    input logic [LINKS*LINK_COUNTERS*COUNTER_W-1:0] link_counters,
    input logic [     STAGE_COUNTERS*COUNTER_W-1:0] stage_counters,

    output logic init_done,
    output logic done,

    // Dump port, for the monitor
    output logic dump_cmd_valid,
    output logic dump_cmd_ready,
    output logic dump_cmd_final,
    output logic dump_beat_valid,
    output logic dump_beat_ready,
    output logic dump_done,

    input logic [7:0] response_latency,

    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // Block side of the B channel, for the monitor
    output logic lm_bvalid,
    output logic lm_bready
);

  localparam bx_cfg_t CFG = '{
      links: LINKS,
      crystals_per_link: CRYSTALS,
      window_depth: 32,
      tof_bins_max: 41,
      delay_depth: 1024,
      hist_sets: bx_pkg::BX_CFG_DEFAULT.hist_sets,
      hist_ways: bx_pkg::BX_CFG_DEFAULT.hist_ways,
      hist_mshrs: bx_pkg::BX_CFG_DEFAULT.hist_mshrs,
      hist_pending_depth: bx_pkg::BX_CFG_DEFAULT.hist_pending_depth,
      hist_write_depth: bx_pkg::BX_CFG_DEFAULT.hist_write_depth
  };
  localparam int unsigned DELAY_DEPTH = 64;

  bx_settings_t                                            settings;
  bx_frame_ctl_t                                           frame_ctl;
  bx_single_item_t [         LINKS-1:0]                    items;
  bx_counter_t     [         LINKS-1:0][LINK_COUNTERS-1:0] link_counter_array;
  bx_counter_t     [STAGE_COUNTERS-1:0]                    stage_counter_array;
  bx_axi_req_t                                             axi_req;
  bx_axi_rsp_t                                             axi_rsp;
  bx_addr_t                                                dump_cmd_address;
  logic            [               3:0]                    dump_cmd_len;
  logic            [    AXI_DATA_W-1:0]                    dump_beat_data;
  bx_record_item_t                                         no_record;

  // Unflatten the stimulus
  always_comb begin
    settings = '0;
    settings.stats_base = stats_base;
    settings.link_enable = '1;
    settings.ring_base = 40'h0;
    settings.ring_size = 16'd2;
    settings.producer_address = 40'h100;
    frame_ctl = '0;
    frame_ctl.frame_armed = frame_armed;
    frame_ctl.frame_start = frame_start;
    frame_ctl.frame_stop = frame_stop;
    frame_ctl.start_era = start_era;
    no_record = '0;
  end

  assign items = lane_item;
  assign link_counter_array = link_counters;
  assign stage_counter_array = stage_counters;

  bx_stats #(
      .CFG(CFG)
  ) u_stats (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .lane_valid_i      (lane_valid),
      .lane_ready_i      (lane_ready),
      .lane_era_i        (lane_era),
      .lane_item_i       (items),
      .frame_ctl_i       (frame_ctl),
      .arm_i             (arm),
      .close_done_i      (close_done),
      .settings_i        (settings),
      .link_counters_i   (link_counter_array),
      .stage_counters_i  (stage_counter_array),
      .dump_cmd_valid_o  (dump_cmd_valid),
      .dump_cmd_ready_i  (dump_cmd_ready),
      .dump_cmd_address_o(dump_cmd_address),
      .dump_cmd_len_o    (dump_cmd_len),
      .dump_cmd_final_o  (dump_cmd_final),
      .dump_beat_valid_o (dump_beat_valid),
      .dump_beat_ready_i (dump_beat_ready),
      .dump_beat_data_o  (dump_beat_data),
      .dump_done_i       (dump_done),
      .init_done_o       (init_done),
      .done_o            (done)
  );

  // List mode with an idle record input carries the dump
  bx_lmode #(
      .CFG(CFG)
  ) u_lmode (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .in_valid_i         (1'b0),
      .in_ready_o         (),
      .in_item_i          (no_record),
      .settings_i         (settings),
      .frame_ctl_i        (frame_ctl),
      .consumer_i         (32'd0),
      .gate_i             (4'd0),
      .timebase_i         (48'd0),
      .axi_req_o          (axi_req),
      .axi_rsp_i          (axi_rsp),
      .producer_o         (),
      .buffer_done_event_o(),
      .loss_event_o       (),
      .error_event_o      (),
      .done_o             (),
      .counters_o         (),
      .counter_clear_i    (arm),
      .dump_cmd_valid_i   (dump_cmd_valid),
      .dump_cmd_ready_o   (dump_cmd_ready),
      .dump_cmd_address_i (dump_cmd_address),
      .dump_cmd_len_i     (dump_cmd_len),
      .dump_cmd_final_i   (dump_cmd_final),
      .dump_beat_valid_i  (dump_beat_valid),
      .dump_beat_ready_o  (dump_beat_ready),
      .dump_beat_data_i   (dump_beat_data),
      .dump_done_o        (dump_done)
  );

  // Request channels pass straight through
  assign m_axi_awid = axi_req.aw.id;
  assign m_axi_awaddr = axi_req.aw.addr;
  assign m_axi_awlen = axi_req.aw.len;
  assign m_axi_awsize = axi_req.aw.size;
  assign m_axi_awburst = axi_req.aw.burst;
  assign m_axi_awcache = axi_req.aw.cache;
  assign m_axi_awprot = axi_req.aw.prot;
  assign m_axi_awvalid = axi_req.aw_valid;
  assign m_axi_wdata = axi_req.w.data;
  assign m_axi_wstrb = axi_req.w.strb;
  assign m_axi_wlast = axi_req.w.last;
  assign m_axi_wvalid = axi_req.w_valid;
  assign m_axi_arid = axi_req.ar.id;
  assign m_axi_araddr = axi_req.ar.addr;
  assign m_axi_arlen = axi_req.ar.len;
  assign m_axi_arsize = axi_req.ar.size;
  assign m_axi_arburst = axi_req.ar.burst;
  assign m_axi_arcache = axi_req.ar.cache;
  assign m_axi_arprot = axi_req.ar.prot;
  assign m_axi_arvalid = axi_req.ar_valid;
  assign m_axi_rready = axi_req.r_ready;
  assign axi_rsp.aw_ready = m_axi_awready;
  assign axi_rsp.w_ready = m_axi_wready;
  assign axi_rsp.ar_ready = m_axi_arready;
  assign axi_rsp.r_valid = m_axi_rvalid;
  assign axi_rsp.r = '{id: m_axi_rid, data: m_axi_rdata, resp: m_axi_rresp, last: m_axi_rlast};

  // Delay B responses by response_latency cycles
  logic [31:0] cycle_q;
  logic [31:0] b_due_q[DELAY_DEPTH];
  logic [AXI_ID_W+2-1:0] b_entry_q[DELAY_DEPTH];
  logic [6:0] b_head_q;
  logic [6:0] b_tail_q;
  logic b_full;

  assign b_full = (b_tail_q - b_head_q) == 7'(DELAY_DEPTH);
  assign m_axi_bready = rst_n && !b_full;
  assign axi_rsp.b_valid = (b_head_q != b_tail_q) && (cycle_q >= b_due_q[b_head_q[5:0]]);
  assign {axi_rsp.b.id, axi_rsp.b.resp} = b_entry_q[b_head_q[5:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q  <= '0;
      b_head_q <= '0;
      b_tail_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (m_axi_bvalid && m_axi_bready) begin
        b_due_q[b_tail_q[5:0]] <= cycle_q + 32'(response_latency);
        b_entry_q[b_tail_q[5:0]] <= {m_axi_bid, m_axi_bresp};
        b_tail_q <= b_tail_q + 1;
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        b_head_q <= b_head_q + 1;
      end
    end
  end

  assign lm_bvalid = axi_rsp.b_valid;
  assign lm_bready = axi_req.b_ready;

endmodule
