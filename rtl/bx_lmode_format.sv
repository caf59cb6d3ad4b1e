// List-mode record formatter

module bx_lmode_format
  import bx_pkg::*;
  import bx_lmode_pkg::*;
(
    input logic clk_i,
    // Readies are gated with the reset to stay low in reset, so the reset also reaches flop inputs
    // that are held in reset whenever it is low
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic            in_valid_i,
    output logic            in_ready_o,
    input  bx_record_item_t in_item_i,

    // Only the frame times, number and start era are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input bx_frame_ctl_t frame_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          arm_i,

    input logic     [3:0] gate_i,
    input bx_time_t       timebase_i,

    output logic                    out_valid_o,
    input  logic                    out_ready_i,
    output bx_record_t              out_record_o,
    output bx_record_class_e        out_class_o,
    output logic             [ 3:0] out_levels_o,
    output logic                    out_gate_loss_o,
    output logic             [31:0] out_lost_o,

    output logic gate_lost_o
);

  localparam int unsigned GATE_DEPTH = 16;
  localparam int unsigned GATE_COUNT_W = $clog2(GATE_DEPTH + 1);

  typedef enum logic [1:0] {
    FRAME_IDLE,
    FRAME_ARMED,
    FRAME_OPEN
  } frame_state_e;

  typedef struct packed {
    bx_record_item_t item;
    bx_time_t elapsed;
  } staged_item_t;

  frame_state_e frame_state_q;
  bx_time_t     frame_length_q;
  logic         dropped_valid;

  // Input stage
  staged_item_t staged_in;
  staged_item_t staged;
  logic         staged_valid;
  logic         staged_ready;

  assign staged_in.item = in_item_i;
  assign staged_in.elapsed = in_item_i.event_time - frame_ctl_i.frame_start;

  bx_reg_slice #(
      .item_t(staged_item_t)
  ) u_input_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_item_i  (staged_in),
      .out_valid_o(staged_valid),
      .out_ready_i(staged_ready),
      .out_item_o (staged)
  );

  // Gate edge detection
  logic                             gate_primed_q;
  logic          [             3:0] gate_previous_q;
  logic                             gate_edge;
  logic                             gate_drop;
  logic                             gate_push;
  logic                             gate_push_ready;
  bx_gate_edge_t                    gate_edge_in;
  logic                             fifo_head_valid;
  logic                             fifo_pop;
  bx_gate_edge_t                    fifo_head;
  logic                             gate_head_valid;
  logic                             gate_head_dropped;
  logic                             gate_pop;
  bx_gate_edge_t                    gate_head;
  logic          [GATE_COUNT_W-1:0] gate_count;

  // Count eras of the time base
  bx_era_t timebase_era;

  bx_time_era u_era (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .timebase_i(timebase_i),
      .era_o     (timebase_era)
  );

  // Drop edges behind earlier dropped ones as well, so the dropped edges stay one entry at the tail.
  assign gate_edge = gate_primed_q && (gate_i != gate_previous_q);
  assign gate_edge_in.era = timebase_era;
  assign gate_edge_in.stamp = timebase_i;
  assign gate_edge_in.levels = gate_i;
  assign gate_edge_in.changed = gate_i ^ gate_previous_q;
  assign gate_drop = gate_edge && (!gate_push_ready || dropped_valid);
  assign gate_push = gate_edge && !gate_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_primed_q   <= 1'b0;
      gate_previous_q <= '0;
    end else begin
      gate_primed_q   <= 1'b1;
      gate_previous_q <= gate_i;
    end
  end

  bx_fifo #(
      .item_t(bx_gate_edge_t),
      .DEPTH (GATE_DEPTH)
  ) u_gate_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (gate_push),
      .in_ready_o (gate_push_ready),
      .in_item_i  (gate_edge_in),
      .out_valid_o(fifo_head_valid),
      .out_ready_i(fifo_pop),
      .out_item_o (fifo_head),
      .count_o    (gate_count)
  );

  // Dropped edges behind the FIFO
  // The last dropped edge is held with its elapsed time, and a cycle later it is classed. An edge stamped inside
  // the armed frame joins the report, which keeps the count, stamp and levels of such edges. Any other edge waits
  // behind the report only to update the gate levels, so a run that crosses the frame start or stop is split
  // there and its edges outside the frame are never counted.
  logic                 drop_q;
  bx_gate_edge_t        latest_edge_q;
  bx_time_t             latest_elapsed_q;
  logic                 latest_armed_q;
  logic                 latest_lost;
  logic                 report_valid_q;
  logic          [31:0] report_count_q;
  bx_gate_edge_t        report_edge_q;
  logic                 tail_valid_q;
  logic                 dropped_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= gate_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gate_drop) begin
      latest_edge_q <= gate_edge_in;
      latest_elapsed_q <= timebase_i - frame_ctl_i.frame_start;
      latest_armed_q <= (frame_state_q != FRAME_IDLE);
    end
  end

  // Follow the time base through the armed frame
  // The stream can be held for as long as the memory likes, so the time base can run 2^47 or more past the start
  // before the frame closes here, where the elapsed time of a stamp reads as before the start or wraps to inside.
  // One step of the time base is below 2^47, so the cycle in which it passes the start and the stop is seen.
  bx_time_t timebase_elapsed_q;
  bx_time_t previous_elapsed_q;
  logic     timebase_started_q;
  logic     timebase_stopped_q;
  logic     timebase_wrapped;
  logic     timebase_started;
  logic     timebase_stopped;

  assign timebase_wrapped = timebase_elapsed_q < previous_elapsed_q;
  assign timebase_started = timebase_started_q || timebase_wrapped;
  assign timebase_stopped = timebase_stopped_q || (timebase_started &&
      ((timebase_elapsed_q >= frame_length_q) || (timebase_started_q && timebase_wrapped)));

  always_ff @(posedge clk_i) begin
    timebase_elapsed_q <= timebase_i - frame_ctl_i.frame_start;
    previous_elapsed_q <= timebase_elapsed_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timebase_started_q <= 1'b0;
      timebase_stopped_q <= 1'b0;
    end else if (arm_i) begin
      timebase_started_q <= 1'b0;
      timebase_stopped_q <= 1'b0;
    end else begin
      timebase_started_q <= timebase_started;
      timebase_stopped_q <= timebase_stopped;
    end
  end

  // Class the edges stamped at or after the stop
  // Stamps in the FIFO never decrease, so such edges are its last entries. Count the entries ahead of them, each
  // classed a cycle after its push, before which it cannot be the settled head.
  logic                    push_q;
  logic [GATE_COUNT_W-1:0] early_count_q;
  logic                    latest_stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
      early_count_q <= '0;
      latest_stopped_q <= 1'b0;
    end else begin
      push_q <= gate_push;
      if (arm_i) begin
        early_count_q <= gate_count - GATE_COUNT_W'(fifo_pop);
      end else begin
        early_count_q <= early_count_q - GATE_COUNT_W'(fifo_pop && (early_count_q != '0)) +
            GATE_COUNT_W'(push_q && !timebase_stopped);
      end
      if (drop_q) begin
        latest_stopped_q <= timebase_stopped;
      end
    end
  end

  assign latest_lost = drop_q && latest_armed_q && !timebase_stopped && (latest_elapsed_q < frame_length_q);

  // Update the report and the tail
  // A report taken in the cycle a lost edge is classed restarts with that edge alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
      report_count_q <= '0;
      tail_valid_q   <= 1'b0;
    end else begin
      report_valid_q <= latest_lost || (report_valid_q && !dropped_pop);
      report_count_q <= (dropped_pop ? '0 : report_count_q) + 32'(latest_lost);
      tail_valid_q <= (drop_q && !latest_lost) ||
          (tail_valid_q && !latest_lost && !(dropped_pop && !report_valid_q));
    end
  end

  always_ff @(posedge clk_i) begin
    if (latest_lost) begin
      report_edge_q <= latest_edge_q;
    end
  end

  assign dropped_valid = drop_q || report_valid_q || tail_valid_q;
  assign gate_lost_o = latest_lost;

  // Take the FIFO head first
  assign gate_head_valid = fifo_head_valid || dropped_valid;
  assign gate_head_dropped = !fifo_head_valid;
  assign gate_head = fifo_head_valid ? fifo_head : (report_valid_q ? report_edge_q : latest_edge_q);
  assign fifo_pop = gate_pop && fifo_head_valid;
  assign dropped_pop = gate_pop && !fifo_head_valid;

  // Gate head elapsed time, valid one cycle after the head settles
  bx_time_t gate_elapsed_q;
  logic     gate_long_before_q;
  logic     gate_same_era_q;
  logic     gate_settled_q;
  logic     gate_ready;
  logic     gate_before_start;
  logic     gate_in_frame;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_settled_q <= 1'b0;
    end else begin
      gate_settled_q <= gate_head_valid && !gate_pop && !arm_i;
      // Unsettle a dropped head that moves: the tail at a drop while no report is held, the report at a lost edge
      if (gate_head_dropped && ((gate_drop && !report_valid_q) || latest_lost)) begin
        gate_settled_q <= 1'b0;
      end
    end
  end

  // Class the head against the start on long times
  // An edge can wait in the FIFO while the time base steps 2^48 or more, so the elapsed time of its stamp alone can
  // read as inside the frame. The era difference is taken both with and without the borrow of the stamps, and the
  // borrow only selects between them, to keep the 64-bit carry off this path.
  bx_era_t era_difference;
  bx_era_t era_difference_borrowed;
  logic    stamp_borrow;
  logic    gate_stopped;

  assign era_difference = gate_head.era - frame_ctl_i.start_era;
  assign era_difference_borrowed = era_difference - ERA_W'(1);
  assign stamp_borrow = gate_head.stamp < frame_ctl_i.frame_start;

  always_ff @(posedge clk_i) begin
    gate_elapsed_q <= gate_head.stamp - frame_ctl_i.frame_start;
    gate_long_before_q <= stamp_borrow ? era_difference_borrowed[ERA_W-1] : era_difference[ERA_W-1];
    gate_same_era_q <= stamp_borrow ? (era_difference_borrowed == '0) : (era_difference == '0);
  end

  assign gate_ready = gate_head_valid && gate_settled_q;
  assign gate_stopped = fifo_head_valid ? (early_count_q == '0) : (!report_valid_q && latest_stopped_q);
  assign gate_before_start = !gate_stopped && gate_long_before_q;
  assign gate_in_frame = !gate_stopped && gate_same_era_q && (gate_elapsed_q < frame_length_q);

  // Time tag state
  bx_time_t        tag_elapsed_q;
  logic            tag_beyond_q;
  bx_time_t        tag_time_q;
  logic     [31:0] tag_index_q;
  logic            tag_in_frame_q;
  logic            tag_settled_q;

  // Frame length
  always_ff @(posedge clk_i) begin
    frame_length_q <= frame_ctl_i.frame_stop - frame_ctl_i.frame_start;
  end

  // Select the next record
  logic          advance;
  bx_item_kind_e kind;
  logic          timed_kind;
  logic          item_in_frame;
  logic          frame_open;
  logic          tag_due;
  logic          gate_due;
  logic          gate_discard;
  logic          emit_tag;
  logic          emit_gate;
  logic          take_item;
  logic          gate_unsettled;
  logic          gate_early;
  logic          open_item;
  logic          close_item;

  assign advance = !out_valid_o || out_ready_i;
  assign kind = staged.item.kind;
  assign timed_kind = (kind == ITEM_SINGLE) || (kind == ITEM_MARKER);
  assign item_in_frame = staged.elapsed < frame_length_q;
  assign frame_open = (frame_state_q == FRAME_OPEN);

  assign tag_due = frame_open && staged_valid && tag_settled_q && tag_in_frame_q &&
      ((kind == ITEM_CLOSE) || (timed_kind && item_in_frame && (staged.elapsed >= tag_elapsed_q)));
  assign gate_due = frame_open && staged_valid && gate_ready && gate_in_frame &&
      ((kind == ITEM_CLOSE) || (timed_kind && item_in_frame && (staged.elapsed >= gate_elapsed_q)));
  assign gate_discard = gate_ready && ((frame_state_q == FRAME_IDLE) || gate_before_start);

  // A gate edge goes ahead of a tag only when it is strictly earlier. Edges and items wait while the next tag is
  // still being compared after the open or a tag, because the tag can be due ahead of them.
  assign emit_gate = advance && gate_due && tag_settled_q && (!tag_due || (gate_elapsed_q < tag_elapsed_q));
  assign emit_tag = advance && tag_due && !emit_gate;
  // Hold the item while a new gate head is still being compared, so an edge never falls behind it.
  assign gate_unsettled = gate_head_valid && !gate_settled_q;
  // Hold the open item until the edges stamped before the start are discarded, so the open record and the items
  // behind it carry the gate levels after them. Such an edge that arrives once the frame is open, from a time base
  // still before the start, is discarded there.
  assign gate_early = gate_ready && gate_before_start;
  assign take_item = advance && staged_valid && tag_settled_q && !tag_due && !gate_due && !gate_unsettled &&
      !((kind == ITEM_OPEN) && gate_early);
  assign open_item = take_item && (kind == ITEM_OPEN);
  assign close_item = take_item && (kind == ITEM_CLOSE);

  assign staged_ready = take_item;
  assign gate_pop = emit_gate || gate_discard;

  // Frame state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_state_q <= FRAME_IDLE;
    end else if (open_item) begin
      frame_state_q <= FRAME_OPEN;
    end else if (close_item) begin
      frame_state_q <= FRAME_IDLE;
    end else if (arm_i && !frame_open) begin
      frame_state_q <= FRAME_ARMED;
    end
  end

  // Advance time tags
  // A frame can be nearly 2^48 long, so the step past its last tag can carry out of the elapsed time. The carry is
  // kept, so the wrapped value never reads as inside the frame.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_elapsed_q <= '0;
      tag_beyond_q <= 1'b0;
      tag_time_q <= '0;
      tag_index_q <= '0;
      tag_in_frame_q <= 1'b0;
      tag_settled_q <= 1'b0;
    end else begin
      tag_in_frame_q <= !tag_beyond_q && (tag_elapsed_q < frame_length_q);
      tag_settled_q  <= !open_item && !emit_tag;
      if (open_item) begin
        tag_elapsed_q <= TAG_PERIOD;
        tag_beyond_q <= 1'b0;
        tag_time_q <= frame_ctl_i.frame_start + TAG_PERIOD;
        tag_index_q <= 32'd1;
      end else if (emit_tag) begin
        {tag_beyond_q, tag_elapsed_q} <= {1'b0, tag_elapsed_q} + {1'b0, TAG_PERIOD};
        tag_time_q <= tag_time_q + TAG_PERIOD;
        tag_index_q <= tag_index_q + 32'd1;
      end
    end
  end

  // Track gate levels at the stream position
  logic [3:0] levels_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      levels_q <= '0;
    end else if (!gate_primed_q) begin
      levels_q <= gate_i;
    end else if (gate_pop) begin
      levels_q <= gate_head.levels;
    end
  end

  // Build records
  bx_event_record_t      event_record;
  bx_time_tag_record_t   tag_record;
  bx_gate_tag_record_t   gate_record;
  bx_gate_state_record_t dropped_record;
  bx_open_record_t       open_record;
  bx_close_record_t      close_record;
  bx_record_t            item_record;
  bx_record_class_e      item_class;

  always_comb begin
    event_record = '0;
    event_record.record_type = RECORD_EVENT;
    event_record.pair_class = staged.item.pair_class;
    event_record.tof_bin = staged.item.tof_bin;
    event_record.tof = staged.item.tof[11:0];
    event_record.energy_b = staged.item.energy_b;
    event_record.energy_a = staged.item.energy_a;
    event_record.crystal_b = staged.item.crystal_b;
    event_record.crystal_a = staged.item.crystal_a;
    event_record.event_time = staged.item.event_time;

    tag_record = '0;
    tag_record.record_type = RECORD_TIME_TAG;
    tag_record.tag_index = tag_index_q;
    tag_record.frame_number = frame_ctl_i.frame_number;
    tag_record.tag_time = tag_time_q;

    gate_record = '0;
    gate_record.record_type = RECORD_GATE_TAG;
    gate_record.changed = gate_head.changed;
    gate_record.levels = gate_head.levels;
    gate_record.stamp = gate_head.stamp;

    dropped_record = '0;
    dropped_record.record_type = RECORD_GATE_STATE;
    dropped_record.levels = gate_head.levels;
    dropped_record.state_time = gate_head.stamp;

    open_record = '0;
    open_record.record_type = RECORD_FRAME_OPEN;
    open_record.frame_stop = frame_ctl_i.frame_stop;
    open_record.frame_number = frame_ctl_i.frame_number;
    open_record.frame_start = frame_ctl_i.frame_start;

    // Loss fields are filled in at placement
    close_record = '0;
    close_record.record_type = RECORD_FRAME_CLOSE;
    close_record.frame_number = frame_ctl_i.frame_number;
    close_record.frame_stop = frame_ctl_i.frame_stop;

    unique case (kind)
      ITEM_OPEN: begin
        item_record = open_record;
        item_class  = RECORD_CLASS_OTHER;
      end
      ITEM_CLOSE: begin
        item_record = close_record;
        item_class  = RECORD_CLASS_CLOSE;
      end
      default: begin
        item_record = event_record;
        item_class = (staged.item.pair_class == CLASS_DELAYED) ? RECORD_CLASS_DELAYED :
            RECORD_CLASS_PROMPT;
      end
    endcase
  end

  // Output register
  logic                    out_valid_q;
  bx_record_t              out_record_q;
  bx_record_class_e        out_class_q;
  logic             [ 3:0] out_levels_q;
  logic                    out_gate_loss_q;
  logic             [31:0] out_lost_q;
  logic                    load_record;

  assign load_record = emit_tag || emit_gate || (take_item && (kind != ITEM_MARKER));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_gate_loss_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= load_record;
      out_gate_loss_q <= emit_gate && gate_head_dropped;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && load_record) begin
      out_lost_q <= (emit_gate && gate_head_dropped) ? report_count_q : '0;
      if (emit_gate) begin
        out_record_q <= gate_head_dropped ? dropped_record : gate_record;
        out_class_q  <= RECORD_CLASS_OTHER;
        out_levels_q <= gate_head.levels;
      end else if (emit_tag) begin
        out_record_q <= tag_record;
        out_class_q  <= RECORD_CLASS_OTHER;
        out_levels_q <= levels_q;
      end else begin
        out_record_q <= item_record;
        out_class_q  <= item_class;
        out_levels_q <= levels_q;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_record_o = out_record_q;
  assign out_class_o = out_class_q;
  assign out_levels_o = out_levels_q;
  assign out_gate_loss_o = out_gate_loss_q;
  assign out_lost_o = out_lost_q;

`ifndef SYNTHESIS
  OutputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_record_o
  ) && $stable(
      out_class_o
  ));
  OneSource :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(emit_tag && emit_gate) && !(take_item && (emit_tag || emit_gate)));
  GateCountRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gate_count <= GATE_COUNT_W'(GATE_DEPTH));
  EarlyEdgesInFifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_count_q <= gate_count);
  DropOnlyWhenFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gate_drop |-> gate_count == GATE_COUNT_W'(GATE_DEPTH) || dropped_valid);
  ReportCounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) report_valid_q == (report_count_q != '0));
  TailSettled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dropped_pop && !report_valid_q |-> !drop_q);
  OnlyReportEmitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_gate && gate_head_dropped |-> report_valid_q);
  ReportInsideFrame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm_i |-> !report_valid_q);
  GateLossCarriesCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_gate_loss_o |-> out_lost_o != '0);
  TagInsideFrame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_tag |-> tag_elapsed_q < frame_length_q);
  TagNotBeyond :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_tag |-> !tag_beyond_q);
  GateDiscardNotEmitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(gate_discard && gate_due));
  DiscardOutsideFrame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gate_discard && frame_open |-> !gate_in_frame);
  BeforeOrInFrame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(gate_before_start && gate_in_frame));

  // Cover points
  CoverGateEdge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gate_edge);
  CoverGateDrop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gate_drop);
  CoverDropWithRoom :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gate_drop && gate_push_ready);
  CoverDropOutsideFrame :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_q && !latest_lost);
  CoverReportAheadOfTail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit_gate && gate_head_dropped && tail_valid_q);
  CoverDroppedEdgesReported :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit_gate && gate_head_dropped);
  CoverOpenHeldForEarlyEdge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) staged_valid && (kind == ITEM_OPEN) && gate_early);
  CoverEarlyEdgeInOpenFrame :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gate_discard && frame_open);
  CoverEarlyPastHalfRange :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      gate_discard && gate_before_start && !gate_elapsed_q[TIME_W-1]);
  CoverEarlyEraBehind :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      gate_discard && gate_before_start && (gate_elapsed_q < frame_length_q));
  CoverTimeTag :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit_tag);
  CoverGateRecord :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit_gate);
`endif

endmodule
