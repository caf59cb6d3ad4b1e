// List-mode record placement and loss

module bx_lmode_place
  import bx_pkg::*;
  import bx_lmode_pkg::*;
#(
    parameter int unsigned DESCRIPTOR_DEPTH = 4,
    parameter int unsigned CMD_DEPTH = 2 * QUEUE_BEATS,
    localparam int unsigned DESCRIPTOR_COUNT_W = $clog2(DESCRIPTOR_DEPTH + 1),
    localparam int unsigned CMD_COUNT_W = $clog2(CMD_DEPTH + 1),
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_BEATS + 1)
) (
    input logic clk_i,
    // Readies are gated with the reset to stay low in reset, so the reset also reaches flop inputs
    // that are held in reset whenever it is low
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                    in_valid_i,
    output logic                    in_ready_o,
    input  bx_record_t              in_record_i,
    input  bx_record_class_e        in_class_i,
    input  logic             [ 3:0] in_levels_i,
    input  logic                    in_gate_loss_i,
    input  logic             [31:0] in_lost_i,

    input logic        gate_lost_i,
    input logic [15:0] frame_number_i,
    input logic [23:0] idle_timeout_i,
    input logic        arm_i,

    input  logic                                    descriptor_valid_i,
    output logic                                    descriptor_ready_o,
    input  bx_descriptor_t                          descriptor_i,
    input  logic           [DESCRIPTOR_COUNT_W-1:0] descriptor_count_i,
    input  logic                                    descriptor_expected_i,

    output logic                     beat_valid_o,
    output logic [   AXI_DATA_W-1:0] beat_o,
    input  logic [QUEUE_COUNT_W-1:0] beat_count_i,

    output logic                            cmd_valid_o,
    output bx_burst_cmd_t                   cmd_o,
    input  logic          [CMD_COUNT_W-1:0] cmd_count_i,

    output logic        open_o,
    output logic [31:0] next_index_o,

    output logic       record_prompt_o,
    output logic       record_delayed_o,
    output logic       lost_prompt_o,
    output logic       lost_delayed_o,
    output logic [1:0] lost_other_o,
    output logic       loss_event_o
);

  localparam logic [23:0] LOSS_FIELD_MAX = '1;
  localparam int unsigned RECORD_BYTES_SHIFT = 4;

  // Buffer and burst state
  logic                                open_q;
  bx_beat_addr_t                       next_beat_q;
  bx_beat_addr_t                       burst_start_q;
  logic          [                4:0] burst_beats_q;
  logic          [BUFFER_RECORD_W-1:0] remaining_q;
  logic          [BUFFER_RECORD_W-1:0] buffer_records_q;
  logic                                half_valid_q;
  bx_record_t                          half_q;
  logic          [               31:0] buffer_index_q;
  logic          [               31:0] next_index_q;
  logic                                loss_first_q;
  logic          [               23:0] idle_count_q;

  // Loss state
  logic                                loss_pending_q;
  logic                                gate_state_pending_q;
  logic          [               31:0] since_prompt_q;
  logic          [               31:0] since_delayed_q;
  logic          [               31:0] since_other_q;
  logic          [               31:0] since_other_lost;
  logic          [               31:0] since_other_one;
  logic          [               23:0] frame_lost_prompt_q;
  logic          [               23:0] frame_lost_delayed_q;

  // Room checks
  logic          [    QUEUE_COUNT_W:0] queue_free;
  logic                                queue_room_one;
  logic                                queue_room_three;
  logic                                buffer_room_one;
  logic                                buffer_room_three;
  logic                                cmd_room_one;
  logic                                cmd_room_three;
  logic                                room_one;
  logic                                room_three;
  logic                                wait_one;
  logic                                wait_three;
  logic          [  BUFFER_BEAT_W-1:0] head_beats;

  assign head_beats = (descriptor_i.beats == '0) ? BUFFER_BEAT_W'(1) : descriptor_i.beats;
  assign queue_free = (QUEUE_COUNT_W + 1)'(QUEUE_BEATS) - beat_count_i - half_valid_q;
  assign queue_room_one = half_valid_q || (queue_free != '0);
  assign queue_room_three = queue_free >= (QUEUE_COUNT_W + 1)'(2);
  assign buffer_room_one = open_q || (descriptor_count_i != '0);
  assign buffer_room_three = (open_q && (remaining_q >= BUFFER_RECORD_W'(3))) ||
      (open_q && (descriptor_count_i != '0)) ||
      ((descriptor_count_i != '0) && (head_beats >= BUFFER_BEAT_W'(2))) ||
      (descriptor_count_i >= DESCRIPTOR_COUNT_W'(2));
  assign cmd_room_one = cmd_count_i < CMD_COUNT_W'(CMD_DEPTH);
  assign cmd_room_three = cmd_count_i <= CMD_COUNT_W'(CMD_DEPTH - 2);
  assign room_one = queue_room_one && buffer_room_one && cmd_room_one;
  assign room_three = queue_room_three && buffer_room_three && cmd_room_three;

  // An owned descriptor still being read holds the input rather than losing records to read latency.
  assign wait_one = queue_room_one && cmd_room_one && !buffer_room_one && descriptor_expected_i;
  assign wait_three = queue_room_three && cmd_room_three && !buffer_room_three &&
      descriptor_expected_i;

  // Choose between the input, a loss record and a gate state record
  // Dropped gate edges arrive as a gate state record that needs a loss record in front of it, and
  // that record is then placed as the gate state record of the loss.
  logic                  is_close;
  logic                  loss_due;
  logic                  place_gate_state;
  logic                  place_loss;
  logic                  place_input;
  logic                  drop_input;
  logic                  place_valid;
  bx_record_t            place_record;
  bx_loss_record_t       loss_record;
  bx_gate_state_record_t gate_state_record;
  bx_close_record_t      close_record;

  assign is_close = (in_class_i == RECORD_CLASS_CLOSE);
  assign loss_due = loss_pending_q || in_gate_loss_i;
  assign place_gate_state = in_valid_i && gate_state_pending_q && room_one;
  assign place_loss = in_valid_i && !gate_state_pending_q && loss_due && room_three;
  assign place_input = in_valid_i && !gate_state_pending_q && !loss_due && room_one;
  assign drop_input = in_valid_i && !gate_state_pending_q && !is_close &&
      (loss_due ? (!room_three && !wait_three) : (!room_one && !wait_one));
  assign place_valid = place_gate_state || place_loss || place_input;
  assign in_ready_o = place_input || drop_input || (place_gate_state && in_gate_loss_i);

  always_comb begin
    loss_record = '0;
    loss_record.record_type = RECORD_LOSS;
    loss_record.frame_number = frame_number_i;
    loss_record.lost_other = since_other_lost;
    loss_record.lost_delayed = since_delayed_q;
    loss_record.lost_prompt = since_prompt_q;

    gate_state_record = '0;
    gate_state_record.record_type = RECORD_GATE_STATE;
    gate_state_record.levels = in_levels_i;
    gate_state_record.state_time = in_record_i[TIME_W-1:0];

    close_record = in_record_i;
    close_record.lost_prompt = frame_lost_prompt_q;
    close_record.lost_delayed = frame_lost_delayed_q;

    if (place_loss) begin
      place_record = loss_record;
    end else if (place_gate_state) begin
      place_record = gate_state_record;
    end else if (is_close) begin
      place_record = close_record;
    end else begin
      place_record = in_record_i;
    end
  end

  // Locate the record in its buffer
  bx_beat_addr_t                       beat_address;
  logic          [BUFFER_RECORD_W-1:0] remaining;
  logic          [BUFFER_RECORD_W-1:0] remaining_after;
  logic          [BUFFER_RECORD_W-1:0] records_after;
  logic          [                4:0] burst_beats;
  logic          [                4:0] beats_after;
  logic                                burst_empty;
  bx_beat_addr_t                       burst_start;
  logic                                buffer_end;
  logic                                beat_done;
  logic                                page_end;
  logic                                burst_end;
  logic          [               31:0] buffer_index;
  logic                                loss_first;

  assign beat_address = open_q ? next_beat_q : descriptor_i.address;
  assign remaining = open_q ? remaining_q : {head_beats, 1'b0};
  assign remaining_after = remaining - 1'b1;
  assign records_after = (open_q ? buffer_records_q : '0) + 1'b1;
  assign burst_beats = open_q ? burst_beats_q : '0;
  assign burst_empty = !half_valid_q && (burst_beats == '0);
  assign burst_start = burst_empty ? beat_address : burst_start_q;
  assign buffer_end = (remaining_after == '0) || (place_input && is_close);
  assign beat_done = half_valid_q || buffer_end;
  assign beats_after = burst_beats + 5'(beat_done);
  assign page_end = (beat_address[6:0] == '1);
  assign burst_end = buffer_end || (half_valid_q && ((beats_after == 5'(MAX_BURST_BEATS)) || page_end));
  assign buffer_index = open_q ? buffer_index_q : next_index_q;
  assign loss_first = open_q ? loss_first_q : place_loss;

  // Complete an idle buffer
  logic                    idle_close;
  logic              [4:0] idle_beats;
  bx_buffer_status_t       place_status;
  bx_buffer_status_t       idle_status;

  assign idle_close = !place_valid && open_q && (idle_timeout_i != '0) &&
      (idle_count_q >= idle_timeout_i) && cmd_room_one;
  assign idle_beats = burst_beats_q + 5'(half_valid_q);

  always_comb begin
    place_status = '0;
    place_status.done = 1'b1;
    place_status.loss_first = loss_first;
    place_status.frame_end = place_input && is_close;
    place_status.bytes_written = 24'(records_after) << RECORD_BYTES_SHIFT;

    idle_status = '0;
    idle_status.done = 1'b1;
    idle_status.loss_first = loss_first_q;
    idle_status.idle = 1'b1;
    idle_status.bytes_written = 24'(buffer_records_q) << RECORD_BYTES_SHIFT;
  end

  // Beat and burst command outputs
  always_comb begin
    beat_valid_o = 1'b0;
    beat_o = {{RECORD_W{1'b0}}, place_record};
    cmd_valid_o = 1'b0;
    cmd_o = '0;
    if (place_valid) begin
      beat_valid_o = beat_done;
      beat_o = half_valid_q ? {place_record, half_q} : {{RECORD_W{1'b0}}, place_record};
      cmd_valid_o = burst_end;
      cmd_o.has_data = 1'b1;
      cmd_o.address = burst_start;
      cmd_o.len = 4'(beats_after - 1'b1);
      cmd_o.buffer_end = buffer_end;
      cmd_o.index = buffer_index;
      cmd_o.status = place_status;
    end else if (idle_close) begin
      beat_valid_o = half_valid_q;
      beat_o = {{RECORD_W{1'b0}}, half_q};
      cmd_valid_o = 1'b1;
      cmd_o.has_data = (idle_beats != '0);
      cmd_o.address = burst_start_q;
      cmd_o.len = 4'(idle_beats - 1'b1);
      cmd_o.buffer_end = 1'b1;
      cmd_o.index = buffer_index_q;
      cmd_o.status = idle_status;
    end
  end

  assign descriptor_ready_o = place_valid && !open_q;

  // Buffer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      next_beat_q <= '0;
      burst_start_q <= '0;
      burst_beats_q <= '0;
      remaining_q <= '0;
      buffer_records_q <= '0;
      half_valid_q <= 1'b0;
      buffer_index_q <= '0;
      next_index_q <= '0;
      loss_first_q <= 1'b0;
      idle_count_q <= '0;
    end else if (place_valid) begin
      open_q <= !buffer_end;
      next_beat_q <= beat_done ? beat_address + 1'b1 : beat_address;
      burst_start_q <= burst_start;
      burst_beats_q <= burst_end ? '0 : beats_after;
      remaining_q <= remaining_after;
      buffer_records_q <= records_after;
      half_valid_q <= !beat_done;
      buffer_index_q <= buffer_index;
      loss_first_q <= loss_first;
      idle_count_q <= 24'd1;
      if (!open_q) begin
        next_index_q <= next_index_q + 32'd1;
      end
    end else begin
      if (idle_close) begin
        open_q <= 1'b0;
        half_valid_q <= 1'b0;
        burst_beats_q <= '0;
      end
      if (idle_count_q != '1) begin
        idle_count_q <= idle_count_q + 24'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (place_valid && !beat_done) begin
      half_q <= place_record;
    end
  end

  // Loss accounting
  // Gate edges dropped inside the frame are counted as the formatter classes them. Their report carries
  // the count down the stream and adds it to the loss record, so dropping the report counts nothing again.
  logic        drop_prompt;
  logic        drop_delayed;
  logic        drop_other;
  logic        drop_gate_loss;
  logic        drop_record;
  logic [ 1:0] other_drops;
  logic [31:0] since_other_next;

  assign drop_prompt = drop_input && (in_class_i == RECORD_CLASS_PROMPT);
  assign drop_delayed = drop_input && (in_class_i == RECORD_CLASS_DELAYED);
  assign drop_other = drop_input && (in_class_i == RECORD_CLASS_OTHER) && !in_gate_loss_i;
  assign drop_gate_loss = drop_input && in_gate_loss_i;

  // Repeat the drop test for every record but a report of dropped edges, where the loss state is the
  // pending loss alone, so the loss event output stays shallow.
  assign drop_record = in_valid_i && !gate_state_pending_q && !is_close && !in_gate_loss_i &&
      (loss_pending_q ? (!room_three && !wait_three) : (!room_one && !wait_one));
  assign other_drops = 2'(drop_other) + 2'(gate_lost_i);

  // Add both counts from flops, so the drop decision only selects
  assign since_other_lost = since_other_q + in_lost_i;
  assign since_other_one = since_other_q + 32'd1;

  always_comb begin
    if (place_loss) begin
      since_other_next = '0;
    end else if (drop_gate_loss) begin
      since_other_next = since_other_lost;
    end else if (drop_other) begin
      since_other_next = since_other_one;
    end else begin
      since_other_next = since_other_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_pending_q <= 1'b0;
      gate_state_pending_q <= 1'b0;
      since_prompt_q <= '0;
      since_delayed_q <= '0;
      since_other_q <= '0;
      frame_lost_prompt_q <= '0;
      frame_lost_delayed_q <= '0;
    end else begin
      loss_pending_q <= (loss_pending_q && !place_loss) || drop_input;
      gate_state_pending_q <= place_loss || (gate_state_pending_q && !place_gate_state);
      since_prompt_q <= (place_loss ? '0 : since_prompt_q) + 32'(drop_prompt);
      since_delayed_q <= (place_loss ? '0 : since_delayed_q) + 32'(drop_delayed);
      since_other_q <= since_other_next;
      if (arm_i) begin
        frame_lost_prompt_q  <= '0;
        frame_lost_delayed_q <= '0;
      end else begin
        if (drop_prompt && (frame_lost_prompt_q != LOSS_FIELD_MAX)) begin
          frame_lost_prompt_q <= frame_lost_prompt_q + 24'd1;
        end
        if (drop_delayed && (frame_lost_delayed_q != LOSS_FIELD_MAX)) begin
          frame_lost_delayed_q <= frame_lost_delayed_q + 24'd1;
        end
      end
    end
  end

  // Counter events
  assign record_prompt_o = place_input && (in_class_i == RECORD_CLASS_PROMPT);
  assign record_delayed_o = place_input && (in_class_i == RECORD_CLASS_DELAYED);
  assign lost_prompt_o = drop_prompt;
  assign lost_delayed_o = drop_delayed;
  assign lost_other_o = other_drops;
  assign loss_event_o = drop_record || gate_lost_i;
  assign open_o = open_q;
  assign next_index_o = next_index_q;

`ifndef SYNTHESIS
  QueueNotOverrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o |-> beat_count_i < QUEUE_COUNT_W'(QUEUE_BEATS));
  CmdNotOverrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_o |-> cmd_count_i < CMD_COUNT_W'(CMD_DEPTH));
  // A waiting command has a beat in the record queue or completes an idle buffer after one that has, so the command
  // queue never runs out of room before the record queue does.
  CommandsFollowQueueRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!queue_room_one || cmd_room_one) && (!queue_room_three || cmd_room_three));
  DescriptorPresent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) descriptor_ready_o |-> descriptor_valid_i);
  CloseNeverDropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_input |-> !is_close);
  OpenBufferHasRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> remaining_q != '0);
  BuffersEndOnBeats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_q |-> !half_valid_q);
  BurstLength :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_beats_q < 5'(MAX_BURST_BEATS));
  GateStateAfterLoss :
  assert property (@(posedge clk_i) disable iff (!rst_ni) place_loss |=> gate_state_pending_q);
  DropRecordMatches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_record == (drop_input && !in_gate_loss_i));
  LostOnlyWithGateLoss :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_gate_loss_i |-> in_lost_i == '0);

  // Cover points
  CoverDescriptorWait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && wait_one);
  CoverRingFullDrop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_input);
  CoverLossRecord :
  cover property (@(posedge clk_i) disable iff (!rst_ni) place_loss);
  CoverGateLossRecord :
  cover property (@(posedge clk_i) disable iff (!rst_ni) place_loss && in_gate_loss_i);
  CoverGateLossDropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_gate_loss);
  CoverIdleCompletion :
  cover property (@(posedge clk_i) disable iff (!rst_ni) idle_close);
  // A loss record is placed only with room for three records, and the input that follows it is held, so the gate
  // state record always finds room in the next cycle.
  GateStateFindsRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && gate_state_pending_q |-> room_one || wait_one);
  CoverCloseRecord :
  cover property (@(posedge clk_i) disable iff (!rst_ni) place_input && is_close);
  CoverPageEnd :
  cover property (@(posedge clk_i) disable iff (!rst_ni) place_input && half_valid_q && page_end);
  CoverCommandsPastBeats :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cmd_count_i > CMD_COUNT_W'(QUEUE_BEATS));
`endif

endmodule
