// List-mode writer

module bx_lmode
  import bx_pkg::*;
  import bx_lmode_pkg::*;
#(
    // List mode has no build-size dependence, and the parameter keeps the common unit interface
    /* verilator lint_off UNUSEDPARAM */
    parameter bx_cfg_t CFG = BX_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter type axi_req_t = bx_axi_req_t,
    parameter type axi_rsp_t = bx_axi_rsp_t
) (
    input logic clk_i,
    // Readies are gated with the reset to stay low in reset, so the reset also reaches flop inputs
    // that are held in reset whenever it is low
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic            in_valid_i,
    output logic            in_ready_o,
    input  bx_record_item_t in_item_i,

    // Only the ring, producer address and idle timeout settings are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input bx_settings_t         settings_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input bx_frame_ctl_t        frame_ctl_i,
    input logic          [31:0] consumer_i,

    input logic     [3:0] gate_i,
    input bx_time_t       timebase_i,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output logic [31:0] producer_o,
    output logic        buffer_done_event_o,
    output logic        loss_event_o,
    output logic        error_event_o,
    output logic        done_o,

    output bx_counter_t [5:0] counters_o,
    input  logic              counter_clear_i,

    input  logic                      dump_cmd_valid_i,
    output logic                      dump_cmd_ready_o,
    input  bx_addr_t                  dump_cmd_address_i,
    input  logic     [           3:0] dump_cmd_len_i,
    input  logic                      dump_cmd_final_i,
    input  logic                      dump_beat_valid_i,
    output logic                      dump_beat_ready_o,
    input  logic     [AXI_DATA_W-1:0] dump_beat_data_i,
    output logic                      dump_done_o
);

  localparam int unsigned DESCRIPTOR_DEPTH = 4;
  // Size the command queue for two commands a beat
  // Every waiting command but an idle completion of no data has a beat in the record queue, and such a completion
  // follows a command of its own buffer. Buffers that start on the last beat of a 4 KiB page and go idle after that
  // beat give two commands a beat, so 31 queued beats can have 63 commands waiting on them.
  localparam int unsigned CMD_DEPTH = 2 * QUEUE_BEATS;
  localparam int unsigned DESCRIPTOR_COUNT_W = $clog2(DESCRIPTOR_DEPTH + 1);
  localparam int unsigned CMD_COUNT_W = $clog2(CMD_DEPTH + 1);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_BEATS + 1);

  typedef enum logic [2:0] {
    COUNTER_RECORDS_PROMPT = 3'd0,
    COUNTER_RECORDS_DELAYED = 3'd1,
    COUNTER_LOST_PROMPT = 3'd2,
    COUNTER_LOST_DELAYED = 3'd3,
    COUNTER_LOST_OTHER = 3'd4,
    COUNTER_ERRORS = 3'd5
  } counter_e;

  // Record formatter
  logic                    record_valid;
  logic                    record_ready;
  bx_record_t              record;
  bx_record_class_e        record_class;
  logic             [ 3:0] record_levels;
  logic                    record_gate_loss;
  logic             [31:0] record_lost;
  logic                    gate_lost;

  bx_lmode_format u_format (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_i),
      .in_ready_o     (in_ready_o),
      .in_item_i      (in_item_i),
      .frame_ctl_i    (frame_ctl_i),
      .arm_i          (counter_clear_i),
      .gate_i         (gate_i),
      .timebase_i     (timebase_i),
      .out_valid_o    (record_valid),
      .out_ready_i    (record_ready),
      .out_record_o   (record),
      .out_class_o    (record_class),
      .out_levels_o   (record_levels),
      .out_gate_loss_o(record_gate_loss),
      .out_lost_o     (record_lost),
      .gate_lost_o    (gate_lost)
  );

  // Descriptor fetch
  logic                                    descriptor_valid;
  logic                                    descriptor_ready;
  bx_descriptor_t                          descriptor;
  logic           [DESCRIPTOR_COUNT_W-1:0] descriptor_count;
  logic                                    descriptor_expected;
  logic                                    place_open;
  logic           [                  31:0] next_index;
  logic                                    fetch_error;
  logic                                    flush;

  // Drop prefetched descriptors at an arm, so ring settings changed between frames take effect.
  assign flush = counter_clear_i && !place_open;

  // Register the ring settings and the consumer index
  // The ownership test sits deep in the input and loss logic, so it takes the settings a cycle
  // after they are written. A returned buffer is then seen a cycle late, and never early.
  bx_addr_t        ring_base_q;
  logic     [15:0] ring_size_q;
  bx_addr_t        producer_address_q;
  logic     [23:0] idle_timeout_q;
  logic     [31:0] consumer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_base_q <= '0;
      ring_size_q <= 16'd2;
      producer_address_q <= '0;
      idle_timeout_q <= '0;
      consumer_q <= '0;
    end else begin
      ring_base_q <= settings_i.ring_base;
      ring_size_q <= settings_i.ring_size;
      producer_address_q <= settings_i.producer_address;
      idle_timeout_q <= settings_i.idle_timeout;
      consumer_q <= consumer_i;
    end
  end

  // Read no descriptor before the first frame arm, because the ring is not programmed until then
  logic fetch_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_enable_q <= 1'b0;
    end else if (counter_clear_i) begin
      fetch_enable_q <= 1'b1;
    end
  end

  bx_lmode_fetch #(
      .DEPTH(DESCRIPTOR_DEPTH)
  ) u_fetch (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ring_base_i          (ring_base_q),
      .ring_size_i          (ring_size_q),
      .consumer_i           (consumer_q),
      .enable_i             (fetch_enable_q),
      .flush_i              (flush),
      .flush_index_i        (next_index),
      .ar_valid_o           (axi_req_o.ar_valid),
      .ar_ready_i           (axi_rsp_i.ar_ready),
      .ar_o                 (axi_req_o.ar),
      .r_valid_i            (axi_rsp_i.r_valid),
      .r_ready_o            (axi_req_o.r_ready),
      .r_i                  (axi_rsp_i.r),
      .descriptor_valid_o   (descriptor_valid),
      .descriptor_ready_i   (descriptor_ready),
      .descriptor_o         (descriptor),
      .descriptor_count_o   (descriptor_count),
      .descriptor_expected_o(descriptor_expected),
      .error_o              (fetch_error)
  );

  // Placement
  logic                              beat_push;
  logic          [   AXI_DATA_W-1:0] beat_in;
  logic          [QUEUE_COUNT_W-1:0] beat_count;
  logic                              beat_push_ready;
  logic                              beat_valid;
  logic                              beat_ready;
  logic          [   AXI_DATA_W-1:0] beat;
  logic                              cmd_push;
  bx_burst_cmd_t                     cmd_in;
  logic          [  CMD_COUNT_W-1:0] cmd_count;
  logic                              cmd_push_ready;
  logic                              cmd_valid;
  logic                              cmd_ready;
  bx_burst_cmd_t                     cmd;
  logic                              record_prompt;
  logic                              record_delayed;
  logic                              lost_prompt;
  logic                              lost_delayed;
  logic          [              1:0] lost_other;
  logic                              loss_event;

  bx_lmode_place #(
      .DESCRIPTOR_DEPTH(DESCRIPTOR_DEPTH),
      .CMD_DEPTH       (CMD_DEPTH)
  ) u_place (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .in_valid_i           (record_valid),
      .in_ready_o           (record_ready),
      .in_record_i          (record),
      .in_class_i           (record_class),
      .in_levels_i          (record_levels),
      .in_gate_loss_i       (record_gate_loss),
      .in_lost_i            (record_lost),
      .gate_lost_i          (gate_lost),
      .frame_number_i       (frame_ctl_i.frame_number),
      .idle_timeout_i       (idle_timeout_q),
      .arm_i                (counter_clear_i),
      .descriptor_valid_i   (descriptor_valid),
      .descriptor_ready_o   (descriptor_ready),
      .descriptor_i         (descriptor),
      .descriptor_count_i   (descriptor_count),
      .descriptor_expected_i(descriptor_expected),
      .beat_valid_o         (beat_push),
      .beat_o               (beat_in),
      .beat_count_i         (beat_count),
      .cmd_valid_o          (cmd_push),
      .cmd_o                (cmd_in),
      .cmd_count_i          (cmd_count),
      .open_o               (place_open),
      .next_index_o         (next_index),
      .record_prompt_o      (record_prompt),
      .record_delayed_o     (record_delayed),
      .lost_prompt_o        (lost_prompt),
      .lost_delayed_o       (lost_delayed),
      .lost_other_o         (lost_other),
      .loss_event_o         (loss_event)
  );

  // Record queue
  bx_fifo_ram #(
      .item_t(logic [AXI_DATA_W-1:0]),
      .DEPTH (QUEUE_BEATS)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_push),
      .in_ready_o (beat_push_ready),
      .in_item_i  (beat_in),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_ready),
      .out_item_o (beat),
      .count_o    (beat_count)
  );

  // Burst commands
  bx_fifo_ram #(
      .item_t(bx_burst_cmd_t),
      .DEPTH (CMD_DEPTH)
  ) u_cmd_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_push),
      .in_ready_o (cmd_push_ready),
      .in_item_i  (cmd_in),
      .out_valid_o(cmd_valid),
      .out_ready_i(cmd_ready),
      .out_item_o (cmd),
      .count_o    (cmd_count)
  );

  // Register the dump commands
  // The write engine takes a command in the cycle it wins the address channel, so the slice
  // keeps its ready away from the dump command port.
  typedef struct packed {
    bx_addr_t   address;
    logic [3:0] len;
    logic       final_burst;
  } dump_cmd_t;

  logic      dump_cmd_valid;
  logic      dump_cmd_ready;
  dump_cmd_t dump_cmd;

  bx_reg_slice #(
      .item_t(dump_cmd_t)
  ) u_dump_cmd_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(dump_cmd_valid_i),
      .in_ready_o(dump_cmd_ready_o),
      .in_item_i(
      '{address: dump_cmd_address_i, len: dump_cmd_len_i, final_burst: dump_cmd_final_i}
      ),
      .out_valid_o(dump_cmd_valid),
      .out_ready_i(dump_cmd_ready),
      .out_item_o(dump_cmd)
  );

  // Write engine
  logic write_error;

  bx_lmode_write u_write (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ring_base_i       (ring_base_q),
      .ring_size_i       (ring_size_q),
      .producer_address_i(producer_address_q),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .cmd_i             (cmd),
      .beat_valid_i      (beat_valid),
      .beat_ready_o      (beat_ready),
      .beat_i            (beat),
      .dump_cmd_valid_i  (dump_cmd_valid),
      .dump_cmd_ready_o  (dump_cmd_ready),
      .dump_cmd_address_i(dump_cmd.address),
      .dump_cmd_len_i    (dump_cmd.len),
      .dump_cmd_final_i  (dump_cmd.final_burst),
      .dump_beat_valid_i (dump_beat_valid_i),
      .dump_beat_ready_o (dump_beat_ready_o),
      .dump_beat_data_i  (dump_beat_data_i),
      .dump_done_o       (dump_done_o),
      .aw_valid_o        (axi_req_o.aw_valid),
      .aw_ready_i        (axi_rsp_i.aw_ready),
      .aw_o              (axi_req_o.aw),
      .w_valid_o         (axi_req_o.w_valid),
      .w_ready_i         (axi_rsp_i.w_ready),
      .w_o               (axi_req_o.w),
      .b_valid_i         (axi_rsp_i.b_valid),
      .b_ready_o         (axi_req_o.b_ready),
      .b_i               (axi_rsp_i.b),
      .producer_o        (producer_o),
      .buffer_done_o     (buffer_done_event_o),
      .done_o            (done_o),
      .error_o           (write_error)
  );

  assign error_event_o = fetch_error || write_error;

  // Counters
  bx_counter_t [5:0]      counters_q;
  logic        [5:0][1:0] events;
  logic        [5:0][1:0] increments_q;

  assign events[COUNTER_RECORDS_PROMPT] = 2'(record_prompt);
  assign events[COUNTER_RECORDS_DELAYED] = 2'(record_delayed);
  assign events[COUNTER_LOST_PROMPT] = 2'(lost_prompt);
  assign events[COUNTER_LOST_DELAYED] = 2'(lost_delayed);
  assign events[COUNTER_LOST_OTHER] = lost_other;
  assign events[COUNTER_ERRORS] = 2'(fetch_error) + 2'(write_error);

  // Count the events a cycle late, because the error events come straight from the response
  // ports. The clear leaves the increments alone, so an event already registered is counted
  // after the clear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      increments_q <= '0;
    end else begin
      increments_q <= events;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_q <= '0;
    end else begin
      for (int index = 0; index < 6; index++) begin
        if (counter_clear_i) begin
          counters_q[index] <= '0;
        end else begin
          counters_q[index] <= counters_q[index] + bx_counter_t'(increments_q[index]);
        end
      end
    end
  end

  assign counters_o = counters_q;

  // Raise the loss event a cycle late with the counted events
  // Its drop test runs from the reset-gated readies, so the register keeps that path out of the
  // interrupt logic.
  logic loss_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_event_q <= 1'b0;
    end else begin
      loss_event_q <= loss_event;
    end
  end

  assign loss_event_o = loss_event_q;

`ifndef SYNTHESIS
  InputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_item_i
  ));
  QueueAccepts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_push |-> beat_push_ready);
  CommandsAccept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_push |-> cmd_push_ready);
  QuietInReset :
  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_o.aw_valid && !axi_req_o.w_valid &&
      !axi_req_o.ar_valid && !axi_req_o.b_ready && !axi_req_o.r_ready && !in_ready_o);
  BeatsFollowCommands :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_ready |-> beat_valid);

  // Cover points
  CoverCounterFlush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush);
  CoverResetMidTraffic :
  cover property (@(posedge clk_i) rst_ni && in_valid_i ##1 !rst_ni);
`endif

endmodule
