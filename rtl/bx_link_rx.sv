// Link receiver

module bx_link_rx
  import bx_pkg::*;
  import bx_link_rx_pkg::*;
#(
    parameter bx_cfg_t CFG = BX_CFG_DEFAULT,
    parameter int unsigned LINK_INDEX = 0,
    parameter type link_req_t = bx_link_req_t,
    parameter type link_rsp_t = bx_link_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  link_req_t link_req_i,
    output link_rsp_t link_rsp_o,

    input logic            enable_i,
    input bx_time_t        timebase_i,
    input logic     [19:0] watchdog_limit_i,
    input logic     [19:0] horizon_i,

    output logic            out_valid_o,
    input  logic            out_ready_i,
    output bx_single_item_t out_item_o,
    output bx_era_t         out_era_o,

    output logic                               stalled_o,
    output bx_counter_t [LINK_RX_COUNTERS-1:0] counters_o,
    output logic                               error_event_o,
    output logic                               watchdog_event_o
);

  localparam int unsigned COUNT_W = 5;
  localparam int unsigned LIMIT_W = 20;

  // Register the time base and settings
  bx_era_t                timebase_era;
  bx_era_t                timebase_era_q;
  bx_time_t               timebase_q;
  logic     [LIMIT_W-1:0] limit_q;
  logic     [  LIMIT_W:0] negative_limit_q;
  bx_time_t               synth_offset_q;
  logic                   load_q;
  logic                   load;

  // Sample the time base in reset too, so the reference loads it from the last cycle of reset
  always_ff @(posedge clk_i) begin
    timebase_q <= timebase_i;
    limit_q <= watchdog_limit_i;
    negative_limit_q <= (LIMIT_W + 1)'(1 << LIMIT_W) - (LIMIT_W + 1)'(watchdog_limit_i);
    synth_offset_q <= TIME_W'(signed'({1'b0, horizon_i}) - signed'({1'b0, watchdog_limit_i}));
  end

  // Count the eras of the time base
  bx_time_era u_era (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .timebase_i(timebase_i),
      .era_o     (timebase_era)
  );

  // Hold the era at zero through reset, so the sample that R loads from the last cycle of reset is in era 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b1;
      timebase_era_q <= '0;
    end else begin
      load_q <= 1'b0;
      timebase_era_q <= timebase_era;
    end
  end

  // Reference and newest time follow the time base after reset and while disabled
  assign load = load_q || !enable_i;

  // Check framing, CRC and sequence
  logic                      link_ready;
  logic                      buffer_full;
  logic                      store;
  logic        [       63:0] word;
  logic                      rollback;
  logic                      packet_good;
  logic                      packet_bad_crc;
  logic                      framing_error;
  bx_rx_kind_e               packet_kind;
  logic        [COUNT_W-1:0] packet_count;
  logic                      sequence_gap;
  logic        [       15:0] packets_missing;

  bx_link_rx_frame #(
      .link_req_t(link_req_t),
      .link_rsp_t(link_rsp_t)
  ) u_frame (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .link_req_i       (link_req_i),
      .link_rsp_o       (link_rsp_o),
      .link_ready_o     (link_ready),
      .enable_i         (enable_i),
      .buffer_full_i    (buffer_full),
      .store_o          (store),
      .word_o           (word),
      .rollback_o       (rollback),
      .packet_good_o    (packet_good),
      .packet_bad_crc_o (packet_bad_crc),
      .framing_error_o  (framing_error),
      .packet_kind_o    (packet_kind),
      .packet_count_o   (packet_count),
      .sequence_gap_o   (sequence_gap),
      .packets_missing_o(packets_missing)
  );

  // Hold packets until their trailer passes
  logic         advance;
  logic         read_valid;
  bx_rx_entry_t read_entry;

  bx_link_rx_buffer u_buffer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .store_i      (store),
      .store_entry_i('{kind: packet_kind, word: word}),
      .commit_i     (packet_good),
      .rollback_i   (rollback),
      .full_o       (buffer_full),
      .advance_i    (advance),
      .out_valid_o  (read_valid),
      .out_entry_o  (read_entry)
  );

  // Extend and check the times
  bx_rx_kind_e checked_kind;
  bx_time_t    checked_time;
  bx_era_t     checked_era;
  bx_crystal_t checked_crystal;
  bx_energy_t  checked_energy;
  logic        accept;
  logic        range_error;
  logic        time_error;
  bx_long_t    newest;
  logic        stalled;

  bx_link_rx_time #(
      .CFG(CFG),
      .LINK_INDEX(LINK_INDEX)
  ) u_time (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .advance_i       (advance),
      .timebase_i      (timebase_q),
      .timebase_era_i  (timebase_era_q),
      .limit_i         (limit_q),
      .negative_limit_i(negative_limit_q),
      .load_i          (load),
      .stalled_i       (stalled),
      .in_valid_i      (read_valid),
      .in_entry_i      (read_entry),
      .out_kind_o      (checked_kind),
      .out_time_o      (checked_time),
      .out_era_o       (checked_era),
      .out_crystal_o   (checked_crystal),
      .out_energy_o    (checked_energy),
      .accept_o        (accept),
      .range_error_o   (range_error),
      .time_error_o    (time_error),
      .newest_o        (newest)
  );

  // Watch the newest time
  logic     push_ready;
  logic     synth_due;
  logic     synth_take;
  bx_time_t synth_time;
  bx_era_t  synth_era;
  logic     stall_enter;

  bx_link_rx_watchdog u_watchdog (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .timebase_i      (timebase_q),
      .timebase_era_i  (timebase_era_q),
      .limit_i         (limit_q),
      .negative_limit_i(negative_limit_q),
      .synth_offset_i  (synth_offset_q),
      .load_i          (load),
      .accept_i        (accept),
      .newest_i        (newest),
      .push_ready_i    (push_ready),
      .synth_due_o     (synth_due),
      .synth_take_o    (synth_take),
      .synth_time_o    (synth_time),
      .synth_era_o     (synth_era),
      .stalled_o       (stalled),
      .stall_enter_o   (stall_enter)
  );

  // A synthetic heartbeat takes the output slot and holds the pipeline for one cycle
  assign advance = push_ready && !synth_due;

  // Build the output item
  typedef struct packed {
    bx_era_t         era;
    bx_single_item_t item;
  } output_t;

  logic    push_valid;
  output_t push_item;
  output_t out_item;

  always_comb begin
    push_item = '0;
    push_item.item.single.link = LINK_W'(LINK_INDEX);
    if (synth_due) begin
      push_item.era = synth_era;
      push_item.item.kind = ITEM_MARKER;
      push_item.item.single.timestamp = synth_time;
    end else begin
      push_item.era = checked_era;
      push_item.item.kind = (checked_kind == KIND_SINGLE) ? ITEM_SINGLE : ITEM_MARKER;
      push_item.item.single.timestamp = checked_time;
      if (checked_kind == KIND_SINGLE) begin
        push_item.item.single.crystal = checked_crystal;
        push_item.item.single.energy  = checked_energy;
      end
    end
  end

  assign push_valid = synth_take || accept;

  bx_reg_slice #(
      .item_t(output_t)
  ) u_output_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_valid),
      .in_ready_o (push_ready),
      .in_item_i  (push_item),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_item_o (out_item)
  );

  assign out_item_o = out_item.item;
  assign out_era_o  = out_item.era;

  // Count events
  bx_link_rx_counters u_counters (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .packet_good_i    (packet_good),
      .packet_single_i  (packet_kind == KIND_SINGLE),
      .packet_count_i   (packet_count),
      .packet_bad_crc_i (packet_bad_crc),
      .framing_error_i  (framing_error),
      .sequence_gap_i   (sequence_gap),
      .packets_missing_i(packets_missing),
      .range_error_i    (range_error),
      .time_error_i     (time_error),
      .stall_enter_i    (stall_enter),
      .tready_low_i     (enable_i && !link_ready),
      .counters_o       (counters_o),
      .error_event_o    (error_event_o),
      .watchdog_event_o (watchdog_event_o)
  );

  assign stalled_o = stalled;

`ifndef SYNTHESIS
  // Count the items taken from both sources and not yet sent
  int unsigned items_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      items_owed_q <= 0;
    end else begin
      items_owed_q <= items_owed_q + 32'(accept) + 32'(synth_take) - 32'(out_valid_o && out_ready_i);
    end
  end

  PushNeverDropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid |-> items_owed_q < 2);
  PushOneSource :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      items_owed_q == 32'(out_valid_o) + 32'(!push_ready));
`endif

endmodule
