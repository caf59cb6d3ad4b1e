// Singles statistics and frame dump

module bx_stats
  import bx_pkg::*;
#(
    parameter bx_cfg_t CFG = BX_CFG_DEFAULT
) (
    input logic clk_i,
    // The assertions sample the reset in their disable condition, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic            [CFG.links-1:0] lane_valid_i,
    input logic            [CFG.links-1:0] lane_ready_i,
    input bx_era_t         [CFG.links-1:0] lane_era_i,
    // Only the kind, time and local crystal bits of a lane item are counted
    /* verilator lint_off UNUSEDSIGNAL */
    input bx_single_item_t [CFG.links-1:0] lane_item_i,

    input bx_frame_ctl_t frame_ctl_i,
    input logic          arm_i,
    input logic          close_done_i,
    input bx_settings_t  settings_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input bx_counter_t [     CFG.links-1:0][LINK_COUNTERS-1:0] link_counters_i,
    input bx_counter_t [STAGE_COUNTERS-1:0]                    stage_counters_i,

    output logic                      dump_cmd_valid_o,
    input  logic                      dump_cmd_ready_i,
    output bx_addr_t                  dump_cmd_address_o,
    output logic     [           3:0] dump_cmd_len_o,
    output logic                      dump_cmd_final_o,
    output logic                      dump_beat_valid_o,
    input  logic                      dump_beat_ready_i,
    output logic     [AXI_DATA_W-1:0] dump_beat_data_o,
    input  logic                      dump_done_i,

    output logic [CFG.links-1:0] lane_room_o,

    output logic init_done_o,
    output logic done_o
);

  localparam int unsigned LINKS = CFG.links;
  localparam int unsigned LOCAL_W = local_crystal_bits(CFG);
  localparam int unsigned WORD_COUNTERS = 8;
  localparam int unsigned WORD_W = WORD_COUNTERS * COUNTER_W;
  localparam int unsigned WORDS = CFG.crystals_per_link / WORD_COUNTERS;
  localparam int unsigned WORD_ADDRESS_W = $clog2(WORDS);
  localparam int unsigned LINK_INDEX_W = (LINKS > 1) ? $clog2(LINKS) : 1;
  localparam int unsigned LINK_BEATS = LINK_COUNTERS / WORD_COUNTERS;
  localparam int unsigned STAGE_BEATS = STAGE_COUNTERS / WORD_COUNTERS;
  localparam int unsigned DUMP_BEATS = LINKS * WORDS + LINKS * LINK_BEATS + STAGE_BEATS;
  localparam int unsigned BEAT_QUEUE_DEPTH = 4;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_QUEUE_DEPTH + 1);

  typedef enum logic [1:0] {
    STATE_INIT,
    STATE_IDLE,
    STATE_DRAIN,
    STATE_DUMP
  } state_e;

  typedef enum logic [1:0] {
    SECTION_CRYSTALS,
    SECTION_LINKS,
    SECTION_STAGES,
    SECTION_END
  } section_e;

  state_e                                    state_q;
  section_e                                  section_q;
  logic     [  LINK_INDEX_W-1:0]             link_q;
  logic     [WORD_ADDRESS_W-1:0]             word_q;
  logic                                      init_done_q;
  logic                                      counting_q;
  logic                                      done_q;
  bx_time_t                                  length_q;
  logic     [         LINKS-1:0]             bank_idle;
  logic     [         LINKS-1:0][WORD_W-1:0] bank_rdata;
  logic                                      all_idle;
  logic                                      dump_start;
  logic                                      issue;
  logic                                      last_word;
  logic                                      last_link;

  // Compute the frame length for the elapsed-time test
  always_ff @(posedge clk_i) begin
    length_q <= frame_ctl_i.frame_stop - frame_ctl_i.frame_start;
  end

  // Count each lane in its own bank
  for (genvar lane = 0; lane < LINKS; lane++) begin : g_lane
    logic taken;
    logic counted;
    logic clear;

    assign taken = lane_valid_i[lane] && lane_ready_i[lane];
    assign counted = taken && settings_i.link_enable[lane] && (lane_item_i[lane].kind == ITEM_SINGLE) &&
        counting_q && frame_ctl_i.frame_armed;
    assign clear = (state_q == STATE_INIT) ||
        (issue && (section_q == SECTION_CRYSTALS) && (link_q == LINK_INDEX_W'(lane)));

    bx_stats_bank #(
        .CFG(CFG)
    ) u_bank (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .in_valid_i        (counted),
        .in_time_i         (lane_item_i[lane].single.timestamp),
        .in_era_i          (lane_era_i[lane]),
        .in_local_i        (lane_item_i[lane].single.crystal[LOCAL_W-1:0]),
        .frame_start_i     (frame_ctl_i.frame_start),
        .frame_start_era_i (frame_ctl_i.start_era),
        .frame_length_i    (length_q),
        .hold_i            ((state_q == STATE_INIT) || (state_q == STATE_DUMP)),
        .clear_i           (clear),
        .clear_word_i      (word_q),
        .rdata_o           (bank_rdata[lane]),
        .room_o            (lane_room_o[lane]),
        .idle_o            (bank_idle[lane])
    );
  end

  assign all_idle   = &bank_idle;

  // Sweep after reset, then drain and dump at each close-out
  assign last_word  = (word_q == WORD_ADDRESS_W'(WORDS - 1));
  assign last_link  = (link_q == LINK_INDEX_W'(LINKS - 1));
  assign dump_start = (state_q == STATE_DRAIN) && all_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_INIT;
      init_done_q <= 1'b0;
      counting_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        STATE_INIT: begin
          if (last_word) begin
            state_q <= STATE_IDLE;
            init_done_q <= 1'b1;
          end
        end
        STATE_IDLE: begin
          // Stop counting at close-out, because every single of the frame has been released by then
          if (close_done_i) begin
            state_q <= STATE_DRAIN;
            counting_q <= 1'b0;
          end else if (arm_i) begin
            counting_q <= 1'b1;
          end
        end
        STATE_DRAIN: begin
          if (all_idle) begin
            state_q <= STATE_DUMP;
          end
        end
        default: begin
          if (dump_done_i) begin
            state_q <= STATE_IDLE;
            done_q  <= 1'b1;
          end
        end
      endcase
    end
  end

  assign init_done_o = init_done_q;
  assign done_o = done_q;

  // Dump one beat of eight counters per cycle
  logic                                    fetch_valid_q;
  section_e                                fetch_section_q;
  logic     [LINK_INDEX_W-1:0]             fetch_link_q;
  logic     [             1:0]             fetch_part_q;
  logic     [      WORD_W-1:0]             fetch_data;
  logic                                    beat_ready;
  logic     [BEAT_COUNT_W-1:0]             beat_count;
  logic     [  LINK_BEATS-1:0][WORD_W-1:0] link_words;
  logic     [ STAGE_BEATS-1:0][WORD_W-1:0] stage_words;

  // Issue only with room in the beat queue for every beat in flight
  assign issue = (state_q == STATE_DUMP) && (section_q != SECTION_END) &&
      (32'(beat_count) + 32'(fetch_valid_q) < BEAT_QUEUE_DEPTH);

  // Walk the crystal words of each link, then the link counters, then the stage counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      section_q <= SECTION_CRYSTALS;
      link_q <= '0;
      word_q <= '0;
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= issue;
      if (state_q == STATE_INIT) begin
        word_q <= last_word ? '0 : word_q + 1'b1;
      end else if (dump_start) begin
        section_q <= SECTION_CRYSTALS;
        link_q <= '0;
        word_q <= '0;
      end else if (issue) begin
        unique case (section_q)
          SECTION_CRYSTALS: begin
            word_q <= last_word ? '0 : word_q + 1'b1;
            if (last_word) begin
              link_q <= last_link ? '0 : link_q + 1'b1;
              if (last_link) begin
                section_q <= SECTION_LINKS;
              end
            end
          end
          SECTION_LINKS: begin
            word_q <= (word_q[0] == 1'b1) ? '0 : word_q + 1'b1;
            if (word_q[0] == 1'b1) begin
              link_q <= last_link ? '0 : link_q + 1'b1;
              if (last_link) begin
                section_q <= SECTION_STAGES;
              end
            end
          end
          default: begin
            word_q <= word_q + 1'b1;
            if (word_q[1:0] == 2'(STAGE_BEATS - 1)) begin
              section_q <= SECTION_END;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      fetch_section_q <= section_q;
      fetch_link_q <= link_q;
      fetch_part_q <= word_q[1:0];
    end
  end

  // Take the beat from the cleared RAM word or the counter inputs
  assign link_words  = link_counters_i[fetch_link_q];
  assign stage_words = stage_counters_i;

  always_comb begin
    unique case (fetch_section_q)
      SECTION_CRYSTALS: fetch_data = bank_rdata[fetch_link_q];
      SECTION_LINKS: fetch_data = link_words[fetch_part_q[0]];
      default: fetch_data = stage_words[fetch_part_q];
    endcase
  end

  bx_fifo #(
      .item_t(logic [WORD_W-1:0]),
      .DEPTH (BEAT_QUEUE_DEPTH)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fetch_valid_q),
      .in_ready_o (beat_ready),
      .in_item_i  (fetch_data),
      .out_valid_o(dump_beat_valid_o),
      .out_ready_i(dump_beat_ready_i),
      .out_item_o (dump_beat_data_o),
      .count_o    (beat_count)
  );

  // Cut the dump region into bursts
  logic burst_busy;

  bx_stats_burst #(
      .BEATS(DUMP_BEATS)
  ) u_burst (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (dump_start),
      .base_i       (settings_i.stats_base),
      .cmd_valid_o  (dump_cmd_valid_o),
      .cmd_ready_i  (dump_cmd_ready_i),
      .cmd_address_o(dump_cmd_address_o),
      .cmd_len_o    (dump_cmd_len_o),
      .cmd_final_o  (dump_cmd_final_o),
      .busy_o       (burst_busy)
  );

  if (WORDS < 4 || (WORDS & (WORDS - 1)) != 0) begin : g_size_check
    $error("bx_stats needs a power-of-two crystals_per_link of at least 32");
  end

`ifndef SYNTHESIS
  BeatsAccepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_valid_q |-> beat_ready);
  DoneAfterDump :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dump_done_i |-> (state_q == STATE_DUMP) && (section_q == SECTION_END) && !burst_busy);
  NoCloseDuringDump :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_done_i |-> (state_q == STATE_IDLE) || (state_q == STATE_INIT));
  NoArmDuringDump :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arm_i |-> (state_q == STATE_IDLE) || (state_q == STATE_INIT));
  InitDoneHolds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_o |=> init_done_o);
  CountOnlyAfterInit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counting_q |-> init_done_o);
  BeatHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dump_beat_valid_o && !dump_beat_ready_i |=> dump_beat_valid_o && $stable(
      dump_beat_data_o
  ));
  DoneIsPulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);

  // Cover points
  CoverDumpStart :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dump_start);
  CoverDumpBackpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (state_q == STATE_DUMP) && dump_beat_valid_o && !dump_beat_ready_i);
  CoverLaneHeld :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !(&lane_room_o));
  CoverResetMidDump :
  cover property (@(posedge clk_i) rst_ni && (state_q == STATE_DUMP) ##1 !rst_ni);
`endif

endmodule
