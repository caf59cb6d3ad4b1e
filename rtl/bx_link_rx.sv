// Link receiver

module bx_link_rx
  import bx_pkg::*;
#(
    parameter bx_cfg_t CFG = BX_CFG_DEFAULT,
    parameter int unsigned LINK_INDEX = 0,
    parameter type link_req_t = bx_link_req_t,
    parameter type link_rsp_t = bx_link_rsp_t
) (
    input logic clk_i,
    // The output slice gates its ready with the reset, so the reset also reaches flop inputs that
    // are held in reset whenever it is low
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  link_req_t link_req_i,
    output link_rsp_t link_rsp_o,

    input logic            enable_i,
    input bx_time_t        timebase_i,
    input logic     [19:0] watchdog_limit_i,
    input logic     [19:0] horizon_i,

    output logic            out_valid_o,
    input  logic            out_ready_i,
    output bx_single_item_t out_item_o,

    output logic                               stalled_o,
    output bx_counter_t [LINK_RX_COUNTERS-1:0] counters_o,
    output logic                               error_event_o,
    output logic                               watchdog_event_o
);

  localparam int unsigned BUFFER_DEPTH = 64;
  localparam int unsigned INDEX_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned POINTER_W = INDEX_W + 1;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned LIMIT_W = 20;
  localparam int unsigned INCREMENT_W = 16;
  localparam int unsigned LOCAL_W = local_crystal_bits(CFG);
  localparam int unsigned FIELD_W = CRYSTAL_W - LOCAL_W;
  localparam int unsigned TOP_W = TIME_W - STAMP_W;
  localparam int unsigned SYNTH_INTERVAL = 16;
  localparam logic [FIELD_W-1:0] OWN_FIELD = FIELD_W'(LINK_INDEX);

  // Word kinds in the receive buffer, equal to the low bits of the packet type
  typedef enum logic [1:0] {
    KIND_SINGLE = 2'd1,
    KIND_EPOCH = 2'd2,
    KIND_HEARTBEAT = 2'd3
  } word_kind_e;

  typedef enum logic [1:0] {
    PARSE_HEADER,
    PARSE_BODY,
    PARSE_SKIP
  } parse_state_e;

  typedef struct packed {
    word_kind_e  kind;
    logic [63:0] word;
  } entry_t;

  // Time base and settings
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b1;
    end else begin
      load_q <= 1'b0;
    end
  end

  // Reference and newest time follow the time base after reset and while disabled
  assign load = load_q || !enable_i;

  // Input capture
  logic        link_ready;
  logic        link_transfer;
  logic        word_valid_q;
  logic        word_last_q;
  logic [63:0] word_q;
  logic        buffer_full;

  // Gate ready with the reset to keep it low in reset and high in the first cycle after
  assign link_ready = rst_ni && !buffer_full;
  assign link_transfer = link_req_i.tvalid && !buffer_full;

  always_comb begin
    link_rsp_o = '0;
    link_rsp_o.tready = link_ready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= link_transfer;
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_transfer) begin
      word_q <= link_req_i.tdata;
      word_last_q <= link_req_i.tlast;
    end
  end

  // Header checks, the reserved header bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  bx_link_header_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            header_type_ok;
  logic            header_ok;

  assign header = bx_link_header_t'(word_q);
  assign header_type_ok = header.packet_type inside {PKT_SINGLES, PKT_EPOCH, PKT_HEARTBEAT};
  assign header_ok = (header.sync == LINK_SYNC) && header_type_ok &&
      (header.count <= 8'(LINK_MAX_PAYLOAD)) &&
      ((header.packet_type == PKT_SINGLES) || (header.count == 8'd1)) && !word_last_q;

  // Packet parser
  parse_state_e               state_q;
  logic         [COUNT_W-1:0] remaining_q;
  logic         [COUNT_W-1:0] packet_count_q;
  word_kind_e                 packet_kind_q;
  logic         [       15:0] packet_sequence_q;
  logic                       in_header;
  logic                       in_payload;
  logic                       in_trailer;
  logic                       store;
  logic                       framing_error;
  logic                       trailer_seen;
  logic                       crc_match;
  logic                       packet_good;
  logic                       packet_bad_crc;
  logic                       rollback;
  logic         [       31:0] crc;

  assign in_header = word_valid_q && enable_i && (state_q == PARSE_HEADER);
  assign in_payload = word_valid_q && enable_i && (state_q == PARSE_BODY) && (remaining_q != '0);
  assign in_trailer = word_valid_q && enable_i && (state_q == PARSE_BODY) && (remaining_q == '0);

  assign store = in_payload && !word_last_q;
  assign framing_error = (in_header && !header_ok) || (in_payload && word_last_q) ||
      (in_trailer && !word_last_q);
  assign trailer_seen = in_trailer && word_last_q;
  assign crc_match = (crc == word_q[31:0]);
  assign packet_good = trailer_seen && crc_match;
  assign packet_bad_crc = trailer_seen && !crc_match;
  assign rollback = word_valid_q && (state_q == PARSE_BODY) &&
      (!enable_i || framing_error || packet_bad_crc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PARSE_HEADER;
      remaining_q <= '0;
      packet_count_q <= '0;
      packet_kind_q <= KIND_SINGLE;
      packet_sequence_q <= '0;
    end else if (word_valid_q) begin
      if (!enable_i) begin
        state_q <= word_last_q ? PARSE_HEADER : PARSE_SKIP;
      end else begin
        unique case (state_q)
          PARSE_HEADER: begin
            if (header_ok) begin
              state_q <= PARSE_BODY;
              remaining_q <= COUNT_W'(header.count);
              packet_count_q <= COUNT_W'(header.count);
              packet_kind_q <= word_kind_e'(header.packet_type[1:0]);
              packet_sequence_q <= header.sequence_number;
            end else begin
              state_q <= word_last_q ? PARSE_HEADER : PARSE_SKIP;
            end
          end
          PARSE_BODY: begin
            if (remaining_q != '0) begin
              remaining_q <= remaining_q - COUNT_W'(1);
              if (word_last_q) begin
                state_q <= PARSE_HEADER;
              end
            end else begin
              state_q <= word_last_q ? PARSE_HEADER : PARSE_SKIP;
            end
          end
          default: begin
            if (word_last_q) begin
              state_q <= PARSE_HEADER;
            end
          end
        endcase
      end
    end
  end

  // Packet CRC
  bx_crc32 u_crc32 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (in_header),
      .update_i(in_header || store),
      .data_i  (word_q),
      .crc_o   (crc)
  );

  // Sequence check
  logic        sequence_valid_q;
  logic [15:0] sequence_expected_q;
  logic        sequence_gap;
  logic [15:0] packets_missing;

  assign sequence_gap = sequence_valid_q && (packet_sequence_q != sequence_expected_q);
  assign packets_missing = packet_sequence_q - sequence_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_valid_q <= 1'b0;
      sequence_expected_q <= '0;
    end else if (!enable_i) begin
      sequence_valid_q <= 1'b0;
    end else if (packet_good) begin
      sequence_valid_q <= 1'b1;
      sequence_expected_q <= packet_sequence_q + 16'd1;
    end
  end

  // Receive buffer
  entry_t [BUFFER_DEPTH-1:0] buffer_q;
  logic   [   POINTER_W-1:0] write_pointer_q;
  logic   [   POINTER_W-1:0] commit_pointer_q;
  logic   [   POINTER_W-1:0] read_pointer_q;
  logic   [   POINTER_W-1:0] used;
  logic                      fetch;

  assign used = write_pointer_q - read_pointer_q;
  assign buffer_full = (used == POINTER_W'(BUFFER_DEPTH)) ||
      (store && (used == POINTER_W'(BUFFER_DEPTH - 1)));

  always_ff @(posedge clk_i) begin
    if (store) begin
      buffer_q[write_pointer_q[INDEX_W-1:0]] <= '{kind: packet_kind_q, word: word_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q  <= '0;
      commit_pointer_q <= '0;
      read_pointer_q   <= '0;
    end else if (!enable_i) begin
      write_pointer_q  <= '0;
      commit_pointer_q <= '0;
      read_pointer_q   <= '0;
    end else begin
      if (rollback) begin
        write_pointer_q <= commit_pointer_q;
      end else if (store) begin
        write_pointer_q <= write_pointer_q + POINTER_W'(1);
      end
      if (packet_good) begin
        commit_pointer_q <= write_pointer_q;
      end
      if (fetch) begin
        read_pointer_q <= read_pointer_q + POINTER_W'(1);
      end
    end
  end

  // Output slot
  logic                  push_valid;
  logic                  push_ready;
  bx_single_item_t       push_item;
  logic                  stalled_q;
  logic            [3:0] synth_timer_q;
  logic                  synth_due;
  logic                  synth_take;
  logic                  advance;
  bx_time_t              synth_time_q;

  assign synth_due = stalled_q && (synth_timer_q == '0);
  assign synth_take = synth_due && push_ready;
  assign advance = push_ready && !synth_due;
  assign fetch = advance && enable_i && (read_pointer_q != commit_pointer_q);

  // Stage 1: difference to the time base
  logic                 stage1_valid_q;
  entry_t               stage1_q;
  logic     [STAMP_W:0] base_difference;
  bx_time_t             time_difference;

  assign base_difference = {1'b0, stage1_q.word[STAMP_W-1:0]} - {1'b0, timebase_q[STAMP_W-1:0]};

  always_comb begin
    if (stage1_q.kind == KIND_HEARTBEAT) begin
      time_difference = stage1_q.word[TIME_W-1:0] - timebase_q;
    end else begin
      time_difference = {{TOP_W{base_difference[STAMP_W-1]}}, base_difference[STAMP_W-1:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
    end else if (!enable_i) begin
      stage1_valid_q <= 1'b0;
    end else if (advance) begin
      stage1_valid_q <= fetch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch) begin
      stage1_q <= buffer_q[read_pointer_q[INDEX_W-1:0]];
    end
  end

  // Stage 2: time check and extension against the time base
  logic                        stage2_valid_q;
  word_kind_e                  stage2_kind_q;
  logic            [     63:0] stage2_word_q;
  bx_time_t                    stage2_difference_q;
  logic            [TOP_W-1:0] stage2_base_top_q;
  logic                        stage2_wrap_up_q;
  logic                        stage2_wrap_down_q;
  logic                        time_ok;
  logic            [TOP_W-1:0] base_top;
  bx_link_single_t             stage2_single;
  logic                        range_ok;
  bx_time_t                    stage2_time;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= 1'b0;
    end else if (!enable_i) begin
      stage2_valid_q <= 1'b0;
    end else if (advance) begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && stage1_valid_q) begin
      stage2_kind_q <= stage1_q.kind;
      stage2_word_q <= stage1_q.word;
      stage2_difference_q <= time_difference;
      stage2_base_top_q <= timebase_q[TIME_W-1:STAMP_W];
      stage2_wrap_up_q <= base_difference[STAMP_W] && !base_difference[STAMP_W-1];
      stage2_wrap_down_q <= !base_difference[STAMP_W] && base_difference[STAMP_W-1];
    end
  end

  assign stage2_single = bx_link_single_t'(stage2_word_q);
  assign range_ok = (stage2_single.crystal[CRYSTAL_W-1:LOCAL_W] == OWN_FIELD);

  // Distance to the time base within the limit
  always_comb begin
    if (stage2_difference_q[TIME_W-1]) begin
      time_ok = (&stage2_difference_q[TIME_W-2:LIMIT_W]) &&
          ({1'b0, stage2_difference_q[LIMIT_W-1:0]} >= negative_limit_q);
    end else begin
      time_ok = (stage2_difference_q[TIME_W-2:LIMIT_W] == '0) &&
          (stage2_difference_q[LIMIT_W-1:0] <= limit_q);
    end
  end

  // Candidate nearest the time base
  always_comb begin
    base_top = stage2_base_top_q;
    if (stage2_wrap_up_q) begin
      base_top = stage2_base_top_q + TOP_W'(1);
    end else if (stage2_wrap_down_q) begin
      base_top = stage2_base_top_q - TOP_W'(1);
    end
    unique case (stage2_kind_q)
      KIND_EPOCH: stage2_time = {stage2_word_q[TOP_W-1:0], STAMP_W'(0)};
      KIND_HEARTBEAT: stage2_time = stage2_word_q[TIME_W-1:0];
      default: stage2_time = {base_top, stage2_single.stamp};
    endcase
  end

  // Stage 3: extension against the reference
  logic                    stage3_valid_q;
  word_kind_e              stage3_kind_q;
  bx_time_t                stage3_time_q;
  bx_crystal_t             stage3_crystal_q;
  bx_energy_t              stage3_energy_q;
  logic                    stage3_range_ok_q;
  logic                    stage3_time_ok_q;
  bx_time_t                reference_q;
  bx_time_t                newest_q;
  logic        [STAMP_W:0] reference_difference;
  logic        [TOP_W-1:0] top_difference;
  logic                    reference_match;
  logic                    leave;
  logic                    accept;
  logic                    range_error;
  logic                    time_error;
  logic                    epoch_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage3_valid_q <= 1'b0;
    end else if (!enable_i) begin
      stage3_valid_q <= 1'b0;
    end else if (advance) begin
      stage3_valid_q <= stage2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && stage2_valid_q) begin
      stage3_kind_q <= stage2_kind_q;
      stage3_time_q <= stage2_time;
      stage3_crystal_q <= stage2_single.crystal;
      stage3_energy_q <= stage2_single.energy;
      stage3_range_ok_q <= range_ok;
      stage3_time_ok_q <= time_ok;
    end
  end

  // Only the top bits depend on the reference, so compare them with the time base candidate
  assign reference_difference = {1'b0, stage3_time_q[STAMP_W-1:0]} -
      {1'b0, reference_q[STAMP_W-1:0]};
  assign top_difference = stage3_time_q[TIME_W-1:STAMP_W] - reference_q[TIME_W-1:STAMP_W];

  always_comb begin
    if (reference_difference[STAMP_W] && !reference_difference[STAMP_W-1]) begin
      reference_match = (top_difference == TOP_W'(1));
    end else if (!reference_difference[STAMP_W] && reference_difference[STAMP_W-1]) begin
      reference_match = (top_difference == '1);
    end else begin
      reference_match = (top_difference == '0);
    end
  end

  assign leave = advance && stage3_valid_q;
  assign epoch_seen = leave && (stage3_kind_q == KIND_EPOCH);
  assign range_error = leave && (stage3_kind_q == KIND_SINGLE) && !stage3_range_ok_q;

  always_comb begin
    accept = 1'b0;
    time_error = 1'b0;
    if (leave) begin
      unique case (stage3_kind_q)
        KIND_SINGLE: begin
          accept = stage3_range_ok_q && stage3_time_ok_q && reference_match;
          time_error = stage3_range_ok_q && !(stage3_time_ok_q && reference_match);
        end
        KIND_HEARTBEAT: begin
          accept = stage3_time_ok_q;
          time_error = !stage3_time_ok_q;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_q <= '0;
      newest_q <= '0;
    end else if (load) begin
      reference_q <= timebase_q;
      newest_q <= timebase_q;
    end else begin
      if (accept || epoch_seen) begin
        reference_q <= stage3_time_q;
      end else if (stalled_q) begin
        reference_q <= timebase_q;
      end
      if (accept) begin
        newest_q <= stage3_time_q;
      end
    end
  end

  // Watchdog on the newest time, two stages
  bx_time_t age_q;
  logic     age_valid_q;
  logic     newest_change;
  logic     age_over;
  logic     stall_enter;

  assign newest_change = load || accept;
  assign age_over = !age_q[TIME_W-1] &&
      ((age_q[TIME_W-2:LIMIT_W] != '0) || (age_q[LIMIT_W-1:0] > limit_q));
  assign stall_enter = age_valid_q && !newest_change && age_over && !stalled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
      age_valid_q <= 1'b0;
      stalled_q <= 1'b0;
      synth_timer_q <= '0;
      synth_time_q <= '0;
    end else begin
      age_q <= timebase_q - newest_q;
      age_valid_q <= !newest_change;
      synth_time_q <= timebase_q + synth_offset_q;
      if (newest_change) begin
        stalled_q <= 1'b0;
      end else if (stall_enter) begin
        stalled_q <= 1'b1;
      end
      if (!stalled_q) begin
        synth_timer_q <= '0;
      end else if (synth_take) begin
        synth_timer_q <= 4'(SYNTH_INTERVAL - 1);
      end else if (synth_timer_q != '0) begin
        synth_timer_q <= synth_timer_q - 4'd1;
      end
    end
  end

  // Output item
  always_comb begin
    push_item = '0;
    push_item.single.link = LINK_W'(LINK_INDEX);
    if (synth_due) begin
      push_item.kind = ITEM_MARKER;
      push_item.single.timestamp = synth_time_q;
    end else begin
      push_item.kind = (stage3_kind_q == KIND_SINGLE) ? ITEM_SINGLE : ITEM_MARKER;
      push_item.single.timestamp = stage3_time_q;
      if (stage3_kind_q == KIND_SINGLE) begin
        push_item.single.crystal = stage3_crystal_q;
        push_item.single.energy  = stage3_energy_q;
      end
    end
  end

  assign push_valid = synth_take || accept;

  bx_reg_slice #(
      .item_t(bx_single_item_t)
  ) u_output_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_valid),
      .in_ready_o (push_ready),
      .in_item_i  (push_item),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_item_o (out_item_o)
  );

  // Counters
  logic        [LINK_RX_COUNTERS-1:0][INCREMENT_W-1:0] increment;
  logic        [LINK_RX_COUNTERS-1:0][INCREMENT_W-1:0] increment_q;
  bx_counter_t [LINK_RX_COUNTERS-1:0]                  counters_q;
  logic                                                error_q;
  logic                                                watchdog_q;

  always_comb begin
    increment = '0;
    increment[LINK_CNT_PACKETS] = INCREMENT_W'(packet_good);
    if (packet_good && (packet_kind_q == KIND_SINGLE)) begin
      increment[LINK_CNT_SINGLES] = INCREMENT_W'(packet_count_q);
    end
    increment[LINK_CNT_CRC_ERRORS] = INCREMENT_W'(packet_bad_crc);
    increment[LINK_CNT_FRAMING_ERRORS] = INCREMENT_W'(framing_error);
    increment[LINK_CNT_SEQUENCE_GAPS] = INCREMENT_W'(packet_good && sequence_gap);
    if (packet_good && sequence_gap) begin
      increment[LINK_CNT_LOST_PACKETS] = packets_missing;
    end
    if (packet_bad_crc) begin
      increment[LINK_CNT_LOST_SINGLES] = INCREMENT_W'(packet_count_q);
    end
    increment[LINK_CNT_RANGE_ERRORS] = INCREMENT_W'(range_error);
    increment[LINK_CNT_TIME_ERRORS] = INCREMENT_W'(time_error);
    increment[LINK_CNT_WATCHDOG] = INCREMENT_W'(stall_enter);
    increment[LINK_CNT_TREADY_LOW] = INCREMENT_W'(enable_i && !link_ready);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      increment_q <= '0;
      counters_q <= '0;
      error_q <= 1'b0;
      watchdog_q <= 1'b0;
    end else begin
      increment_q <= increment;
      for (int index = 0; index < LINK_RX_COUNTERS; index++) begin
        counters_q[index] <= counters_q[index] + COUNTER_W'(increment_q[index]);
      end
      error_q <= framing_error || packet_bad_crc || (packet_good && sequence_gap) ||
          range_error || time_error;
      watchdog_q <= stall_enter;
    end
  end

  assign counters_o = counters_q;
  assign error_event_o = error_q;
  assign watchdog_event_o = watchdog_q;
  assign stalled_o = stalled_q;

`ifndef SYNTHESIS
  BufferNoOverflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store |-> used < POINTER_W'(BUFFER_DEPTH));
  ReadyLowOnlyWhenFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !link_ready |-> (used == POINTER_W'(BUFFER_DEPTH)) ||
      (store && used == POINTER_W'(BUFFER_DEPTH - 1)));
  CommitInsideBuffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (commit_pointer_q - read_pointer_q) <= used);
  StoreAndRollbackApart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store && rollback));
  StallLeavesOnAccept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stalled_q && !newest_change |=> stalled_q);
  SynthOnlyWhenStalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) synth_take |-> stalled_q);

  // Cover points
  CoverEpochMarker :
  cover property (@(posedge clk_i) disable iff (!rst_ni) epoch_seen);
  CoverEpochNextInWindow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && (stage3_kind_q == KIND_SINGLE) && reference_difference[STAMP_W] && !reference_difference[STAMP_W-1]);
  CoverEpochPreviousInWindow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && (stage3_kind_q == KIND_SINGLE) && !reference_difference[STAMP_W] && reference_difference[STAMP_W-1]);
  CoverCrcError :
  cover property (@(posedge clk_i) disable iff (!rst_ni) packet_bad_crc);
  CoverFramingError :
  cover property (@(posedge clk_i) disable iff (!rst_ni) framing_error);
  CoverSequenceGap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) packet_good && sequence_gap);
  CoverRangeError :
  cover property (@(posedge clk_i) disable iff (!rst_ni) range_error);
  CoverTimeError :
  cover property (@(posedge clk_i) disable iff (!rst_ni) time_error);
  CoverWatchdogStall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall_enter);
  CoverStalledMarker :
  cover property (@(posedge clk_i) disable iff (!rst_ni) synth_take);
  CoverStallRecovery :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stalled_q && accept);
  CoverBufferFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enable_i && link_req_i.tvalid && !link_ready);
  CoverResetMidTraffic :
  cover property (@(posedge clk_i) rst_ni && link_req_i.tvalid ##1 !rst_ni);
`endif

endmodule
