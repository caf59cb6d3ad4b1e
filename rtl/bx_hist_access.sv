// Histogram line and delta RAM stages

module bx_hist_access #(
    parameter int unsigned SLOTS = 64,
    parameter int unsigned MSHRS = 32,
    parameter int unsigned COUNTERS = 16,
    parameter int unsigned COUNTER_W = 16,
    parameter int unsigned LINE_W = 35,
    localparam int unsigned DATA_W = COUNTERS * COUNTER_W,
    localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned MSHR_W = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Access stage from the lookup
    input bx_hist_pkg::ram_kind_e                       access_kind_i,
    input logic                                         access_write_back_i,
    input logic                   [         SLOT_W-1:0] access_slot_i,
    input logic                   [         MSHR_W-1:0] access_mshr_i,
    input logic                   [COUNTER_INDEX_W-1:0] access_counter_i,
    input bx_pkg::bx_class_e                            access_class_i,
    input logic                   [         DATA_W-1:0] access_data_i,
    input logic                   [         LINE_W-1:0] access_victim_i,

    // Update stage
    output bx_hist_pkg::ram_kind_e                               update_kind_o,
    output logic                                                 update_write_back_o,
    output bx_pkg::bx_class_e                                    update_class_o,
    output logic                   [COUNTERS-1:0][COUNTER_W-1:0] excess_o,
    output logic                   [  DATA_W-1:0]                old_delta_o,

    // Victim for the write-back queue
    output logic              write_push_o,
    output logic [LINE_W-1:0] write_line_o,
    output logic [DATA_W-1:0] write_data_o
);

  import bx_hist_pkg::*;

  // Access stage
  logic                                    cache_read;
  logic                                    delta_read;

  // Update stage
  ram_kind_e                               update_kind_q;
  logic              [         SLOT_W-1:0] update_slot_q;
  logic              [         MSHR_W-1:0] update_mshr_q;
  logic              [COUNTER_INDEX_W-1:0] update_counter_q;
  bx_pkg::bx_class_e                       update_class_q;
  logic              [         DATA_W-1:0] update_data_q;
  logic                                    update_write_back_q;
  logic              [         LINE_W-1:0] update_victim_q;
  logic                                    forward_cache_q;
  logic                                    forward_delta_q;
  logic              [         DATA_W-1:0] last_line_q;
  logic              [         DATA_W-1:0] cache_rdata;
  logic              [         DATA_W-1:0] delta_rdata;
  logic              [         DATA_W-1:0] old_line;
  logic              [         DATA_W-1:0] old_delta;
  logic              [         DATA_W-1:0] new_line;
  logic                                    cache_write;
  logic                                    delta_write;

  // Read the RAMs, forwarding what the update stage writes now
  assign cache_read = (access_kind_i == RAM_LINE)
      || (((access_kind_i == RAM_REFILL) || (access_kind_i == RAM_FLUSH)) && access_write_back_i);
  assign delta_read = (access_kind_i == RAM_DELTA) || (access_kind_i == RAM_REFILL);

  // Keep both RAMs on macros at the reduced builds, where they would fall under the flop limit of the wrapper
  bx_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(SLOTS),
      .PREFER_MACRO(1'b1)
  ) u_line_ram (
      .clk_i(clk_i),
      .write_i(cache_write),
      .write_address_i(update_slot_q),
      .wdata_i(new_line),
      .read_i(cache_read),
      .read_address_i(access_slot_i),
      .rdata_o(cache_rdata)
  );

  bx_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(MSHRS),
      .PREFER_MACRO(1'b1)
  ) u_delta_ram (
      .clk_i(clk_i),
      .write_i(delta_write),
      .write_address_i(update_mshr_q),
      .wdata_i(new_line),
      .read_i(delta_read),
      .read_address_i(access_mshr_i),
      .rdata_o(delta_rdata)
  );

  // Update stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_kind_q <= RAM_NONE;
      update_write_back_q <= 1'b0;
      forward_cache_q <= 1'b0;
      forward_delta_q <= 1'b0;
    end else begin
      update_kind_q <= access_kind_i;
      update_write_back_q <= access_write_back_i;
      forward_cache_q <= cache_read && cache_write && (update_slot_q == access_slot_i);
      forward_delta_q <= delta_read && delta_write && (update_mshr_q == access_mshr_i);
    end
  end

  always_ff @(posedge clk_i) begin
    update_slot_q <= access_slot_i;
    update_mshr_q <= access_mshr_i;
    update_counter_q <= access_counter_i;
    update_class_q <= access_class_i;
    update_data_q <= access_data_i;
    update_victim_q <= access_victim_i;
  end

  // Add to the line or delta, fold deltas on refill
  assign old_line  = forward_cache_q ? last_line_q : cache_rdata;
  assign old_delta = forward_delta_q ? last_line_q : delta_rdata;

  bx_hist_update #(
      .COUNTERS (COUNTERS),
      .COUNTER_W(COUNTER_W)
  ) u_update (
      .increment_i((update_kind_q == RAM_LINE) || (update_kind_q == RAM_DELTA)),
      .allocate_i(update_kind_q == RAM_ALLOCATE),
      .refill_i(update_kind_q == RAM_REFILL),
      .counter_i(update_counter_q),
      .old_i((update_kind_q == RAM_DELTA) ? old_delta : old_line),
      .delta_i(old_delta),
      .data_i(update_data_q),
      .new_o(new_line),
      .excess_o(excess_o)
  );

  assign cache_write = (update_kind_q == RAM_LINE) || (update_kind_q == RAM_REFILL);
  assign delta_write = (update_kind_q == RAM_DELTA) || (update_kind_q == RAM_ALLOCATE);

  always_ff @(posedge clk_i) begin
    if (cache_write || delta_write) begin
      last_line_q <= new_line;
    end
  end

  assign update_kind_o = update_kind_q;
  assign update_write_back_o = (update_kind_q != RAM_NONE) && update_write_back_q;
  assign update_class_o = update_class_q;
  assign old_delta_o = old_delta;

  // Queue the victim for write-back
  assign write_push_o = ((update_kind_q == RAM_REFILL) || (update_kind_q == RAM_FLUSH)) && update_write_back_q;
  assign write_line_o = update_victim_q;
  assign write_data_o = old_line;

`ifndef SYNTHESIS
  // Cover points
  CoverBackToBackLine :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forward_cache_q && (update_kind_q == RAM_LINE));
  CoverBackToBackDelta :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forward_delta_q && (update_kind_q == RAM_DELTA));
`endif

endmodule
