// Borax-CP top level

module bx_top
  import bx_pkg::*;
#(
    parameter bx_cfg_t CFG = BX_CFG_DEFAULT,
    parameter type link_req_t = bx_link_req_t,
    parameter type link_rsp_t = bx_link_rsp_t,
    parameter type lite_req_t = bx_lite_req_t,
    parameter type lite_rsp_t = bx_lite_rsp_t,
    parameter type axi_req_t = bx_axi_req_t,
    parameter type axi_rsp_t = bx_axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  link_req_t [CFG.links-1:0] link_req_i,
    output link_rsp_t [CFG.links-1:0] link_rsp_o,

    input  lite_req_t lite_req_i,
    output lite_rsp_t lite_rsp_o,
    output logic      irq_o,

    output axi_req_t hist_req_o,
    input  axi_rsp_t hist_rsp_i,
    output axi_req_t lmode_req_o,
    input  axi_rsp_t lmode_rsp_i,

    input logic     [3:0] gate_i,
    input bx_time_t       timebase_i
);

  localparam int unsigned LINKS = CFG.links;
  localparam int unsigned MERGE_COUNTERS = 4;
  localparam int unsigned COINC_COUNTERS = 5;
  localparam int unsigned DELAY_COUNTERS = 6;
  localparam int unsigned FORK_DEPTH = 8;
  localparam int unsigned LOR_COUNTERS = 2;
  localparam int unsigned HIST_COUNTERS = 3;
  localparam int unsigned LMODE_COUNTERS = 6;

  // Reset copy of each unit
  localparam int unsigned RESET_MERGE = 0;
  localparam int unsigned RESET_FORK = 1;
  localparam int unsigned RESET_COINC = 2;
  localparam int unsigned RESET_DELAY = 3;
  localparam int unsigned RESET_LOR = 4;
  localparam int unsigned RESET_HIST = 5;
  localparam int unsigned RESET_STATS = 6;
  localparam int unsigned RESET_LMODE = 7;
  localparam int unsigned RESET_CTRL = 8;
  localparam int unsigned RESET_LANE_BASE = 9;
  localparam int unsigned RESET_LINK_RX = 0;
  localparam int unsigned RESET_CALIB = 1;
  localparam int unsigned RESET_REORDER = 2;
  localparam int unsigned RESETS_PER_LANE = 3;
  localparam int unsigned RESET_COPIES = RESET_LANE_BASE + RESETS_PER_LANE * LINKS;

  // Reset synchronizer
  // Give every unit instance its own second-stage flop to avoid one reset net of tens of thousands of pins across
  // the die.
  logic [RESET_COPIES-1:0] rst_n;

  bx_reset_sync #(
      .COPIES(RESET_COPIES)
  ) u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Control and settings
  bx_settings_t settings;
  bx_frame_ctl_t frame_ctl;
  logic arm;
  logic swap_arm;
  logic [31:0] consumer;
  logic [31:0] producer;

  logic [LINKS-1:0] calib_table_valid;
  logic [LINKS-1:0] calib_table_ready;
  bx_table_req_t [LINKS-1:0] calib_table_req;
  logic [LINKS-1:0] calib_table_rsp_valid;
  bx_table_rsp_t [LINKS-1:0] calib_table_rsp;

  logic map_valid;
  logic map_ready;
  bx_table_req_t map_req;
  logic map_rsp_valid;
  bx_table_rsp_t map_rsp;
  logic ring_valid;
  logic ring_ready;
  bx_table_req_t ring_req;
  logic ring_rsp_valid;
  bx_table_rsp_t ring_rsp;

  logic [LINKS-1:0] swap_pending;
  logic [LINKS-1:0] stalled;
  logic frame_open;
  logic frame_close_event;
  logic hist_done;
  logic lmode_done;
  logic close_done;
  logic stats_done;
  logic init_done;

  bx_counter_t [LINKS-1:0][LINK_COUNTERS-1:0] link_counters;
  bx_counter_t [STAGE_COUNTERS-1:0] stage_counters;

  logic [LINKS-1:0] link_error_event;
  logic [LINKS-1:0] link_watchdog_event;
  logic hist_error_event;
  logic lmode_loss_event;
  logic lmode_error_event;
  logic buffer_done_event;

  // Lanes
  logic [LINKS-1:0] rx_valid;
  logic [LINKS-1:0] rx_ready;
  bx_single_item_t [LINKS-1:0] rx_item;
  bx_era_t [LINKS-1:0] rx_era;
  logic [LINKS-1:0] cal_valid;
  logic [LINKS-1:0] cal_ready;
  bx_single_item_t [LINKS-1:0] cal_item;
  bx_era_t [LINKS-1:0] cal_era;
  logic [LINKS-1:0] lane_valid;
  logic [LINKS-1:0] lane_ready;
  logic [LINKS-1:0] lane_room;
  logic [LINKS-1:0] merge_lane_valid;
  logic [LINKS-1:0] merge_lane_ready;
  bx_single_item_t [LINKS-1:0] lane_item;
  bx_era_t [LINKS-1:0] lane_era;
  bx_time_t [LINKS-1:0] lane_floor;
  bx_era_t [LINKS-1:0] lane_floor_era;

  for (genvar link = 0; link < LINKS; link++) begin : g_lane
    localparam int unsigned LANE_RESET = RESET_LANE_BASE + RESETS_PER_LANE * link;

    bx_counter_t [LINK_RX_COUNTERS-1:0] rx_counters;
    bx_counter_t [  CALIB_COUNTERS-1:0] calib_counters;
    bx_counter_t [REORDER_COUNTERS-1:0] reorder_counters;

    bx_link_rx #(
        .CFG(CFG),
        .LINK_INDEX(link),
        .link_req_t(link_req_t),
        .link_rsp_t(link_rsp_t)
    ) u_link_rx (
        .clk_i(clk_i),
        .rst_ni(rst_n[LANE_RESET+RESET_LINK_RX]),
        .link_req_i(link_req_i[link]),
        .link_rsp_o(link_rsp_o[link]),
        .enable_i(settings.link_enable[link]),
        .timebase_i(timebase_i),
        .watchdog_limit_i(settings.watchdog_limit),
        .horizon_i(settings.horizon),
        .out_valid_o(rx_valid[link]),
        .out_ready_i(rx_ready[link]),
        .out_item_o(rx_item[link]),
        .out_era_o(rx_era[link]),
        .stalled_o(stalled[link]),
        .counters_o(rx_counters),
        .error_event_o(link_error_event[link]),
        .watchdog_event_o(link_watchdog_event[link])
    );

    bx_calib #(
        .CFG(CFG),
        .LINK_INDEX(link)
    ) u_calib (
        .clk_i(clk_i),
        .rst_ni(rst_n[LANE_RESET+RESET_CALIB]),
        .in_valid_i(rx_valid[link]),
        .in_ready_o(rx_ready[link]),
        .in_item_i(rx_item[link]),
        .in_era_i(rx_era[link]),
        .out_valid_o(cal_valid[link]),
        .out_ready_i(cal_ready[link]),
        .out_item_o(cal_item[link]),
        .out_era_o(cal_era[link]),
        .table_valid_i(calib_table_valid[link]),
        .table_ready_o(calib_table_ready[link]),
        .table_req_i(calib_table_req[link]),
        .table_rsp_valid_o(calib_table_rsp_valid[link]),
        .table_rsp_o(calib_table_rsp[link]),
        .swap_arm_i(swap_arm),
        .swap_time_i(frame_ctl.swap_time),
        .swap_era_i(frame_ctl.start_era),
        .lane_floor_i(lane_floor[link]),
        .lane_floor_era_i(lane_floor_era[link]),
        .timebase_i(timebase_i),
        .watchdog_limit_i(settings.watchdog_limit),
        .swap_pending_o(swap_pending[link]),
        .counters_o(calib_counters)
    );

    bx_reorder #(
        .CFG(CFG)
    ) u_reorder (
        .clk_i(clk_i),
        .rst_ni(rst_n[LANE_RESET+RESET_REORDER]),
        .in_valid_i(cal_valid[link]),
        .in_ready_o(cal_ready[link]),
        .in_item_i(cal_item[link]),
        .in_era_i(cal_era[link]),
        .out_valid_o(lane_valid[link]),
        .out_ready_i(lane_ready[link]),
        .out_item_o(lane_item[link]),
        .out_era_o(lane_era[link]),
        .enable_i(settings.link_enable[link]),
        .timebase_i(timebase_i),
        .horizon_i(settings.horizon),
        .lane_floor_o(lane_floor[link]),
        .lane_floor_era_o(lane_floor_era[link]),
        .counters_o(reorder_counters)
    );

    // Gather per-link counters in register order
    assign link_counters[link] = {reorder_counters, calib_counters, rx_counters};
  end

  // Hold a lane while its statistics queue is short of room
  assign merge_lane_valid = lane_valid & lane_room;
  assign lane_ready = merge_lane_ready & lane_room;

  // Time sort
  logic merged_valid;
  logic merged_ready;
  bx_single_item_t merged_item;
  bx_counter_t [MERGE_COUNTERS-1:0] merge_counters;

  bx_merge #(
      .CFG(CFG)
  ) u_merge (
      .clk_i(clk_i),
      .rst_ni(rst_n[RESET_MERGE]),
      .lane_valid_i(merge_lane_valid),
      .lane_ready_o(merge_lane_ready),
      .lane_item_i(lane_item),
      .lane_enable_i(settings.link_enable[LINKS-1:0]),
      .frame_ctl_i(frame_ctl),
      .arm_i(arm),
      .timebase_i(timebase_i),
      .out_valid_o(merged_valid),
      .out_ready_i(merged_ready),
      .out_item_o(merged_item),
      .frame_open_o(frame_open),
      .frame_close_event_o(frame_close_event),
      .counters_o(merge_counters),
      .counter_clear_i(arm)
  );

  // Fork to both window engines
  logic coinc_in_valid;
  logic coinc_in_ready;
  bx_single_item_t coinc_in_item;
  logic delay_in_valid;
  logic delay_in_ready;
  bx_single_item_t delay_in_item;

  bx_fork #(
      .item_t(bx_single_item_t),
      .DEPTH (FORK_DEPTH)
  ) u_engine_fork (
      .clk_i(clk_i),
      .rst_ni(rst_n[RESET_FORK]),
      .in_valid_i(merged_valid),
      .in_ready_o(merged_ready),
      .in_item_i(merged_item),
      .a_valid_o(coinc_in_valid),
      .a_ready_i(coinc_in_ready),
      .a_item_o(coinc_in_item),
      .b_valid_o(delay_in_valid),
      .b_ready_i(delay_in_ready),
      .b_item_o(delay_in_item)
  );

  // Prompt window engine
  logic prompt_valid;
  logic prompt_ready;
  bx_pair_item_t prompt_item;
  bx_counter_t [COINC_COUNTERS-1:0] coinc_counters;

  bx_coinc #(
      .CFG(CFG)
  ) u_coinc (
      .clk_i(clk_i),
      .rst_ni(rst_n[RESET_COINC]),
      .in_valid_i(coinc_in_valid),
      .in_ready_o(coinc_in_ready),
      .in_item_i(coinc_in_item),
      .window_i(settings.prompt_window),
      .policy_i(settings.prompt_policy),
      .sector_accept_i(settings.sector_accept),
      .out_valid_o(prompt_valid),
      .out_ready_i(prompt_ready),
      .out_item_o(prompt_item),
      .counters_o(coinc_counters),
      .counter_clear_i(arm)
  );

  // Delayed window engine
  logic delayed_valid;
  logic delayed_ready;
  bx_pair_item_t delayed_item;
  bx_counter_t [DELAY_COUNTERS-1:0] delay_counters;

  bx_delay #(
      .CFG(CFG)
  ) u_delay (
      .clk_i(clk_i),
      .rst_ni(rst_n[RESET_DELAY]),
      .in_valid_i(delay_in_valid),
      .in_ready_o(delay_in_ready),
      .in_item_i(delay_in_item),
      .window_i(settings.prompt_window),
      .delay_i(settings.delay),
      .policy_i(settings.delayed_policy),
      .sector_accept_i(settings.sector_accept),
      .out_valid_o(delayed_valid),
      .out_ready_i(delayed_ready),
      .out_item_o(delayed_item),
      .counters_o(delay_counters),
      .counter_clear_i(arm)
  );

  // Binner
  logic bin_valid;
  logic bin_ready;
  bx_bin_item_t bin_item;
  logic record_valid;
  logic record_ready;
  bx_record_item_t record_item;
  bx_counter_t [LOR_COUNTERS-1:0] lor_counters;

  bx_lor #(
      .CFG(CFG)
  ) u_lor (
      .clk_i(clk_i),
      .rst_ni(rst_n[RESET_LOR]),
      .prompt_valid_i(prompt_valid),
      .prompt_ready_o(prompt_ready),
      .prompt_item_i(prompt_item),
      .delayed_valid_i(delayed_valid),
      .delayed_ready_o(delayed_ready),
      .delayed_item_i(delayed_item),
      .settings_i(settings),
      .map_valid_i(map_valid),
      .map_ready_o(map_ready),
      .map_req_i(map_req),
      .map_rsp_valid_o(map_rsp_valid),
      .map_rsp_o(map_rsp),
      .ring_valid_i(ring_valid),
      .ring_ready_o(ring_ready),
      .ring_req_i(ring_req),
      .ring_rsp_valid_o(ring_rsp_valid),
      .ring_rsp_o(ring_rsp),
      .bin_valid_o(bin_valid),
      .bin_ready_i(bin_ready),
      .bin_item_o(bin_item),
      .record_valid_o(record_valid),
      .record_ready_i(record_ready),
      .record_item_o(record_item),
      .counters_o(lor_counters),
      .counter_clear_i(arm)
  );

  // Histogram
  bx_counter_t [HIST_COUNTERS-1:0] hist_counters;

  bx_hist #(
      .CFG(CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_hist (
      .clk_i(clk_i),
      .rst_ni(rst_n[RESET_HIST]),
      .in_valid_i(bin_valid),
      .in_ready_o(bin_ready),
      .in_item_i(bin_item),
      .axi_req_o(hist_req_o),
      .axi_rsp_i(hist_rsp_i),
      .done_o(hist_done),
      .error_event_o(hist_error_event),
      .counters_o(hist_counters),
      .counter_clear_i(arm)
  );

  // Statistics and their dump through the list-mode master
  logic dump_cmd_valid;
  logic dump_cmd_ready;
  bx_addr_t dump_cmd_address;
  logic [3:0] dump_cmd_len;
  logic dump_cmd_final;
  logic dump_beat_valid;
  logic dump_beat_ready;
  logic [AXI_DATA_W-1:0] dump_beat_data;
  logic dump_done;

  bx_stats #(
      .CFG(CFG)
  ) u_stats (
      .clk_i(clk_i),
      .rst_ni(rst_n[RESET_STATS]),
      .lane_valid_i(lane_valid),
      .lane_ready_i(lane_ready),
      .lane_era_i(lane_era),
      .lane_item_i(lane_item),
      .frame_ctl_i(frame_ctl),
      .arm_i(arm),
      .close_done_i(close_done),
      .settings_i(settings),
      .link_counters_i(link_counters),
      .stage_counters_i(stage_counters),
      .dump_cmd_valid_o(dump_cmd_valid),
      .dump_cmd_ready_i(dump_cmd_ready),
      .dump_cmd_address_o(dump_cmd_address),
      .dump_cmd_len_o(dump_cmd_len),
      .dump_cmd_final_o(dump_cmd_final),
      .dump_beat_valid_o(dump_beat_valid),
      .dump_beat_ready_i(dump_beat_ready),
      .dump_beat_data_o(dump_beat_data),
      .dump_done_i(dump_done),
      .lane_room_o(lane_room),
      .init_done_o(init_done),
      .done_o(stats_done)
  );

  // List mode
  bx_counter_t [LMODE_COUNTERS-1:0] lmode_counters;

  bx_lmode #(
      .CFG(CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_lmode (
      .clk_i(clk_i),
      .rst_ni(rst_n[RESET_LMODE]),
      .in_valid_i(record_valid),
      .in_ready_o(record_ready),
      .in_item_i(record_item),
      .settings_i(settings),
      .frame_ctl_i(frame_ctl),
      .consumer_i(consumer),
      .gate_i(gate_i),
      .timebase_i(timebase_i),
      .axi_req_o(lmode_req_o),
      .axi_rsp_i(lmode_rsp_i),
      .producer_o(producer),
      .buffer_done_event_o(buffer_done_event),
      .loss_event_o(lmode_loss_event),
      .error_event_o(lmode_error_event),
      .done_o(lmode_done),
      .counters_o(lmode_counters),
      .counter_clear_i(arm),
      .dump_cmd_valid_i(dump_cmd_valid),
      .dump_cmd_ready_o(dump_cmd_ready),
      .dump_cmd_address_i(dump_cmd_address),
      .dump_cmd_len_i(dump_cmd_len),
      .dump_cmd_final_i(dump_cmd_final),
      .dump_beat_valid_i(dump_beat_valid),
      .dump_beat_ready_o(dump_beat_ready),
      .dump_beat_data_i(dump_beat_data),
      .dump_done_o(dump_done)
  );

  // Gather per-stage counters in register order
  always_comb begin
    stage_counters = '0;
    stage_counters[STAGE_CNT_BEFORE_START] = merge_counters[0];
    stage_counters[STAGE_CNT_AFTER_STOP] = merge_counters[1];
    stage_counters[STAGE_CNT_BETWEEN_FRAMES] = merge_counters[2];
    stage_counters[STAGE_CNT_MERGED] = merge_counters[3];
    for (int index = 0; index < COINC_COUNTERS; index++) begin
      stage_counters[32'(STAGE_CNT_PROMPT_GROUPS)+index] = coinc_counters[index];
    end
    for (int index = 0; index < DELAY_COUNTERS; index++) begin
      stage_counters[32'(STAGE_CNT_DELAYED_GROUPS)+index] = delay_counters[index];
    end
    stage_counters[STAGE_CNT_RING_DROPS]   = lor_counters[0];
    stage_counters[STAGE_CNT_RADIAL_DROPS] = lor_counters[1];
    for (int index = 0; index < HIST_COUNTERS; index++) begin
      stage_counters[32'(STAGE_CNT_SATURATED_PROMPT)+index] = hist_counters[index];
    end
    for (int index = 0; index < LMODE_COUNTERS; index++) begin
      stage_counters[32'(STAGE_CNT_RECORDS_PROMPT)+index] = lmode_counters[index];
    end
  end

  // Registers, tables and frames
  bx_ctrl #(
      .CFG(CFG),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_ctrl (
      .clk_i(clk_i),
      .rst_ni(rst_n[RESET_CTRL]),
      .lite_req_i(lite_req_i),
      .lite_rsp_o(lite_rsp_o),
      .irq_o(irq_o),
      .timebase_i(timebase_i),
      .settings_o(settings),
      .frame_ctl_o(frame_ctl),
      .arm_o(arm),
      .swap_arm_o(swap_arm),
      .calib_valid_o(calib_table_valid),
      .calib_ready_i(calib_table_ready),
      .calib_req_o(calib_table_req),
      .calib_rsp_valid_i(calib_table_rsp_valid),
      .calib_rsp_i(calib_table_rsp),
      .map_valid_o(map_valid),
      .map_ready_i(map_ready),
      .map_req_o(map_req),
      .map_rsp_valid_i(map_rsp_valid),
      .map_rsp_i(map_rsp),
      .ring_valid_o(ring_valid),
      .ring_ready_i(ring_ready),
      .ring_req_o(ring_req),
      .ring_rsp_valid_i(ring_rsp_valid),
      .ring_rsp_i(ring_rsp),
      .swap_pending_i(swap_pending),
      .stalled_i(stalled),
      .frame_open_i(frame_open),
      .frame_close_event_i(frame_close_event),
      .hist_done_i(hist_done),
      .lmode_done_i(lmode_done),
      .init_done_i(init_done),
      .close_done_o(close_done),
      .stats_done_i(stats_done),
      .link_counters_i(link_counters),
      .stage_counters_i(stage_counters),
      .consumer_o(consumer),
      .producer_i(producer),
      .link_watchdog_i(|link_watchdog_event),
      .link_error_i(|link_error_event),
      .hist_error_i(hist_error_event),
      .lmode_loss_i(lmode_loss_event),
      .lmode_error_i(lmode_error_event),
      .buffer_done_i(buffer_done_event)
  );

`ifndef SYNTHESIS
  // Reset state of the ports
  assert property (@(posedge clk_i) !rst_n[RESET_HIST] |-> !hist_req_o.aw_valid && !hist_req_o.w_valid
                   && !hist_req_o.ar_valid);
  assert property (@(posedge clk_i) !rst_n[RESET_LMODE] |-> !lmode_req_o.aw_valid && !lmode_req_o.w_valid
                   && !lmode_req_o.ar_valid);
  assert property (@(posedge clk_i) !rst_n[RESET_CTRL] |-> !irq_o && !lite_rsp_o.aw_ready
                   && !lite_rsp_o.w_ready && !lite_rsp_o.ar_ready && !lite_rsp_o.b_valid
                   && !lite_rsp_o.r_valid);
  for (genvar link = 0; link < LINKS; link++) begin : g_link_reset_check
    localparam int unsigned LINK_RX_RESET = RESET_LANE_BASE + RESETS_PER_LANE * link + RESET_LINK_RX;

    assert property (@(posedge clk_i) !rst_n[LINK_RX_RESET] |-> !link_rsp_o[link].tready);
  end

  // Cover points
  logic cover_traffic;
  always_comb begin
    cover_traffic = hist_req_o.ar_valid || hist_req_o.aw_valid || lmode_req_o.aw_valid ||
        lmode_req_o.w_valid;
    for (int unsigned link = 0; link < LINKS; link++) begin
      cover_traffic = cover_traffic || link_req_i[link].tvalid;
    end
  end

  CoverResetMidTraffic :
  cover property (@(posedge clk_i) rst_ni && cover_traffic ##1 !rst_ni);
`endif

endmodule
