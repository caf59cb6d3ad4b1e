// Histogram cache

module bx_hist #(
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT,
    parameter type axi_req_t = bx_pkg::bx_axi_req_t,
    parameter type axi_rsp_t = bx_pkg::bx_axi_rsp_t,
    // Proof builds narrow the counters, lines and addresses, and leave the upper AXI bits unused.
    parameter int unsigned BIN_COUNTER_W = 16,
    parameter int unsigned COUNTERS = bx_pkg::AXI_DATA_W / BIN_COUNTER_W,
    parameter int unsigned ADDRESS_W = bx_pkg::ADDR_W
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

  import bx_pkg::*;
  import bx_hist_pkg::*;

  // Cache and queue sizes of the build
  localparam int unsigned SETS = CFG.hist_sets;
  localparam int unsigned WAYS = CFG.hist_ways;
  localparam int unsigned MSHRS = CFG.hist_mshrs;
  localparam int unsigned PENDING_DEPTH = CFG.hist_pending_depth;
  localparam int unsigned WRITE_DEPTH = CFG.hist_write_depth;

  // Line geometry
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam int unsigned OFFSET_W = COUNTER_INDEX_W + 1;
  localparam int unsigned LINE_W = ADDRESS_W - OFFSET_W;
  localparam int unsigned DATA_W = COUNTERS * BIN_COUNTER_W;
  localparam int unsigned SLOTS = SETS * WAYS;
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned MSHR_W = (MSHRS > 1) ? $clog2(MSHRS) : 1;
  localparam int unsigned PENDING_COUNT_W = $clog2(PENDING_DEPTH + 1);
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);

  // The saturation sum adds four groups of four counters.
  localparam int unsigned SUM_COUNTERS = 16;
  localparam int unsigned PARTIAL_W = BIN_COUNTER_W + 2;
  localparam int unsigned EXCESS_W = BIN_COUNTER_W + 4;

  typedef enum logic [1:0] {
    PHASE_RUN    = 2'd0,
    PHASE_DRAIN  = 2'd1,
    PHASE_FLUSH  = 2'd2,
    PHASE_FINISH = 2'd3
  } phase_e;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [DATA_W-1:0]   data;
    logic [1:0]          resp;
    logic                expected;
  } read_data_t;

  // Read data register
  read_data_t                                           read_in;
  read_data_t                                           data_item;
  logic                                                 data_valid;
  logic                                                 read_ready;
  logic                                                 take_data;
  logic                                                 data_expected;
  logic                                                 beat_expected;
  logic                                                 data_error;
  logic        [         LINE_W-1:0]                    data_line;

  // Write response register
  logic                                                 response_valid_q;
  logic                                                 response_error_q;
  logic                                                 response_expected;
  logic        [PENDING_COUNT_W-1:0]                    unanswered_q;

  // Frame control
  phase_e                                               phase_q;
  logic        [           SLOT_W:0]                    sweep_q;
  logic                                                 take_input;
  logic                                                 take_sweep;
  logic                                                 mshr_busy;
  logic                                                 lookup_busy;
  logic        [PENDING_COUNT_W-1:0]                    pending_count;
  logic                                                 pipeline_busy;
  logic                                                 finished;
  logic                                                 done_q;

  // Read address channel
  logic                                                 read_address_valid;
  logic        [         MSHR_W-1:0]                    read_address_id;
  logic        [         LINE_W-1:0]                    read_address_line;

  // Access and update stages
  ram_kind_e                                            access_kind;
  logic                                                 access_write_back;
  logic        [         SLOT_W-1:0]                    access_slot;
  logic        [         MSHR_W-1:0]                    access_mshr;
  logic        [COUNTER_INDEX_W-1:0]                    access_counter;
  bx_class_e                                            access_class;
  logic        [         DATA_W-1:0]                    access_data;
  logic        [         LINE_W-1:0]                    access_victim;
  ram_kind_e                                            update_kind;
  logic                                                 update_write_back;
  bx_class_e                                            update_class;
  logic        [       COUNTERS-1:0][BIN_COUNTER_W-1:0] excess;
  // The update stage delta feeds only the merge watch of simulation.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [         DATA_W-1:0]                    old_delta;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write-back
  logic                                                 write_push;
  logic        [         LINE_W-1:0]                    write_push_line;
  logic        [         DATA_W-1:0]                    write_push_data;
  logic        [  WRITE_COUNT_W-1:0]                    write_count;
  logic                                                 write_valid;
  logic                                                 write_sent;
  logic                                                 write_address_valid;
  logic                                                 write_data_valid;
  logic        [         LINE_W-1:0]                    write_line;
  logic        [         DATA_W-1:0]                    write_data;

  // Saturation count pipeline
  logic                                                 excess_valid_q;
  bx_class_e                                            excess_class_q;
  logic        [   SUM_COUNTERS-1:0][BIN_COUNTER_W-1:0] excess_q;
  logic                                                 partial_valid_q;
  bx_class_e                                            partial_class_q;
  logic        [                3:0][    PARTIAL_W-1:0] partial_q;
  logic                                                 total_valid_q;
  bx_class_e                                            total_class_q;
  logic        [       EXCESS_W-1:0]                    total_q;

  bx_counter_t [                2:0]                    counters_q;
  logic                                                 error_event_q;

  // Check the build sizes
  if (COUNTERS > SUM_COUNTERS) begin : g_counters_check
    $error("bx_hist: the saturation sum takes at most 16 counters a line");
  end
  if ((SETS & (SETS - 1)) != 0 || (WAYS & (WAYS - 1)) != 0) begin : g_geometry_check
    $error("bx_hist: hist_sets and hist_ways must be powers of two");
  end
  if (MSHRS < 1 || MSHRS > 2 ** AXI_ID_W) begin : g_mshr_check
    $error("bx_hist: the MSHR index is the read ID, so hist_mshrs must be 1 to 32");
  end
  if (PENDING_DEPTH < 1 || WRITE_DEPTH < 2) begin : g_queue_check
    $error("bx_hist: hist_pending_depth must be at least 1 and hist_write_depth at least 2");
  end

  // Read data channel register
  assign read_in = '{
          id: axi_rsp_i.r.id,
          data: axi_rsp_i.r.data[DATA_W-1:0],
          resp: axi_rsp_i.r.resp,
          expected: beat_expected
      };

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
  assign data_expected = data_item.expected;
  assign data_error = take_data && (data_item.resp[1] || !data_expected);

  // Write response register
  // A response while every write sent has its response is dropped and counted as an error. Retiring a pending entry
  // on it would free a line whose write is still queued, or wrap the pending count.
  assign response_expected = (unanswered_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_valid_q <= 1'b0;
      response_error_q <= 1'b0;
      unanswered_q <= '0;
    end else begin
      response_valid_q <= axi_rsp_i.b_valid && response_expected;
      response_error_q <= axi_rsp_i.b_valid && (axi_rsp_i.b.resp[1] || !response_expected);
      unanswered_q <= unanswered_q + PENDING_COUNT_W'(write_sent)
          - PENDING_COUNT_W'(axi_rsp_i.b_valid && response_expected);
    end
  end

  // Arbitration, lookup and access stage registers
  assign take_input = in_valid_i && in_ready_o;

  bx_hist_lookup #(
      .SETS(SETS),
      .WAYS(WAYS),
      .MSHRS(MSHRS),
      .PENDING_DEPTH(PENDING_DEPTH),
      .WRITE_DEPTH(WRITE_DEPTH),
      .LINE_W(LINE_W),
      .COUNTER_INDEX_W(COUNTER_INDEX_W),
      .DATA_W(DATA_W),
      .ID_W(AXI_ID_W)
  ) u_lookup (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(in_valid_i),
      .in_ready_o(in_ready_o),
      .in_item_i(in_item_i),
      .beat_i(axi_rsp_i.r_valid && read_ready),
      .beat_id_i(axi_rsp_i.r.id),
      .beat_expected_o(beat_expected),
      .data_valid_i(data_valid),
      .data_id_i(data_item.id),
      .data_i(data_item.data),
      .data_expected_i(data_expected),
      .take_data_o(take_data),
      .data_line_o(data_line),
      .run_i(phase_q == PHASE_RUN),
      .sweep_valid_i((phase_q == PHASE_FLUSH) && (sweep_q < (SLOT_W + 1)'(SLOTS))),
      .sweep_slot_i(SLOT_W'(sweep_q)),
      .take_sweep_o(take_sweep),
      .mshr_busy_o(mshr_busy),
      .lookup_busy_o(lookup_busy),
      .write_count_i(write_count),
      .update_write_back_i(update_write_back),
      .response_i(response_valid_q),
      .pending_count_o(pending_count),
      .read_valid_o(read_address_valid),
      .read_ready_i(axi_rsp_i.ar_ready),
      .read_id_o(read_address_id),
      .read_line_o(read_address_line),
      .access_kind_o(access_kind),
      .access_write_back_o(access_write_back),
      .access_slot_o(access_slot),
      .access_mshr_o(access_mshr),
      .access_counter_o(access_counter),
      .access_class_o(access_class),
      .access_data_o(access_data),
      .access_victim_o(access_victim)
  );

  // Line and delta RAMs, update
  bx_hist_access #(
      .SLOTS(SLOTS),
      .MSHRS(MSHRS),
      .COUNTERS(COUNTERS),
      .COUNTER_W(BIN_COUNTER_W),
      .LINE_W(LINE_W)
  ) u_access (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .access_kind_i(access_kind),
      .access_write_back_i(access_write_back),
      .access_slot_i(access_slot),
      .access_mshr_i(access_mshr),
      .access_counter_i(access_counter),
      .access_class_i(access_class),
      .access_data_i(access_data),
      .access_victim_i(access_victim),
      .update_kind_o(update_kind),
      .update_write_back_o(update_write_back),
      .update_class_o(update_class),
      .excess_o(excess),
      .old_delta_o(old_delta),
      .write_push_o(write_push),
      .write_line_o(write_push_line),
      .write_data_o(write_push_data)
  );

  // Write-back queue and channels
  bx_hist_write #(
      .DEPTH (WRITE_DEPTH),
      .LINE_W(LINE_W),
      .DATA_W(DATA_W)
  ) u_write (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(write_push),
      .push_line_i(write_push_line),
      .push_data_i(write_push_data),
      .count_o(write_count),
      .busy_o(write_valid),
      .sent_o(write_sent),
      .address_valid_o(write_address_valid),
      .address_ready_i(axi_rsp_i.aw_ready),
      .data_valid_o(write_data_valid),
      .data_ready_i(axi_rsp_i.w_ready),
      .line_o(write_line),
      .data_o(write_data)
  );

  // AXI requests
  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw_valid = write_address_valid;
    axi_req_o.aw.id = '0;
    axi_req_o.aw.addr[ADDRESS_W-1:0] = {write_line, OFFSET_W'(0)};
    axi_req_o.aw.len = 8'd0;
    axi_req_o.aw.size = AXI_SIZE_32B;
    axi_req_o.aw.burst = AXI_BURST_INCR;
    axi_req_o.w_valid = write_data_valid;
    axi_req_o.w.data[DATA_W-1:0] = write_data;
    axi_req_o.w.strb = '1;
    axi_req_o.w.last = 1'b1;
    axi_req_o.b_ready = rst_ni;
    axi_req_o.ar_valid = read_address_valid;
    axi_req_o.ar.id = AXI_ID_W'(read_address_id);
    axi_req_o.ar.addr[ADDRESS_W-1:0] = {read_address_line, OFFSET_W'(0)};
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
      excess_valid_q  <= (update_kind == RAM_LINE) || (update_kind == RAM_DELTA) || (update_kind == RAM_REFILL);
      partial_valid_q <= excess_valid_q;
      total_valid_q <= partial_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    excess_q <= (SUM_COUNTERS * BIN_COUNTER_W)'(excess);
    excess_class_q <= update_class;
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

  // Drain the MSHRs, sweep every slot and wait for every response at frame close
  assign pipeline_busy = lookup_busy || (access_kind != RAM_NONE) || (update_kind != RAM_NONE);
  assign finished = !pipeline_busy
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

  // Write channels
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

  // Every write sent and not answered keeps its pending entry
  UnansweredPending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (32'(unanswered_q) + 32'(response_valid_q)) <= 32'(pending_count));

  // Merge watch on the first counter incremented after reset
  bx_hist_watch #(
      .LINE_W(LINE_W),
      .COUNTERS(COUNTERS),
      .COUNTER_W(BIN_COUNTER_W)
  ) u_watch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .increment_i(take_input && !in_item_i.close),
      .increment_line_i(in_item_i.address[OFFSET_W+:LINE_W]),
      .increment_counter_i(in_item_i.address[1+:COUNTER_INDEX_W]),
      .refill_i(take_data && data_expected),
      .refill_line_i(data_line),
      .update_kind_i(update_kind),
      .old_delta_i(old_delta)
  );

  // Cover points
  CoverReadError :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_data && data_item.resp[1]);
  CoverUnexpectedReadData :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_data && !data_expected);
  CoverWriteError :
  cover property (@(posedge clk_i) disable iff (!rst_ni) response_error_q);
  CoverStrayWriteResponse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.b_valid && !response_expected);
  CoverSaturation :
  cover property (@(posedge clk_i) disable iff (!rst_ni) total_valid_q && (total_q != '0));
  CoverFrameFlush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_sweep);
  CoverResetMidTraffic :
  cover property (@(posedge clk_i) rst_ni && axi_req_o.ar_valid ##1 !rst_ni);
`endif

endmodule
