// bx_ctrl testbench harness

module tb_ctrl
  import bx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [31:0] aw_addr_i,
    input  logic        aw_valid_i,
    output logic        aw_ready_o,
    input  logic [31:0] w_data_i,
    input  logic [ 3:0] w_strb_i,
    input  logic        w_valid_i,
    output logic        w_ready_o,
    output logic [ 1:0] b_resp_o,
    output logic        b_valid_o,
    input  logic        b_ready_i,
    input  logic [31:0] ar_addr_i,
    input  logic        ar_valid_i,
    output logic        ar_ready_o,
    output logic [31:0] r_data_o,
    output logic [ 1:0] r_resp_o,
    output logic        r_valid_o,
    input  logic        r_ready_i,

    input  bx_time_t timebase_i,
    input  logic     frame_open_i,
    input  logic     frame_close_event_i,
    input  logic     hist_done_i,
    input  logic     lmode_done_i,
    input  logic     init_done_i,
    input  logic     stats_done_i,
    input  logic     swap_pending_i,
    input  logic     link_error_i,
    output logic     close_done_o,
    output logic     frame_armed_o,
    output bx_era_t  start_era_o,
    output logic     arm_o,
    output logic     swap_arm_o,
    output logic     irq_o
);

  localparam bx_cfg_t CFG = BX_CFG_SMALL;

  // Hold the unit in reset until the testbench has asserted reset once, because the ports start with random values.
  logic reset_seen = 1'b0;
  logic rst_n;

  always @(negedge rst_ni) begin
    reset_seen = 1'b1;
  end

  assign rst_n = rst_ni && reset_seen;

  // Pack the host port
  bx_lite_req_t lite_req;
  bx_lite_rsp_t lite_rsp;

  always_comb begin
    lite_req = '0;
    lite_req.aw.addr = aw_addr_i;
    lite_req.aw_valid = aw_valid_i;
    lite_req.w.data = w_data_i;
    lite_req.w.strb = w_strb_i;
    lite_req.w_valid = w_valid_i;
    lite_req.b_ready = b_ready_i;
    lite_req.ar.addr = ar_addr_i;
    lite_req.ar_valid = ar_valid_i;
    lite_req.r_ready = r_ready_i;
  end

  assign aw_ready_o = lite_rsp.aw_ready;
  assign w_ready_o  = lite_rsp.w_ready;
  assign b_resp_o   = lite_rsp.b_resp;
  assign b_valid_o  = lite_rsp.b_valid;
  assign ar_ready_o = lite_rsp.ar_ready;
  assign r_data_o   = lite_rsp.r_data;
  assign r_resp_o   = lite_rsp.r_resp;
  assign r_valid_o  = lite_rsp.r_valid;

  // Tie off the table ports, which these tests never reach
  bx_frame_ctl_t frame_ctl;
  bx_settings_t settings;
  logic [CFG.links-1:0] calib_valid;
  bx_table_req_t [CFG.links-1:0] calib_req;
  logic map_valid;
  bx_table_req_t map_req;
  logic ring_valid;
  bx_table_req_t ring_req;
  logic [31:0] consumer;

  assign frame_armed_o = frame_ctl.frame_armed;
  assign start_era_o = frame_ctl.start_era;

  bx_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .lite_req_i         (lite_req),
      .lite_rsp_o         (lite_rsp),
      .irq_o              (irq_o),
      .timebase_i         (timebase_i),
      .settings_o         (settings),
      .frame_ctl_o        (frame_ctl),
      .arm_o              (arm_o),
      .swap_arm_o         (swap_arm_o),
      .calib_valid_o      (calib_valid),
      .calib_ready_i      ('1),
      .calib_req_o        (calib_req),
      .calib_rsp_valid_i  ('0),
      .calib_rsp_i        ('0),
      .map_valid_o        (map_valid),
      .map_ready_i        (1'b1),
      .map_req_o          (map_req),
      .map_rsp_valid_i    (1'b0),
      .map_rsp_i          ('0),
      .ring_valid_o       (ring_valid),
      .ring_ready_i       (1'b1),
      .ring_req_o         (ring_req),
      .ring_rsp_valid_i   (1'b0),
      .ring_rsp_i         ('0),
      .swap_pending_i     ({CFG.links{swap_pending_i}}),
      .stalled_i          ('0),
      .frame_open_i       (frame_open_i),
      .frame_close_event_i(frame_close_event_i),
      .hist_done_i        (hist_done_i),
      .lmode_done_i       (lmode_done_i),
      .init_done_i        (init_done_i),
      .close_done_o       (close_done_o),
      .stats_done_i       (stats_done_i),
      .link_counters_i    ('0),
      .stage_counters_i   ('0),
      .consumer_o         (consumer),
      .producer_i         ('0),
      .link_watchdog_i    (1'b0),
      .link_error_i       (link_error_i),
      .hist_error_i       (1'b0),
      .lmode_loss_i       (1'b0),
      .lmode_error_i      (1'b0),
      .buffer_done_i      (1'b0)
  );

endmodule
