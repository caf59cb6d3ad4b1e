// Frame gate at the merge root

module bx_frame_gate #(
    // CFG is kept for the common parameter list although no size here depends on it
    // verilator lint_off UNUSEDPARAM
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          in_valid_i,
    input  bx_pkg::bx_single_t            in_head_i,
    input  bx_pkg::bx_time_t              in_floor_i,
    input  logic                          in_floor_valid_i,
    // Tie low where no lane raises its floor
    input  logic                          in_floor_raised_i = 1'b0,
    // Tie low where every lane of the tree is known to be enabled
    input  logic                          in_infinite_i = 1'b0,
    output logic                          in_pop_o,
    output logic                          taken_o,
    output bx_pkg::bx_time_t              taken_time_o,
    // Registered time base sample and its era, read at the first take after reset or a reload
    input  bx_pkg::bx_time_t              timebase_i,
    input  bx_pkg::bx_era_t               timebase_era_i,
    input  logic                          era_reload_i,
    // Only the start with its era and the stop are used, and they are valid when the arm pulse is
    // verilator lint_off UNUSEDSIGNAL
    input  bx_pkg::bx_frame_ctl_t         frame_ctl_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          arm_i,
    input  logic                          counter_clear_i,
    output logic                          out_valid_o,
    input  logic                          out_ready_i,
    output bx_pkg::bx_single_item_t       out_item_o,
    output logic                          frame_open_o,
    output logic                          frame_close_event_o,
    output bx_pkg::bx_counter_t     [3:0] counters_o
);

  import bx_pkg::*;

  typedef enum logic [1:0] {
    GATE_IDLE,
    GATE_ARMED,
    GATE_OPEN,
    GATE_CLOSED
  } gate_state_e;

  localparam int unsigned COUNTER_BEFORE_START = 0;
  localparam int unsigned COUNTER_AFTER_STOP = 1;
  localparam int unsigned COUNTER_BETWEEN_FRAMES = 2;
  localparam int unsigned COUNTER_MERGED = 3;

  gate_state_e           state_q;
  gate_state_e           state_d;
  bx_time_t              start_q;
  bx_era_t               start_era_q;
  bx_time_t              stop_q;
  bx_time_t              length_q;
  logic                  previous_valid_q;

  // Stage holding one single or one floor with its elapsed time
  logic                  stage_valid_q;
  logic                  stage_single_q;
  logic                  stage_infinite_q;
  logic                  stage_raised_q;
  bx_time_t              stage_time_q;
  bx_single_t            stage_head_q;
  bx_time_t              stage_elapsed_q;
  logic                  stage_start_era_q;
  logic                  stage_before_q;
  logic                  stage_done;
  logic                  take_slot;
  logic                  take_single;
  logic                  take_floor;
  logic                  take_infinite;
  bx_time_t              take_time;
  logic     [TIME_W:0]   take_elapsed;
  logic     [TIME_W:0]   take_distance;
  logic                  take_era_up;
  logic                  take_era_down;
  bx_era_t               take_era;
  logic                  take_start_era;
  logic                  take_before;
  logic                  era_known_q;
  bx_era_t               last_era_q;
  bx_time_t              reference_time;
  bx_era_t               reference_era;
  bx_era_t               reference_offset;
  bx_era_t               offset_up;
  bx_era_t               offset_down;
  bx_era_t               offset_down_twice;
  bx_time_t              last_floor_q;
  logic                  last_floor_valid_q;
  logic                  last_floor_raised_q;
  bx_time_t              last_time_q;
  logic                  last_time_valid_q;

  logic                  in_frame;
  logic                  passed;
  logic                  emit;
  bx_single_item_t       emit_item;
  logic                  out_valid_q;
  bx_single_item_t       out_item_q;
  logic                  out_free;
  logic                  open_q;
  logic                  close_event_q;
  logic            [3:0] count_up;
  bx_counter_t     [3:0] counter_q;

  // Place the staged item against the frame on long times
  // An item outside the frame has passed it when it is an infinite floor, or when it does not precede the start and
  // an item was taken before it.
  assign in_frame = !stage_infinite_q && stage_start_era_q && (stage_elapsed_q < length_q);
  assign passed = stage_infinite_q || (previous_valid_q && !stage_before_q);
  assign out_free = !out_valid_q || out_ready_i;

  // Decide the staged item
  always_comb begin
    state_d = state_q;
    stage_done = 1'b1;
    emit = 1'b0;
    emit_item = '0;
    emit_item.single.timestamp = stage_time_q;
    count_up = '0;
    unique case (state_q)
      GATE_ARMED: begin
        // Keep a raised floor inside the frame as the previous item only, so that the frame opens on a real item
        if (in_frame ? !stage_raised_q : passed) begin
          // Open first, then decide the same item in the open frame
          emit = out_free;
          emit_item.kind = ITEM_OPEN;
          emit_item.single.timestamp = start_q;
          stage_done = 1'b0;
          if (out_free) begin
            state_d = GATE_OPEN;
          end
        end else begin
          count_up[COUNTER_BEFORE_START] = stage_single_q;
        end
      end
      GATE_OPEN: begin
        emit = out_free;
        stage_done = out_free;
        if (in_frame && stage_raised_q) begin
          // Send no marker for a raised floor
          emit = 1'b0;
          stage_done = 1'b1;
        end else if (in_frame) begin
          emit_item.kind = stage_single_q ? ITEM_SINGLE : ITEM_MARKER;
          if (stage_single_q) begin
            emit_item.single = stage_head_q;
          end
          count_up[COUNTER_MERGED] = stage_single_q && out_free;
        end else begin
          emit_item.kind = ITEM_CLOSE;
          emit_item.single.timestamp = stop_q;
          stage_done = 1'b0;
          if (out_free) begin
            state_d = GATE_CLOSED;
          end
        end
      end
      GATE_CLOSED: begin
        count_up[COUNTER_AFTER_STOP] = stage_single_q;
      end
      default: begin
        count_up[COUNTER_BETWEEN_FRAMES] = stage_single_q;
      end
    endcase
    if (!stage_valid_q) begin
      state_d = state_q;
      stage_done = 1'b1;
      emit = 1'b0;
      count_up = '0;
    end
  end

  // Take the next single, or the floor when it moved and no single waits
  assign take_slot = (!stage_valid_q || stage_done) && !arm_i;
  assign take_single = take_slot && in_valid_i;
  assign take_floor = take_slot && !in_valid_i && in_floor_valid_i &&
      (!last_floor_valid_q || (in_floor_i != last_floor_q) || (last_floor_raised_q && !in_floor_raised_i));
  assign take_infinite = take_slot && !in_valid_i && in_infinite_i &&
      (state_q inside {GATE_ARMED, GATE_OPEN});
  assign take_time = in_valid_i ? in_head_i.timestamp : in_floor_i;
  assign in_pop_o = take_single;
  assign taken_o = take_single || take_floor;
  assign taken_time_o = take_time;

  // Give the taken time its era
  // Each item lies less than 2^47 LSB from the one taken before, so its era follows from that item's. The first
  // item after reset or a reload takes the era that puts it within 2^47 LSB of the time base instead.
  assign reference_time = era_known_q ? last_time_q : timebase_i;
  assign reference_era = era_known_q ? last_era_q : timebase_era_i;
  assign take_distance = {1'b0, take_time} - {1'b0, reference_time};
  assign take_era_up = !take_distance[TIME_W-1] && take_distance[TIME_W];
  assign take_era_down = take_distance[TIME_W-1] && !take_distance[TIME_W];

  // Compare the era with the start's from precomputed offsets
  // The selects come from the 48-bit subtractions late in the cycle, so the 16-bit sums are formed from registers
  // beforehand and only chosen here. The offset is the era less the start era less the borrow of the elapsed time.
  assign take_elapsed = {1'b0, take_time} - {1'b0, start_q};
  assign reference_offset = reference_era - start_era_q;
  assign offset_up = reference_offset + ERA_W'(1);
  assign offset_down = reference_offset - ERA_W'(1);
  assign offset_down_twice = reference_offset - ERA_W'(2);

  always_comb begin
    take_era = reference_era;
    if (take_era_up) begin
      take_era = reference_era + ERA_W'(1);
    end else if (take_era_down) begin
      take_era = reference_era - ERA_W'(1);
    end
    unique case ({take_era_up, take_era_down, take_elapsed[TIME_W]})
      3'b100: begin
        take_start_era = (offset_up == '0);
        take_before = offset_up[ERA_W-1];
      end
      3'b011: begin
        take_start_era = (offset_down_twice == '0);
        take_before = offset_down_twice[ERA_W-1];
      end
      3'b010, 3'b001: begin
        take_start_era = (offset_down == '0);
        take_before = offset_down[ERA_W-1];
      end
      default: begin
        take_start_era = (reference_offset == '0);
        take_before = reference_offset[ERA_W-1];
      end
    endcase
  end

  // Gate control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= GATE_IDLE;
      start_q <= '0;
      start_era_q <= '0;
      stop_q <= '0;
      length_q <= '0;
      previous_valid_q <= 1'b0;
      stage_valid_q <= 1'b0;
      stage_single_q <= 1'b0;
      stage_infinite_q <= 1'b0;
      stage_raised_q <= 1'b0;
      last_floor_q <= '0;
      last_floor_valid_q <= 1'b0;
      last_floor_raised_q <= 1'b0;
      last_time_q <= '0;
      last_time_valid_q <= 1'b0;
      last_era_q <= '0;
      era_known_q <= 1'b0;
      out_valid_q <= 1'b0;
      open_q <= 1'b0;
      close_event_q <= 1'b0;
    end else begin
      // Latch the frame on an accepted arm
      if (arm_i && (state_q inside {GATE_IDLE, GATE_CLOSED})) begin
        state_q <= GATE_ARMED;
        start_q <= frame_ctl_i.frame_start;
        start_era_q <= frame_ctl_i.start_era;
        stop_q <= frame_ctl_i.frame_stop;
        length_q <= frame_ctl_i.frame_stop - frame_ctl_i.frame_start;
        previous_valid_q <= last_time_valid_q;
      end else begin
        state_q <= state_d;
        if (stage_valid_q && stage_done && (state_q == GATE_ARMED)) begin
          previous_valid_q <= 1'b1;
        end
      end

      // Stage
      if (take_single || take_floor || take_infinite) begin
        stage_valid_q <= 1'b1;
        stage_single_q <= take_single;
        stage_infinite_q <= take_infinite;
        stage_raised_q <= take_floor && in_floor_raised_i;
      end else if (stage_done) begin
        stage_valid_q <= 1'b0;
      end
      if (take_floor) begin
        last_floor_q <= in_floor_i;
        last_floor_valid_q <= 1'b1;
        last_floor_raised_q <= in_floor_raised_i;
      end
      if (take_single || take_floor) begin
        last_time_q <= take_time;
        last_time_valid_q <= 1'b1;
        last_era_q <= take_era;
      end

      // Reload the era from the time base after a cycle with no lane enabled
      // The time can move any distance before the next enable, as for the lane limit.
      era_known_q <= !era_reload_i && (era_known_q || take_single || take_floor);

      // Output register and frame status
      if (emit) begin
        out_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
      close_event_q <= out_valid_q && out_ready_i && (out_item_q.kind == ITEM_CLOSE);
      if (out_valid_q && out_ready_i && (out_item_q.kind == ITEM_OPEN)) begin
        open_q <= 1'b1;
      end else if (out_valid_q && out_ready_i && (out_item_q.kind == ITEM_CLOSE)) begin
        open_q <= 1'b0;
      end
    end
  end

  // Stage and output data
  always_ff @(posedge clk_i) begin
    if (take_single || take_floor) begin
      stage_time_q <= take_time;
      stage_head_q <= in_head_i;
      stage_elapsed_q <= take_elapsed[TIME_W-1:0];
      stage_start_era_q <= take_start_era;
      stage_before_q <= take_before;
    end
    if (emit) begin
      out_item_q <= emit_item;
    end
  end

  // Counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int unsigned i = 0; i < 4; i++) begin
        if (counter_clear_i) begin
          counter_q[i] <= '0;
        end else if (count_up[i]) begin
          counter_q[i] <= counter_q[i] + 1'b1;
        end
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_item_o = out_item_q;
  assign frame_open_o = open_q;
  assign frame_close_event_o = close_event_q;
  assign counters_o = counter_q;

`ifndef SYNTHESIS
  OutputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_item_o
  ));
  ArmBetweenFrames :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arm_i |-> state_q inside {GATE_IDLE, GATE_CLOSED});
  NothingBetweenFrames :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit |-> state_q inside {GATE_ARMED, GATE_OPEN});
  OpenBeforeClose :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit && (emit_item.kind == ITEM_CLOSE) |-> state_q == GATE_OPEN);

  // Conservation of staged singles
  SingleLeavesOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q && stage_single_q && stage_done |-> $onehot(
      {
        emit && (emit_item.kind == ITEM_SINGLE),
        count_up[COUNTER_BETWEEN_FRAMES:COUNTER_BEFORE_START]
      }
  ));
  NothingLeavesUnstaged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(stage_valid_q && stage_single_q && stage_done) |->
      !(emit && (emit_item.kind == ITEM_SINGLE)) && (count_up[COUNTER_BETWEEN_FRAMES:COUNTER_BEFORE_START] == '0));
  MergedCounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_up[COUNTER_MERGED] == (emit && (emit_item.kind == ITEM_SINGLE)));
  EmitIntoFreeOutput :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit |-> out_free);
  InfiniteWithoutFloor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_infinite_i |-> !in_floor_valid_i);

  // Cover points
  CoverFrameOpen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit && (emit_item.kind == ITEM_OPEN));
  CoverFrameClose :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit && (emit_item.kind == ITEM_CLOSE));
  CoverOpenPastStop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == GATE_ARMED) && stage_valid_q && !stage_infinite_q && passed && !in_frame);
  CoverSingleAnEraBeforeStart :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      count_up[COUNTER_BEFORE_START] && !stage_start_era_q && (stage_elapsed_q < length_q));
  CoverEraFromTimebase :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (take_single || take_floor) && !era_known_q);
  CoverSingleBeforeStart :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_up[COUNTER_BEFORE_START]);
  CoverSingleAfterStop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_up[COUNTER_AFTER_STOP]);
  CoverFrameWithoutLanes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit && (emit_item.kind == ITEM_CLOSE) && stage_infinite_q);
  CoverRaisedFloorInFrame :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q && stage_raised_q && in_frame && (state_q inside {GATE_ARMED, GATE_OPEN}));
  CoverSingleBetweenFrames :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_up[COUNTER_BETWEEN_FRAMES]);
`endif

endmodule
