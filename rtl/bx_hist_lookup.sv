// Histogram arbitration and lookup

module bx_hist_lookup #(
    parameter int unsigned SETS = 16,
    parameter int unsigned WAYS = 4,
    parameter int unsigned MSHRS = 32,
    parameter int unsigned PENDING_DEPTH = 32,
    parameter int unsigned WRITE_DEPTH = 4,
    parameter int unsigned LINE_W = 35,
    parameter int unsigned COUNTER_INDEX_W = 4,
    parameter int unsigned DATA_W = 256,
    parameter int unsigned ID_W = 5,
    localparam int unsigned SLOTS = SETS * WAYS,
    localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned MSHR_W = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    localparam int unsigned PENDING_COUNT_W = $clog2(PENDING_DEPTH + 1),
    localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Bin items
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  bx_pkg::bx_bin_item_t in_item_i,

    // Read data beat at the port
    input  logic            beat_i,
    input  logic [ID_W-1:0] beat_id_i,
    output logic            beat_expected_o,

    // Read data from the channel register
    input  logic              data_valid_i,
    input  logic [  ID_W-1:0] data_id_i,
    input  logic [DATA_W-1:0] data_i,
    input  logic              data_expected_i,
    output logic              take_data_o,
    output logic [LINE_W-1:0] data_line_o,

    // Frame control
    input  logic              run_i,
    input  logic              sweep_valid_i,
    input  logic [SLOT_W-1:0] sweep_slot_i,
    output logic              take_sweep_o,
    output logic              mshr_busy_o,
    output logic              lookup_busy_o,

    // Write-back credits and responses
    input  logic [  WRITE_COUNT_W-1:0] write_count_i,
    input  logic                       update_write_back_i,
    input  logic                       response_i,
    output logic [PENDING_COUNT_W-1:0] pending_count_o,

    // Read address channel
    output logic              read_valid_o,
    input  logic              read_ready_i,
    output logic [MSHR_W-1:0] read_id_o,
    output logic [LINE_W-1:0] read_line_o,

    // Access stage
    output bx_hist_pkg::ram_kind_e                       access_kind_o,
    output logic                                         access_write_back_o,
    output logic                   [         SLOT_W-1:0] access_slot_o,
    output logic                   [         MSHR_W-1:0] access_mshr_o,
    output logic                   [COUNTER_INDEX_W-1:0] access_counter_o,
    output bx_pkg::bx_class_e                            access_class_o,
    output logic                   [         DATA_W-1:0] access_data_o,
    output logic                   [         LINE_W-1:0] access_victim_o
);

  import bx_pkg::*;
  import bx_hist_pkg::*;

  localparam int unsigned OFFSET_W = COUNTER_INDEX_W + 1;
  localparam int unsigned PENDING_W = (PENDING_DEPTH > 1) ? $clog2(PENDING_DEPTH) : 1;
  localparam int unsigned MSHR_COUNT_W = $clog2(MSHRS + 1);

  typedef enum logic [1:0] {
    LOOKUP_NONE      = 2'd0,
    LOOKUP_INCREMENT = 2'd1,
    LOOKUP_REFILL    = 2'd2,
    LOOKUP_FLUSH     = 2'd3
  } lookup_kind_e;

  // Arbitration
  logic                               write_credit;
  logic                               pending_credit;
  logic                               mshr_credit;
  logic                               take_data;
  logic                               take_sweep;
  logic                               take_input;
  logic         [                2:0] write_backs;

  // Lookup stage
  lookup_kind_e                       lookup_kind_q;
  logic         [         LINE_W-1:0] lookup_line_q;
  logic         [COUNTER_INDEX_W-1:0] lookup_counter_q;
  bx_class_e                          lookup_class_q;
  logic         [         MSHR_W-1:0] lookup_mshr_q;
  logic         [         SLOT_W-1:0] lookup_slot_q;
  logic         [         DATA_W-1:0] lookup_data_q;
  logic                               lookup_writes_back;
  logic                               lookup_increment;
  logic                               lookup_refill;
  logic                               lookup_flush;

  // Read data at the port
  logic                               beat_in_range;
  logic                               beat_outstanding;

  // Tables
  logic                               tag_hit;
  logic         [         SLOT_W-1:0] hit_slot;
  logic         [         SLOT_W-1:0] victim_slot;
  logic                               victim_valid;
  logic         [         LINE_W-1:0] victim_line;
  logic                               flush_valid;
  logic         [         LINE_W-1:0] flush_line;
  logic                               mshr_match;
  logic         [         MSHR_W-1:0] mshr_match_index;
  logic         [         MSHR_W-1:0] mshr_free_index;
  logic         [   MSHR_COUNT_W-1:0] mshr_free_count;
  bx_class_e                          data_class;
  logic                               pending_match;
  logic         [      PENDING_W-1:0] pending_match_index;
  logic         [      PENDING_W-1:0] pending_head;
  logic         [PENDING_COUNT_W-1:0] pending_count;
  logic                               touch;
  logic                               allocate;
  logic                               install;
  logic                               pending_push;
  logic         [         LINE_W-1:0] pending_push_line;

  // Access stage
  ram_kind_e                          access_kind_q;
  logic                               access_write_back_q;

  // Count write-backs that may still reach the queue
  assign lookup_writes_back = (lookup_kind_q == LOOKUP_REFILL) || (lookup_kind_q == LOOKUP_FLUSH);
  assign write_backs = 3'(lookup_writes_back) + 3'((access_kind_q != RAM_NONE) && access_write_back_q)
      + 3'(update_write_back_i);

  // Credits from the registers of this cycle
  assign write_credit = (32'(write_count_i) + 32'(write_backs)) < WRITE_DEPTH;
  assign pending_credit = (32'(pending_count) + 32'(lookup_writes_back)) < PENDING_DEPTH;
  assign mshr_credit = mshr_free_count > MSHR_COUNT_W'(lookup_kind_q == LOOKUP_INCREMENT);

  // Serve read data, then the flush sweep, then the input
  assign take_data = data_valid_i && write_credit && pending_credit;
  assign take_sweep = !data_valid_i && sweep_valid_i && write_credit && pending_credit;
  assign in_ready_o = !data_valid_i && run_i && mshr_credit;
  assign take_input = in_valid_i && in_ready_o;

  assign take_data_o = take_data;
  assign take_sweep_o = take_sweep;

  // Lookup stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_kind_q <= LOOKUP_NONE;
    end else if (take_data) begin
      lookup_kind_q <= data_expected_i ? LOOKUP_REFILL : LOOKUP_NONE;
    end else if (take_sweep) begin
      lookup_kind_q <= LOOKUP_FLUSH;
    end else if (take_input && !in_item_i.close) begin
      lookup_kind_q <= LOOKUP_INCREMENT;
    end else begin
      lookup_kind_q <= LOOKUP_NONE;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_data) begin
      lookup_line_q  <= data_line_o;
      lookup_class_q <= data_class;
      lookup_mshr_q  <= MSHR_W'(data_id_i);
      lookup_data_q  <= data_i;
    end else if (take_sweep) begin
      lookup_slot_q <= sweep_slot_i;
    end else if (take_input) begin
      lookup_line_q    <= in_item_i.address[OFFSET_W+:LINE_W];
      lookup_counter_q <= in_item_i.address[1+:COUNTER_INDEX_W];
      lookup_class_q   <= in_item_i.bin_class;
    end
  end

  assign lookup_busy_o = (lookup_kind_q != LOOKUP_NONE);

  // Decode the lookup result
  assign lookup_increment = (lookup_kind_q == LOOKUP_INCREMENT);
  assign lookup_refill = (lookup_kind_q == LOOKUP_REFILL);
  assign lookup_flush = (lookup_kind_q == LOOKUP_FLUSH);
  assign touch = lookup_increment && tag_hit;
  assign allocate = lookup_increment && !tag_hit && !mshr_match;
  assign install = lookup_refill;
  assign pending_push = (lookup_refill && victim_valid) || (lookup_flush && flush_valid);
  assign pending_push_line = lookup_refill ? victim_line : flush_line;

  // Expect a beat only for an MSHR whose read is outstanding at the port
  assign beat_in_range = (MSHRS >= 2 ** ID_W) || (32'(beat_id_i) < MSHRS);
  assign beat_expected_o = beat_in_range && beat_outstanding;

  // Tags, MSHRs and pending write-backs, compared in parallel
  bx_hist_tags #(
      .SETS  (SETS),
      .WAYS  (WAYS),
      .LINE_W(LINE_W)
  ) u_tags (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lookup_line_i(lookup_line_q),
      .hit_o(tag_hit),
      .hit_slot_o(hit_slot),
      .victim_slot_o(victim_slot),
      .victim_valid_o(victim_valid),
      .victim_line_o(victim_line),
      .touch_i(touch),
      .install_i(install),
      .flush_i(lookup_flush),
      .flush_slot_i(lookup_slot_q),
      .flush_valid_o(flush_valid),
      .flush_line_o(flush_line)
  );

  bx_hist_mshr #(
      .MSHRS(MSHRS),
      .PENDING_DEPTH(PENDING_DEPTH),
      .LINE_W(LINE_W)
  ) u_mshr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lookup_line_i(lookup_line_q),
      .match_o(mshr_match),
      .match_index_o(mshr_match_index),
      .free_index_o(mshr_free_index),
      .free_count_o(mshr_free_count),
      .busy_o(mshr_busy_o),
      .allocate_i(allocate),
      .allocate_line_i(lookup_line_q),
      .allocate_class_i(lookup_class_q),
      .allocate_held_i(pending_match),
      .allocate_wait_index_i(pending_match_index),
      .retire_i(lookup_refill),
      .retire_index_i(lookup_mshr_q),
      .data_id_i(MSHR_W'(data_id_i)),
      .data_line_o(data_line_o),
      .data_class_o(data_class),
      .beat_i(beat_i && beat_in_range),
      .beat_index_i(MSHR_W'(beat_id_i)),
      .beat_outstanding_o(beat_outstanding),
      .release_i(response_i),
      .release_index_i(pending_head),
      .read_valid_o(read_valid_o),
      .read_ready_i(read_ready_i),
      .read_id_o(read_id_o),
      .read_line_o(read_line_o)
  );

  bx_hist_pending #(
      .DEPTH (PENDING_DEPTH),
      .LINE_W(LINE_W)
  ) u_pending (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(pending_push),
      .push_line_i(pending_push_line),
      .pop_i(response_i),
      .head_o(pending_head),
      .lookup_line_i(lookup_line_q),
      .match_o(pending_match),
      .match_index_o(pending_match_index),
      .count_o(pending_count)
  );

  assign pending_count_o = pending_count;

  // Access stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_kind_q <= RAM_NONE;
      access_write_back_q <= 1'b0;
    end else begin
      access_write_back_q <= pending_push;
      if (lookup_refill) begin
        access_kind_q <= RAM_REFILL;
      end else if (lookup_flush) begin
        access_kind_q <= RAM_FLUSH;
      end else if (touch) begin
        access_kind_q <= RAM_LINE;
      end else if (allocate) begin
        access_kind_q <= RAM_ALLOCATE;
      end else if (lookup_increment) begin
        access_kind_q <= RAM_DELTA;
      end else begin
        access_kind_q <= RAM_NONE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    access_counter_o <= lookup_counter_q;
    access_class_o <= lookup_class_q;
    access_data_o <= lookup_data_q;
    access_victim_o <= pending_push_line;
    access_slot_o <= lookup_flush ? lookup_slot_q : (lookup_refill ? victim_slot : hit_slot);
    access_mshr_o <= lookup_refill ? lookup_mshr_q : (allocate ? mshr_free_index : mshr_match_index);
  end

  assign access_kind_o = access_kind_q;
  assign access_write_back_o = access_write_back_q;

`ifndef SYNTHESIS
  // Protocol checks
  RefillMisses :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_refill |-> !tag_hit && mshr_match
                   && (mshr_match_index == lookup_mshr_q));
  HitOrInFlight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_increment |-> !(tag_hit && mshr_match));
  AllocateHasMshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) allocate |-> mshr_free_count != '0);
  NoReadBehindWriteBack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) allocate && pending_match |-> !response_i
                   || (pending_match_index != pending_head));

  // Cover points
  CoverMissMerged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lookup_increment && !tag_hit && mshr_match);
  CoverMshrExhausted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !data_valid_i && run_i && !mshr_credit);
  CoverMissOnPendingWriteBack :
  cover property (@(posedge clk_i) disable iff (!rst_ni) allocate && pending_match);
  CoverWriteCreditStall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) data_valid_i && !write_credit);
  CoverPendingCreditStall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) data_valid_i && write_credit && !pending_credit);
`endif

endmodule
