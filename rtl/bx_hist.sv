// Histogram cache

// The histogram sizes do not depend on the build configuration, which is kept for a uniform interface.
/* verilator lint_off UNUSEDPARAM */
module bx_hist #(
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT,
    parameter type axi_req_t = bx_pkg::bx_axi_req_t,
    parameter type axi_rsp_t = bx_pkg::bx_axi_rsp_t,
    parameter int unsigned SETS = 16,
    parameter int unsigned WAYS = 4,
    parameter int unsigned MSHRS = 32,
    parameter int unsigned PENDING_DEPTH = 32,
    parameter int unsigned WRITE_DEPTH = 4
) (
    input logic clk_i,
    // The assertions sample the asynchronous reset in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  bx_pkg::bx_bin_item_t in_item_i,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output logic                      done_o,
    output logic                      error_event_o,
    output bx_pkg::bx_counter_t [2:0] counters_o,
    input  logic                      counter_clear_i
);
  /* verilator lint_on UNUSEDPARAM */

  import bx_pkg::*;

  // Line geometry
  localparam int unsigned OFFSET_W = $clog2(AXI_DATA_W / 8);
  localparam int unsigned LINE_W = ADDR_W - OFFSET_W;
  localparam int unsigned BIN_COUNTER_W = 16;
  localparam int unsigned COUNTERS = AXI_DATA_W / BIN_COUNTER_W;
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam int unsigned SLOTS = SETS * WAYS;
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned MSHR_W = (MSHRS > 1) ? $clog2(MSHRS) : 1;
  localparam int unsigned PENDING_W = (PENDING_DEPTH > 1) ? $clog2(PENDING_DEPTH) : 1;
  localparam int unsigned PENDING_COUNT_W = $clog2(PENDING_DEPTH + 1);
  localparam int unsigned MSHR_COUNT_W = $clog2(MSHRS + 1);
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam int unsigned PARTIAL_W = BIN_COUNTER_W + 2;
  localparam int unsigned EXCESS_W = BIN_COUNTER_W + 4;

  typedef logic [LINE_W-1:0] line_address_t;
  typedef logic [AXI_DATA_W-1:0] line_data_t;

  typedef enum logic [1:0] {
    PHASE_RUN    = 2'd0,
    PHASE_DRAIN  = 2'd1,
    PHASE_FLUSH  = 2'd2,
    PHASE_FINISH = 2'd3
  } phase_e;

  typedef enum logic [1:0] {
    LOOKUP_NONE      = 2'd0,
    LOOKUP_INCREMENT = 2'd1,
    LOOKUP_REFILL    = 2'd2,
    LOOKUP_FLUSH     = 2'd3
  } lookup_kind_e;

  typedef enum logic [2:0] {
    RAM_NONE     = 3'd0,
    RAM_LINE     = 3'd1,
    RAM_DELTA    = 3'd2,
    RAM_ALLOCATE = 3'd3,
    RAM_REFILL   = 3'd4,
    RAM_FLUSH    = 3'd5
  } ram_kind_e;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    line_data_t          data;
    logic [1:0]          resp;
  } read_data_t;

  typedef struct packed {
    line_address_t line;
    line_data_t    data;
  } write_back_t;

  // Read data register
  read_data_t                                             read_in;
  read_data_t                                             data_item;
  logic                                                   data_valid;
  logic                                                   read_ready;
  logic                                                   data_error;

  // Write response register
  logic                                                   response_valid_q;
  logic                                                   response_error_q;

  // Frame control
  phase_e                                                 phase_q;
  logic          [           SLOT_W:0]                    sweep_q;

  // Arbitration
  logic                                                   write_credit;
  logic                                                   pending_credit;
  logic                                                   mshr_credit;
  logic                                                   take_data;
  logic                                                   take_sweep;
  logic                                                   take_input;
  logic          [                2:0]                    write_backs;

  // Lookup stage
  lookup_kind_e                                           lookup_kind_q;
  line_address_t                                          lookup_line_q;
  logic          [COUNTER_INDEX_W-1:0]                    lookup_counter_q;
  bx_class_e                                              lookup_class_q;
  logic          [         MSHR_W-1:0]                    lookup_mshr_q;
  logic          [         SLOT_W-1:0]                    lookup_slot_q;
  line_data_t                                             lookup_data_q;
  logic                                                   lookup_writes_back;

  // Tables
  logic                                                   tag_hit;
  logic          [         SLOT_W-1:0]                    hit_slot;
  logic          [         SLOT_W-1:0]                    victim_slot;
  logic                                                   victim_valid;
  line_address_t                                          victim_line;
  logic                                                   flush_valid;
  line_address_t                                          flush_line;
  logic                                                   mshr_match;
  logic          [         MSHR_W-1:0]                    mshr_match_index;
  logic          [         MSHR_W-1:0]                    mshr_free_index;
  logic          [   MSHR_COUNT_W-1:0]                    mshr_free_count;
  logic                                                   mshr_busy;
  line_address_t                                          data_line;
  bx_class_e                                              data_class;
  logic                                                   data_expected;
  logic                                                   pending_match;
  logic          [      PENDING_W-1:0]                    pending_match_index;
  logic          [      PENDING_W-1:0]                    pending_head;
  logic          [PENDING_COUNT_W-1:0]                    pending_count;
  logic                                                   lookup_increment;
  logic                                                   lookup_refill;
  logic                                                   lookup_flush;
  logic                                                   touch;
  logic                                                   allocate;
  logic                                                   install;
  logic                                                   pending_push;
  line_address_t                                          pending_push_line;

  // Access stage
  ram_kind_e                                              access_kind_q;
  logic          [         SLOT_W-1:0]                    access_slot_q;
  logic          [         MSHR_W-1:0]                    access_mshr_q;
  logic          [COUNTER_INDEX_W-1:0]                    access_counter_q;
  bx_class_e                                              access_class_q;
  line_data_t                                             access_data_q;
  logic                                                   access_write_back_q;
  line_address_t                                          access_victim_q;
  logic                                                   cache_read;
  logic                                                   delta_read;

  // Update stage
  ram_kind_e                                              update_kind_q;
  logic          [         SLOT_W-1:0]                    update_slot_q;
  logic          [         MSHR_W-1:0]                    update_mshr_q;
  logic          [COUNTER_INDEX_W-1:0]                    update_counter_q;
  bx_class_e                                              update_class_q;
  line_data_t                                             update_data_q;
  logic                                                   update_write_back_q;
  line_address_t                                          update_victim_q;
  logic                                                   forward_cache_q;
  logic                                                   forward_delta_q;
  line_data_t                                             last_line_q;
  line_data_t                                             cache_rdata;
  line_data_t                                             delta_rdata;
  line_data_t                                             old_line;
  line_data_t                                             old_delta;
  line_data_t                                             new_line;
  logic          [       COUNTERS-1:0][BIN_COUNTER_W-1:0] excess;
  logic                                                   cache_write;
  logic                                                   delta_write;

  // Write-back queue and channels
  logic                                                   write_push;
  write_back_t                                            write_in;
  logic                                                   write_valid;
  // The credits keep the queue from filling, so its ready is only checked by an assertion.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                   write_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                   write_pop;
  write_back_t                                            write_head;
  logic          [  WRITE_COUNT_W-1:0]                    write_count;
  logic                                                   address_done_q;
  logic                                                   data_done_q;
  logic                                                   write_address_valid;
  logic                                                   write_data_valid;
  logic                                                   read_address_valid;
  logic          [         MSHR_W-1:0]                    read_address_id;
  line_address_t                                          read_address_line;

  // Saturation count pipeline
  logic                                                   excess_valid_q;
  bx_class_e                                              excess_class_q;
  logic          [       COUNTERS-1:0][BIN_COUNTER_W-1:0] excess_q;
  logic                                                   partial_valid_q;
  bx_class_e                                              partial_class_q;
  logic          [                3:0][    PARTIAL_W-1:0] partial_q;
  logic                                                   total_valid_q;
  bx_class_e                                              total_class_q;
  logic          [       EXCESS_W-1:0]                    total_q;

  bx_counter_t   [                2:0]                    counters_q;
  logic                                                   error_event_q;
  logic                                                   done_q;
  logic                                                   finished;

  // Read data channel register
  assign read_in = '{id: axi_rsp_i.r.id, data: axi_rsp_i.r.data, resp: axi_rsp_i.r.resp};

  bx_reg_slice #(
      .item_t(read_data_t)
  ) u_read_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(axi_rsp_i.r_valid),
      .in_ready_o(read_ready),
      .in_item_i(read_in),
      .out_valid_o(data_valid),
      .out_ready_i(take_data),
      .out_item_o(data_item)
  );

  // Read data for an ID with no read outstanding is dropped and counted as an error
  assign data_error = take_data && (data_item.resp[1] || !data_expected);

  // Write response register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_valid_q <= 1'b0;
      response_error_q <= 1'b0;
    end else begin
      response_valid_q <= axi_rsp_i.b_valid;
      response_error_q <= axi_rsp_i.b_valid && axi_rsp_i.b.resp[1];
    end
  end

  // Credits from the registers of this cycle
  assign lookup_writes_back = (lookup_kind_q == LOOKUP_REFILL) || (lookup_kind_q == LOOKUP_FLUSH);
  assign write_backs = 3'(lookup_writes_back) + 3'((access_kind_q != RAM_NONE) && access_write_back_q)
      + 3'((update_kind_q != RAM_NONE) && update_write_back_q);
  assign write_credit = (32'(write_count) + 32'(write_backs)) < WRITE_DEPTH;
  assign pending_credit = (32'(pending_count) + 32'(lookup_writes_back)) < PENDING_DEPTH;
  assign mshr_credit = mshr_free_count > MSHR_COUNT_W'(lookup_kind_q == LOOKUP_INCREMENT);

  // Arbitration: read data, then the flush sweep, then the input
  assign take_data = data_valid && write_credit && pending_credit;
  assign take_sweep = !data_valid && (phase_q == PHASE_FLUSH) && (sweep_q < (SLOT_W + 1)'(SLOTS))
      && write_credit && pending_credit;
  assign in_ready_o = !data_valid && (phase_q == PHASE_RUN) && mshr_credit;
  assign take_input = in_valid_i && in_ready_o;

  // Lookup stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_kind_q <= LOOKUP_NONE;
    end else if (take_data) begin
      lookup_kind_q <= data_expected ? LOOKUP_REFILL : LOOKUP_NONE;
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
      lookup_line_q  <= data_line;
      lookup_class_q <= data_class;
      lookup_mshr_q  <= MSHR_W'(data_item.id);
      lookup_data_q  <= data_item.data;
    end else if (take_sweep) begin
      lookup_slot_q <= SLOT_W'(sweep_q);
    end else if (take_input) begin
      lookup_line_q    <= in_item_i.address[ADDR_W-1:OFFSET_W];
      lookup_counter_q <= in_item_i.address[OFFSET_W-1:1];
      lookup_class_q   <= in_item_i.bin_class;
    end
  end

  // Lookup: tags, MSHRs and pending write-backs in parallel
  assign lookup_increment = (lookup_kind_q == LOOKUP_INCREMENT);
  assign lookup_refill = (lookup_kind_q == LOOKUP_REFILL);
  assign lookup_flush = (lookup_kind_q == LOOKUP_FLUSH);
  assign touch = lookup_increment && tag_hit;
  assign allocate = lookup_increment && !tag_hit && !mshr_match;
  assign install = lookup_refill;
  assign pending_push = (lookup_refill && victim_valid) || (lookup_flush && flush_valid);
  assign pending_push_line = lookup_refill ? victim_line : flush_line;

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
      .busy_o(mshr_busy),
      .allocate_i(allocate),
      .allocate_line_i(lookup_line_q),
      .allocate_class_i(lookup_class_q),
      .allocate_held_i(pending_match),
      .allocate_wait_index_i(pending_match_index),
      .retire_i(lookup_refill),
      .retire_index_i(lookup_mshr_q),
      .data_id_i(MSHR_W'(data_item.id)),
      .data_line_o(data_line),
      .data_class_o(data_class),
      .data_expected_o(data_expected),
      .release_i(response_valid_q),
      .release_index_i(pending_head),
      .read_valid_o(read_address_valid),
      .read_ready_i(axi_rsp_i.ar_ready),
      .read_id_o(read_address_id),
      .read_line_o(read_address_line)
  );

  bx_hist_pending #(
      .DEPTH (PENDING_DEPTH),
      .LINE_W(LINE_W)
  ) u_pending (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(pending_push),
      .push_line_i(pending_push_line),
      .pop_i(response_valid_q),
      .head_o(pending_head),
      .lookup_line_i(lookup_line_q),
      .match_o(pending_match),
      .match_index_o(pending_match_index),
      .count_o(pending_count)
  );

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
    access_counter_q <= lookup_counter_q;
    access_class_q <= lookup_class_q;
    access_data_q <= lookup_data_q;
    access_victim_q <= pending_push_line;
    access_slot_q <= lookup_flush ? lookup_slot_q : (lookup_refill ? victim_slot : hit_slot);
    access_mshr_q <= lookup_refill ? lookup_mshr_q : (allocate ? mshr_free_index : mshr_match_index);
  end

  // Access: read the RAMs, forwarding what the update stage writes now
  assign cache_read = (access_kind_q == RAM_LINE)
      || (((access_kind_q == RAM_REFILL) || (access_kind_q == RAM_FLUSH)) && access_write_back_q);
  assign delta_read = (access_kind_q == RAM_DELTA) || (access_kind_q == RAM_REFILL);

  bx_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(SLOTS)
  ) u_line_ram (
      .clk_i(clk_i),
      .write_i(cache_write),
      .write_address_i(update_slot_q),
      .wdata_i(new_line),
      .read_i(cache_read),
      .read_address_i(access_slot_q),
      .rdata_o(cache_rdata)
  );

  bx_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(MSHRS)
  ) u_delta_ram (
      .clk_i(clk_i),
      .write_i(delta_write),
      .write_address_i(update_mshr_q),
      .wdata_i(new_line),
      .read_i(delta_read),
      .read_address_i(access_mshr_q),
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
      update_kind_q <= access_kind_q;
      update_write_back_q <= access_write_back_q;
      forward_cache_q <= cache_read && cache_write && (update_slot_q == access_slot_q);
      forward_delta_q <= delta_read && delta_write && (update_mshr_q == access_mshr_q);
    end
  end

  always_ff @(posedge clk_i) begin
    update_slot_q <= access_slot_q;
    update_mshr_q <= access_mshr_q;
    update_counter_q <= access_counter_q;
    update_class_q <= access_class_q;
    update_data_q <= access_data_q;
    update_victim_q <= access_victim_q;
  end

  // Update: add to the line or delta, fold deltas on refill
  assign old_line  = forward_cache_q ? last_line_q : cache_rdata;
  assign old_delta = forward_delta_q ? last_line_q : delta_rdata;

  bx_hist_update #(
      .COUNTERS (COUNTERS),
      .COUNTER_W(BIN_COUNTER_W)
  ) u_update (
      .increment_i((update_kind_q == RAM_LINE) || (update_kind_q == RAM_DELTA)),
      .allocate_i(update_kind_q == RAM_ALLOCATE),
      .refill_i(update_kind_q == RAM_REFILL),
      .counter_i(update_counter_q),
      .old_i((update_kind_q == RAM_DELTA) ? old_delta : old_line),
      .delta_i(old_delta),
      .data_i(update_data_q),
      .new_o(new_line),
      .excess_o(excess)
  );

  assign cache_write = (update_kind_q == RAM_LINE) || (update_kind_q == RAM_REFILL);
  assign delta_write = (update_kind_q == RAM_DELTA) || (update_kind_q == RAM_ALLOCATE);

  always_ff @(posedge clk_i) begin
    if (cache_write || delta_write) begin
      last_line_q <= new_line;
    end
  end

  // Queue the victim for write-back
  assign write_push = ((update_kind_q == RAM_REFILL) || (update_kind_q == RAM_FLUSH)) && update_write_back_q;
  assign write_in = '{line: update_victim_q, data: old_line};

  bx_fifo #(
      .item_t(write_back_t),
      .DEPTH (WRITE_DEPTH)
  ) u_write_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(write_push),
      .in_ready_o(write_ready),
      .in_item_i(write_in),
      .out_valid_o(write_valid),
      .out_ready_i(write_pop),
      .out_item_o(write_head),
      .count_o(write_count)
  );

  // Write address and data leave independently
  assign write_address_valid = write_valid && !address_done_q;
  assign write_data_valid = write_valid && !data_done_q;
  assign write_pop = write_valid && (address_done_q || axi_rsp_i.aw_ready)
      && (data_done_q || axi_rsp_i.w_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_done_q <= 1'b0;
      data_done_q <= 1'b0;
    end else if (write_pop) begin
      address_done_q <= 1'b0;
      data_done_q <= 1'b0;
    end else begin
      address_done_q <= address_done_q || (write_address_valid && axi_rsp_i.aw_ready);
      data_done_q <= data_done_q || (write_data_valid && axi_rsp_i.w_ready);
    end
  end

  // AXI requests
  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw_valid = write_address_valid;
    axi_req_o.aw.id = '0;
    axi_req_o.aw.addr = {write_head.line, OFFSET_W'(0)};
    axi_req_o.aw.len = 8'd0;
    axi_req_o.aw.size = AXI_SIZE_32B;
    axi_req_o.aw.burst = AXI_BURST_INCR;
    axi_req_o.w_valid = write_data_valid;
    axi_req_o.w.data = write_head.data;
    axi_req_o.w.strb = '1;
    axi_req_o.w.last = 1'b1;
    axi_req_o.b_ready = rst_ni;
    axi_req_o.ar_valid = read_address_valid;
    axi_req_o.ar.id = AXI_ID_W'(read_address_id);
    axi_req_o.ar.addr = {read_address_line, OFFSET_W'(0)};
    axi_req_o.ar.len = 8'd0;
    axi_req_o.ar.size = AXI_SIZE_32B;
    axi_req_o.ar.burst = AXI_BURST_INCR;
    axi_req_o.r_ready = read_ready;
  end

  // Sum the saturated increments in three steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excess_valid_q  <= 1'b0;
      partial_valid_q <= 1'b0;
      total_valid_q   <= 1'b0;
    end else begin
      excess_valid_q  <= (update_kind_q == RAM_LINE) || (update_kind_q == RAM_DELTA)
          || (update_kind_q == RAM_REFILL);
      partial_valid_q <= excess_valid_q;
      total_valid_q <= partial_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    excess_q <= excess;
    excess_class_q <= update_class_q;
    for (int unsigned i = 0; i < 4; i++) begin
      partial_q[i] <= PARTIAL_W'(excess_q[4*i]) + PARTIAL_W'(excess_q[4*i+1])
          + PARTIAL_W'(excess_q[4*i+2]) + PARTIAL_W'(excess_q[4*i+3]);
    end
    partial_class_q <= excess_class_q;
    total_q <= EXCESS_W'(partial_q[0]) + EXCESS_W'(partial_q[1]) + EXCESS_W'(partial_q[2])
        + EXCESS_W'(partial_q[3]);
    total_class_q <= partial_class_q;
  end

  // Counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_q <= '0;
      error_event_q <= 1'b0;
    end else begin
      error_event_q <= data_error || response_error_q;
      if (counter_clear_i) begin
        counters_q <= '0;
      end else begin
        if (total_valid_q && (total_class_q == CLASS_PROMPT)) begin
          counters_q[0] <= counters_q[0] + bx_counter_t'(total_q);
        end
        if (total_valid_q && (total_class_q == CLASS_DELAYED)) begin
          counters_q[1] <= counters_q[1] + bx_counter_t'(total_q);
        end
        counters_q[2] <= counters_q[2] + bx_counter_t'(data_error) + bx_counter_t'(response_error_q);
      end
    end
  end

  assign counters_o = counters_q;
  assign error_event_o = error_event_q;

  // Frame close: drain the MSHRs, sweep every slot, wait for every response
  assign finished = (lookup_kind_q == LOOKUP_NONE) && (access_kind_q == RAM_NONE) && (update_kind_q == RAM_NONE)
      && !write_valid && (pending_count == '0) && !response_valid_q && !excess_valid_q && !partial_valid_q
      && !total_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PHASE_RUN;
      sweep_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (phase_q)
        PHASE_RUN: begin
          if (take_input && in_item_i.close) begin
            phase_q <= PHASE_DRAIN;
          end
        end
        PHASE_DRAIN: begin
          if (!mshr_busy) begin
            phase_q <= PHASE_FLUSH;
            sweep_q <= '0;
          end
        end
        PHASE_FLUSH: begin
          if (take_sweep) begin
            sweep_q <= sweep_q + (SLOT_W + 1)'(1);
          end
          if (sweep_q == (SLOT_W + 1)'(SLOTS)) begin
            phase_q <= PHASE_FINISH;
          end
        end
        default: begin
          if (finished) begin
            phase_q <= PHASE_RUN;
            done_q  <= 1'b1;
          end
        end
      endcase
    end
  end

  assign done_o = done_q;

`ifndef SYNTHESIS
  // Input handshake
  InputStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_ready_o |=> in_valid_i
                   && $stable(
      in_item_i
  ));

  // Protocol checks
  RefillMisses :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_refill |-> !tag_hit && mshr_match
                   && (mshr_match_index == lookup_mshr_q));
  HitOrInFlight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_increment |-> !(tag_hit && mshr_match));
  AllocateHasMshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) allocate |-> mshr_free_count != '0);
  WriteQueueRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_push |-> write_ready);
  NoReadBehindWriteBack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) allocate && pending_match |-> !response_valid_q
                   || (pending_match_index != pending_head));
  WriteAddressStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=>
                   axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));
  WriteDataStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.w_valid && !axi_rsp_i.w_ready |=>
                   axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));
  DoneIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !mshr_busy && (pending_count == '0));

`endif

`ifdef FORMAL
  `define BX_HIST_WATCH
`elsif SYNTHESIS
`else
  `define BX_HIST_WATCH
`endif

`ifdef BX_HIST_WATCH
  // Watched counter: every increment is counted once, in a line or in a delta
  logic [         LINE_W-1:0] watch_line;
  logic [COUNTER_INDEX_W-1:0] watch_counter;
  logic                       watch_armed_q;
  logic [         LINE_W-1:0] watch_line_q;
  logic [COUNTER_INDEX_W-1:0] watch_counter_q;
  logic                       in_watch;
  logic                       in_watch_line;
  logic [                2:0] counter_watch_q;
  logic [                2:0] line_watch_q;
  logic [               31:0] watch_in_q;
  logic [               31:0] watch_line_adds_q;
  logic [               31:0] watch_folded_q;
  logic [               31:0] watch_delta_q;
  logic [               31:0] watch_in_flight;
  logic [  BIN_COUNTER_W-1:0] watch_old_delta;

`ifdef FORMAL
  // An unreset register that holds its value is an arbitrary constant to the solver
  logic [LINE_W-1:0] watch_line_any;
  logic [COUNTER_INDEX_W-1:0] watch_counter_any;

  always_ff @(posedge clk_i) begin
    watch_line_any <= watch_line_any;
    watch_counter_any <= watch_counter_any;
  end

  assign watch_line = watch_line_any;
  assign watch_counter = watch_counter_any;
`else
  // Watch the first counter incremented after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_armed_q <= 1'b0;
      watch_line_q <= '0;
      watch_counter_q <= '0;
    end else if (take_input && !in_item_i.close && !watch_armed_q) begin
      watch_armed_q <= 1'b1;
      watch_line_q <= in_item_i.address[ADDR_W-1:OFFSET_W];
      watch_counter_q <= in_item_i.address[OFFSET_W-1:1];
    end
  end

  assign watch_line = watch_armed_q ? watch_line_q : in_item_i.address[ADDR_W-1:OFFSET_W];
  assign watch_counter = watch_armed_q ? watch_counter_q : in_item_i.address[OFFSET_W-1:1];
`endif
  assign in_watch_line = (take_input && !in_item_i.close && (in_item_i.address[ADDR_W-1:OFFSET_W] == watch_line))
      || (take_data && data_expected && (data_line == watch_line));
  assign in_watch = take_input && !in_item_i.close && (in_item_i.address[ADDR_W-1:OFFSET_W] == watch_line)
      && (in_item_i.address[OFFSET_W-1:1] == watch_counter);
  assign watch_in_flight = 32'(counter_watch_q[0]) + 32'(counter_watch_q[1]) + 32'(counter_watch_q[2]);
  assign watch_old_delta = old_delta[BIN_COUNTER_W*watch_counter+:BIN_COUNTER_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_watch_q <= '0;
      line_watch_q <= '0;
      watch_in_q <= '0;
      watch_line_adds_q <= '0;
      watch_folded_q <= '0;
      watch_delta_q <= '0;
    end else begin
      counter_watch_q <= {counter_watch_q[1:0], in_watch};
      line_watch_q <= {line_watch_q[1:0], in_watch_line};
      watch_in_q <= watch_in_q + 32'(in_watch);
      if (counter_watch_q[2] && (update_kind_q == RAM_LINE)) begin
        watch_line_adds_q <= watch_line_adds_q + 32'd1;
      end
      if (line_watch_q[2] && (update_kind_q == RAM_ALLOCATE)) begin
        watch_delta_q <= 32'(counter_watch_q[2]);
      end else if (counter_watch_q[2] && (update_kind_q == RAM_DELTA)) begin
        watch_delta_q <= watch_delta_q + 32'd1;
      end else if (line_watch_q[2] && (update_kind_q == RAM_REFILL)) begin
        watch_folded_q <= watch_folded_q + watch_delta_q;
        watch_delta_q  <= '0;
      end
    end
  end

  logic watch_conserved;
  logic watch_delta_ok;
  logic watch_allocate_ok;

  assign watch_conserved = watch_in_q == watch_line_adds_q + watch_folded_q + watch_delta_q + watch_in_flight;
  assign watch_delta_ok = !(line_watch_q[2] && ((update_kind_q == RAM_REFILL)
      || (counter_watch_q[2] && (update_kind_q == RAM_DELTA))) && (watch_delta_q < 32'hFFFF))
      || (32'(watch_old_delta) == watch_delta_q);
  assign watch_allocate_ok = !(line_watch_q[2] && (update_kind_q == RAM_ALLOCATE)) || (watch_delta_q == '0);

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (watch_conserved);
      assert (watch_delta_ok);
      assert (watch_allocate_ok);
    end
  end
`else
  MergeConserves :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_conserved);
  DeltaMatches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_delta_ok);
  AllocateFresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_allocate_ok);
`endif

`ifndef FORMAL
  // Cover points, kept out of the formal build because its reader takes no sequences
  CoverBackToBackLine :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forward_cache_q && (update_kind_q == RAM_LINE));
  CoverBackToBackDelta :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forward_delta_q && (update_kind_q == RAM_DELTA));
  CoverMissMerged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lookup_increment && !tag_hit && mshr_match);
  CoverMshrExhausted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !data_valid && (phase_q == PHASE_RUN) && !mshr_credit);
  CoverMissOnPendingWriteBack :
  cover property (@(posedge clk_i) disable iff (!rst_ni) allocate && pending_match);
  CoverWriteCreditStall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) data_valid && !write_credit);
  CoverPendingCreditStall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) data_valid && write_credit && !pending_credit);
  CoverReadError :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_data && data_item.resp[1]);
  CoverUnexpectedReadData :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_data && !data_expected);
  CoverWriteError :
  cover property (@(posedge clk_i) disable iff (!rst_ni) response_error_q);
  CoverSaturation :
  cover property (@(posedge clk_i) disable iff (!rst_ni) total_valid_q && (total_q != '0));
  CoverFrameFlush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_sweep);
  CoverResetMidTraffic :
  cover property (@(posedge clk_i) rst_ni && axi_req_o.ar_valid ##1 !rst_ni);
`endif
`endif

endmodule
