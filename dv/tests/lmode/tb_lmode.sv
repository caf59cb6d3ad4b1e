// List-mode writer testbench harness

module tb_lmode
  import bx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         in_valid,
    output logic         in_ready,
    input  logic [128:0] in_item,

    input logic [AXI_ADDR_W-1:0] ring_base,
    input logic [          15:0] ring_size,
    input logic [AXI_ADDR_W-1:0] producer_address,
    input logic [          23:0] idle_timeout,
    input logic [          47:0] frame_start,
    input logic [          47:0] frame_stop,
    input logic [          15:0] frame_number,
    input logic [          31:0] consumer,
    input logic [           3:0] gate,
    input logic [          47:0] timebase,
    input logic                  counter_clear,

    output logic [ 31:0] producer,
    output logic         buffer_done_event,
    output logic         loss_event,
    output logic         error_event,
    output logic         done,
    output logic [191:0] counters,

    input  logic                  dump_cmd_valid,
    output logic                  dump_cmd_ready,
    input  logic [AXI_ADDR_W-1:0] dump_cmd_address,
    input  logic [           3:0] dump_cmd_len,
    input  logic                  dump_cmd_final,
    input  logic                  dump_beat_valid,
    output logic                  dump_beat_ready,
    input  logic [AXI_DATA_W-1:0] dump_beat_data,
    output logic                  dump_done,

    // Memory side of the response delay lines
    input logic [         7:0] response_latency,
    input logic                b_error,
    input logic                r_error,
    // Present a write response of ID 0 with no write behind it, ahead of any response due
    input logic                b_stray,
    // Present the last read beat again, with ID r_stray_id and no read behind it, ahead of any beat due
    input logic                r_stray,
    input logic [AXI_ID_W-1:0] r_stray_id,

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

    // Input and memory request handshakes since reset, for stretches the testbench does not follow cycle by cycle
    output logic [31:0] in_accepted,
    output logic [31:0] requests,

    // Block side of the B and R channels, for the monitor
    output logic       lm_bvalid,
    output logic       lm_bready,
    output logic [1:0] lm_bresp,
    output logic       lm_rvalid,
    output logic       lm_rready,
    output logic [1:0] lm_rresp
);

  localparam int unsigned DELAY_DEPTH = 64;

  bx_settings_t  settings;
  bx_frame_ctl_t frame_ctl;
  bx_axi_req_t   axi_req;
  bx_axi_rsp_t   axi_rsp;

  // Give the start its era at the arm, as the frame control does for a start that leads the time base
  bx_era_t timebase_era;
  bx_era_t arm_start_era;
  bx_era_t start_era_q;

  bx_time_era u_era (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .timebase_i(timebase),
      .era_o     (timebase_era)
  );

  assign arm_start_era = timebase_era + ERA_W'(frame_start < timebase);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_era_q <= '0;
    end else if (counter_clear) begin
      start_era_q <= arm_start_era;
    end
  end

  always_comb begin
    settings = '0;
    settings.ring_base = ring_base;
    settings.ring_size = ring_size;
    settings.producer_address = producer_address;
    settings.idle_timeout = idle_timeout;
    frame_ctl = '0;
    frame_ctl.frame_start = frame_start;
    frame_ctl.frame_stop = frame_stop;
    frame_ctl.frame_number = frame_number;
    frame_ctl.start_era = counter_clear ? arm_start_era : start_era_q;
  end

  bx_lmode u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .in_valid_i         (in_valid),
      .in_ready_o         (in_ready),
      .in_item_i          (in_item),
      .settings_i         (settings),
      .frame_ctl_i        (frame_ctl),
      .consumer_i         (consumer),
      .gate_i             (gate),
      .timebase_i         (timebase),
      .axi_req_o          (axi_req),
      .axi_rsp_i          (axi_rsp),
      .producer_o         (producer),
      .buffer_done_event_o(buffer_done_event),
      .loss_event_o       (loss_event),
      .error_event_o      (error_event),
      .done_o             (done),
      .counters_o         (counters),
      .counter_clear_i    (counter_clear),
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
  assign axi_rsp.aw_ready = m_axi_awready;
  assign axi_rsp.w_ready = m_axi_wready;
  assign axi_rsp.ar_ready = m_axi_arready;

  // Delay B and R responses by response_latency cycles
  logic [31:0] cycle_q;
  logic [31:0] b_due_q[DELAY_DEPTH];
  logic [AXI_ID_W+2-1:0] b_entry_q[DELAY_DEPTH];
  logic [6:0] b_head_q;
  logic [6:0] b_tail_q;
  logic [31:0] r_due_q[DELAY_DEPTH];
  logic [AXI_ID_W+AXI_DATA_W+3-1:0] r_entry_q[DELAY_DEPTH];
  logic [6:0] r_head_q;
  logic [6:0] r_tail_q;
  logic [AXI_DATA_W-1:0] r_last_data_q;
  logic b_full;
  logic r_full;

  assign b_full = (b_tail_q - b_head_q) == 7'(DELAY_DEPTH);
  assign r_full = (r_tail_q - r_head_q) == 7'(DELAY_DEPTH);
  assign m_axi_bready = rst_n && !b_full;
  assign m_axi_rready = rst_n && !r_full;

  assign axi_rsp.b_valid = b_stray || ((b_head_q != b_tail_q) && (cycle_q >= b_due_q[b_head_q[5:0]]));
  assign {axi_rsp.b.id, axi_rsp.b.resp} = b_stray ? '0 : b_entry_q[b_head_q[5:0]];
  assign axi_rsp.r_valid = r_stray || ((r_head_q != r_tail_q) && (cycle_q >= r_due_q[r_head_q[5:0]]));
  assign {axi_rsp.r.id, axi_rsp.r.data, axi_rsp.r.resp, axi_rsp.r.last} = r_stray ?
      {r_stray_id, r_last_data_q, 2'b00, 1'b1} : r_entry_q[r_head_q[5:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q  <= '0;
      b_head_q <= '0;
      b_tail_q <= '0;
      r_head_q <= '0;
      r_tail_q <= '0;
      r_last_data_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (m_axi_bvalid && m_axi_bready) begin
        b_due_q[b_tail_q[5:0]] <= cycle_q + 32'(response_latency);
        b_entry_q[b_tail_q[5:0]] <= {m_axi_bid, m_axi_bresp | (b_error ? 2'b10 : 2'b00)};
        b_tail_q <= b_tail_q + 1;
      end
      if (axi_rsp.b_valid && axi_req.b_ready && !b_stray) begin
        b_head_q <= b_head_q + 1;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        r_due_q[r_tail_q[5:0]] <= cycle_q + 32'(response_latency);
        r_entry_q[r_tail_q[5:0]] <= {
          m_axi_rid, m_axi_rdata, m_axi_rresp | (r_error ? 2'b10 : 2'b00), m_axi_rlast
        };
        r_tail_q <= r_tail_q + 1;
      end
      if (axi_rsp.r_valid && axi_req.r_ready && !r_stray) begin
        r_head_q <= r_head_q + 1;
        r_last_data_q <= axi_rsp.r.data;
      end
    end
  end

  // Count input and request handshakes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_accepted <= '0;
      requests <= '0;
    end else begin
      if (in_valid && in_ready) begin
        in_accepted <= in_accepted + 32'd1;
      end
      requests <= requests + 32'(m_axi_awvalid && m_axi_awready) + 32'(m_axi_wvalid && m_axi_wready) +
          32'(m_axi_arvalid && m_axi_arready);
    end
  end

  assign lm_bvalid = axi_rsp.b_valid;
  assign lm_bready = axi_req.b_ready;
  assign lm_bresp  = axi_rsp.b.resp;
  assign lm_rvalid = axi_rsp.r_valid;
  assign lm_rready = axi_req.r_ready;
  assign lm_rresp  = axi_rsp.r.resp;

endmodule
