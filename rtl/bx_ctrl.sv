// Host registers, tables and frame control

module bx_ctrl
  import bx_pkg::*;
#(
    parameter bx_cfg_t CFG = BX_CFG_DEFAULT,
    parameter type lite_req_t = bx_lite_req_t,
    parameter type lite_rsp_t = bx_lite_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  lite_req_t lite_req_i,
    output lite_rsp_t lite_rsp_o,
    output logic      irq_o,
    input  bx_time_t  timebase_i,

    output bx_settings_t  settings_o,
    output bx_frame_ctl_t frame_ctl_o,
    output logic          arm_o,
    output logic          swap_arm_o,

    output logic          [CFG.links-1:0] calib_valid_o,
    input  logic          [CFG.links-1:0] calib_ready_i,
    output bx_table_req_t [CFG.links-1:0] calib_req_o,
    input  logic          [CFG.links-1:0] calib_rsp_valid_i,
    input  bx_table_rsp_t [CFG.links-1:0] calib_rsp_i,

    output logic          map_valid_o,
    input  logic          map_ready_i,
    output bx_table_req_t map_req_o,
    input  logic          map_rsp_valid_i,
    input  bx_table_rsp_t map_rsp_i,
    output logic          ring_valid_o,
    input  logic          ring_ready_i,
    output bx_table_req_t ring_req_o,
    input  logic          ring_rsp_valid_i,
    input  bx_table_rsp_t ring_rsp_i,

    input  logic [CFG.links-1:0] swap_pending_i,
    input  logic [CFG.links-1:0] stalled_i,
    input  logic                 frame_open_i,
    input  logic                 frame_close_event_i,
    input  logic                 hist_done_i,
    input  logic                 lmode_done_i,
    input  logic                 init_done_i,
    output logic                 close_done_o,
    input  logic                 stats_done_i,

    input bx_counter_t [     CFG.links-1:0][LINK_COUNTERS-1:0] link_counters_i,
    input bx_counter_t [STAGE_COUNTERS-1:0]                    stage_counters_i,

    output logic [31:0] consumer_o,
    input  logic [31:0] producer_i,

    input logic link_watchdog_i,
    input logic link_error_i,
    input logic hist_error_i,
    input logic lmode_loss_i,
    input logic lmode_error_i,
    input logic buffer_done_i
);

  localparam int unsigned INTERRUPT_W = 10;

  // Register front end
  bx_time_t frame_start;
  bx_era_t start_era;
  bx_time_t frame_stop;
  logic [15:0] frame_number;
  logic [INTERRUPT_W-1:0] int_enable;
  logic arm_write;
  logic swap_request;
  logic arm_check;
  logic int_clear;
  logic [INTERRUPT_W-1:0] int_clear_mask;

  // Frame control
  logic frame_busy;
  logic frame_closing;
  logic swap_armed;
  logic swap_pending;
  logic armed_at_write;
  logic swap_pending_at_write;
  logic [3:0] arm_error;
  logic [INTERRUPT_W-1:0] int_status;

  // Table ports
  logic [23:2] table_address;
  logic [31:0] table_wdata;
  logic table_write;
  logic table_read;
  logic table_request;
  logic table_hit;
  logic table_refused;
  logic table_launch;
  logic table_ready;
  logic table_rsp_valid;
  logic table_rsp_write;
  logic [31:0] table_read_data;

  // Decode host accesses and hold the settings
  bx_ctrl_regs #(
      .CFG       (CFG),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t),
      .INTERRUPTS(INTERRUPT_W)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lite_req_i       (lite_req_i),
      .lite_rsp_o       (lite_rsp_o),
      .timebase_i       (timebase_i),
      .settings_o       (settings_o),
      .frame_start_o    (frame_start),
      .frame_stop_o     (frame_stop),
      .frame_number_o   (frame_number),
      .consumer_o       (consumer_o),
      .int_enable_o     (int_enable),
      .arm_write_o      (arm_write),
      .swap_request_o   (swap_request),
      .arm_check_o      (arm_check),
      .int_clear_o      (int_clear),
      .int_clear_mask_o (int_clear_mask),
      .frame_busy_i     (frame_busy),
      .armed_at_write_i (armed_at_write),
      .frame_closing_i  (frame_closing),
      .swap_pending_i   (swap_pending),
      .arm_error_i      (arm_error),
      .int_status_i     (int_status),
      .table_address_o  (table_address),
      .table_wdata_o    (table_wdata),
      .table_write_o    (table_write),
      .table_read_o     (table_read),
      .table_request_o  (table_request),
      .table_hit_i      (table_hit),
      .table_refused_i  (table_refused),
      .table_launch_i   (table_launch),
      .table_ready_i    (table_ready),
      .table_rsp_valid_i(table_rsp_valid),
      .table_rsp_write_i(table_rsp_write),
      .table_read_data_i(table_read_data),
      .stalled_i        (stalled_i),
      .frame_open_i     (frame_open_i),
      .init_done_i      (init_done_i),
      .link_counters_i  (link_counters_i),
      .stage_counters_i (stage_counters_i),
      .producer_i       (producer_i)
  );

  // Route table accesses to their ports
  bx_ctrl_tables #(
      .CFG(CFG)
  ) u_tables (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .address_i        (table_address),
      .wdata_i          (table_wdata),
      .write_i          (table_write),
      .read_i           (table_read),
      .request_i        (table_request),
      .locked_i         (armed_at_write),
      .swap_pending_i   (swap_pending_at_write),
      .hit_o            (table_hit),
      .refused_o        (table_refused),
      .launch_o         (table_launch),
      .ready_o          (table_ready),
      .rsp_valid_o      (table_rsp_valid),
      .rsp_write_o      (table_rsp_write),
      .read_data_o      (table_read_data),
      .calib_valid_o    (calib_valid_o),
      .calib_ready_i    (calib_ready_i),
      .calib_req_o      (calib_req_o),
      .calib_rsp_valid_i(calib_rsp_valid_i),
      .calib_rsp_i      (calib_rsp_i),
      .map_valid_o      (map_valid_o),
      .map_ready_i      (map_ready_i),
      .map_req_o        (map_req_o),
      .map_rsp_valid_i  (map_rsp_valid_i),
      .map_rsp_i        (map_rsp_i),
      .ring_valid_o     (ring_valid_o),
      .ring_ready_i     (ring_ready_i),
      .ring_req_o       (ring_req_o),
      .ring_rsp_valid_i (ring_rsp_valid_i),
      .ring_rsp_i       (ring_rsp_i)
  );

  // Arm frames and swaps, and raise interrupts
  bx_ctrl_frame #(
      .CFG       (CFG),
      .INTERRUPTS(INTERRUPT_W)
  ) u_frame (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .arm_write_i            (arm_write),
      .swap_request_i         (swap_request),
      .arm_check_i            (arm_check),
      .frame_start_i          (frame_start),
      .frame_stop_i           (frame_stop),
      .timebase_i             (timebase_i),
      .int_clear_i            (int_clear),
      .int_clear_mask_i       (int_clear_mask),
      .int_enable_i           (int_enable),
      .link_enable_i          (settings_o.link_enable[CFG.links-1:0]),
      .swap_pending_i         (swap_pending_i),
      .frame_close_event_i    (frame_close_event_i),
      .hist_done_i            (hist_done_i),
      .lmode_done_i           (lmode_done_i),
      .init_done_i            (init_done_i),
      .stats_done_i           (stats_done_i),
      .link_watchdog_i        (link_watchdog_i),
      .link_error_i           (link_error_i),
      .hist_error_i           (hist_error_i),
      .lmode_loss_i           (lmode_loss_i),
      .lmode_error_i          (lmode_error_i),
      .buffer_done_i          (buffer_done_i),
      .frame_busy_o           (frame_busy),
      .frame_closing_o        (frame_closing),
      .swap_armed_o           (swap_armed),
      .swap_pending_o         (swap_pending),
      .armed_at_write_o       (armed_at_write),
      .swap_pending_at_write_o(swap_pending_at_write),
      .arm_error_o            (arm_error),
      .int_status_o           (int_status),
      .arm_o                  (arm_o),
      .swap_arm_o             (swap_arm_o),
      .start_era_o            (start_era),
      .close_done_o           (close_done_o),
      .irq_o                  (irq_o)
  );

  // Drive the frame and swap control
  always_comb begin
    frame_ctl_o = '0;
    frame_ctl_o.frame_armed = frame_busy;
    frame_ctl_o.frame_start = frame_start;
    frame_ctl_o.frame_stop = frame_stop;
    frame_ctl_o.frame_number = frame_number;
    frame_ctl_o.swap_armed = swap_armed;
    frame_ctl_o.swap_time = frame_start;
    frame_ctl_o.start_era = start_era;
  end

endmodule
