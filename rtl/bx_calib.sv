// Per-crystal calibration

module bx_calib
  import bx_pkg::*;
#(
    parameter bx_cfg_t CFG = BX_CFG_DEFAULT,
    parameter int unsigned LINK_INDEX = 0
) (
    input logic clk_i,
    // The output slice gates its ready with the reset, so the reset also reaches flop inputs that
    // are held in reset whenever it is low
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic            in_valid_i,
    output logic            in_ready_o,
    input  bx_single_item_t in_item_i,
    input  bx_era_t         in_era_i,

    output logic            out_valid_o,
    input  logic            out_ready_i,
    output bx_single_item_t out_item_o,
    output bx_era_t         out_era_o,

    input  logic          table_valid_i,
    output logic          table_ready_o,
    input  bx_table_req_t table_req_i,
    output logic          table_rsp_valid_o,
    output bx_table_rsp_t table_rsp_o,

    input logic            swap_arm_i,
    input bx_time_t        swap_time_i,
    input bx_era_t         swap_era_i,
    input bx_time_t        lane_floor_i,
    input bx_era_t         lane_floor_era_i,
    input bx_time_t        timebase_i,
    input logic     [19:0] watchdog_limit_i,

    output logic                             swap_pending_o,
    output bx_counter_t [CALIB_COUNTERS-1:0] counters_o
);

  localparam int unsigned LOCAL_W = local_crystal_bits(CFG);
  localparam int unsigned TABLE_DEPTH = 2 * CFG.crystals_per_link;
  localparam int unsigned TABLE_ADDRESS_W = LOCAL_W + 1;
  localparam int unsigned LIMIT_W = 20;
  localparam int unsigned PRODUCT_W = ENERGY_W + 12;
  localparam int unsigned SCALED_W = PRODUCT_W - GAIN_FRACTION_BITS;
  localparam int unsigned SUM_W = SCALED_W + 2;
  localparam int unsigned ENERGY_REJECTS = 0;
  localparam int unsigned CALIB_LATE = 1;
  localparam logic signed [SUM_W-1:0] ENERGY_MAX = SUM_W'((1 << ENERGY_W) - 1);

  // Tell whether a long time no longer precedes a reference
  // Split the 64-bit compare into a 48-bit compare and the sign of the era difference, because the floor compare lies
  // on the path to the table macros. One 15-bit compare of the eras gives that sign with and without the borrow of
  // the 48 bits.
  function automatic logic long_reached(bx_time_t time_value, bx_era_t era, bx_time_t reference,
                                        bx_era_t reference_era);
    logic era_sign;
    logic era_lower;
    logic era_within;
    era_sign   = reference_era[ERA_W-1] ^ era[ERA_W-1];
    era_lower  = reference_era[ERA_W-2:0] < era[ERA_W-2:0];
    era_within = reference_era[ERA_W-2:0] <= era[ERA_W-2:0];
    if (reference < time_value) begin
      return era_sign ^ era_within;
    end
    return (era_sign ^ era_lower) || ({era, time_value} == {reference_era, reference});
  endfunction

  // Settings and time base
  bx_time_t             timebase_q;
  bx_era_t              timebase_era;
  bx_era_t              timebase_era_q;
  logic     [LIMIT_W:0] double_limit_q;

  bx_time_era u_timebase_era (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .timebase_i(timebase_i),
      .era_o     (timebase_era)
  );

  always_ff @(posedge clk_i) begin
    timebase_q <= timebase_i;
    double_limit_q <= {watchdog_limit_i, 1'b0};
  end

  // Bank swap state
  bx_time_t swap_time_q;
  bx_era_t  swap_era_q;
  logic     active_bank_q;
  logic     pending_q;
  logic     late_check_q;
  bx_time_t elapsed_q;
  logic     elapsed_borrow_q;
  bx_era_t  elapsed_era_q;
  logic     elapsed_valid_q;
  bx_era_t  elapsed_era;
  logic     floor_reached;
  logic     swap_complete;
  logic     late_expired;

  // Compare the floor as it arrives, because a single in stage 1 must see a swap that completes in its own cycle
  assign floor_reached = long_reached(lane_floor_i, lane_floor_era_i, swap_time_q, swap_era_q);
  assign swap_complete = pending_q && floor_reached;

  // End the late check once the time base is twice the limit past S
  // The time base decides, not the floor, because a lane floor ahead of the time base can complete the swap before S.
  assign elapsed_era = elapsed_era_q - ERA_W'(elapsed_borrow_q);
  assign late_expired = elapsed_valid_q && !elapsed_era[ERA_W-1] &&
      ((elapsed_era != '0) || (elapsed_q[TIME_W-1:LIMIT_W+1] != '0) || (elapsed_q[LIMIT_W:0] >= double_limit_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timebase_era_q <= '0;
      swap_time_q <= '0;
      swap_era_q <= '0;
      active_bank_q <= 1'b0;
      pending_q <= 1'b0;
      late_check_q <= 1'b0;
      elapsed_q <= '0;
      elapsed_borrow_q <= 1'b0;
      elapsed_era_q <= '0;
      elapsed_valid_q <= 1'b0;
    end else begin
      // Register the era beside the time base
      // The reset gives the sample of the last reset cycle era 0, as the era counter does.
      timebase_era_q <= timebase_era;

      // Take the time base from S in two parts, borrow kept apart from the era
      {elapsed_borrow_q, elapsed_q} <= {1'b0, timebase_q} - {1'b0, swap_time_q};
      elapsed_era_q <= timebase_era_q - swap_era_q;
      elapsed_valid_q <= !swap_arm_i;

      // Take S with the era of the frame start
      if (swap_arm_i) begin
        swap_time_q <= swap_time_i;
        swap_era_q <= swap_era_i;
        pending_q <= 1'b1;
        late_check_q <= 1'b1;
      end else begin
        if (swap_complete) begin
          pending_q <= 1'b0;
          active_bank_q <= !active_bank_q;
        end
        // The check can expire before the swap completes, because with a horizon above twice the limit the
        // floor reaches S after the expiry. It then stays off.
        if (late_expired) begin
          late_check_q <= 1'b0;
        end
      end
    end
  end

  assign swap_pending_o = pending_q;

  // Output slot
  typedef struct packed {
    bx_era_t         era;
    bx_single_item_t item;
  } slot_t;

  logic                                  push_valid;
  logic                                  advance;
  bx_single_item_t                       push_item;
  slot_t                                 slot_in;
  slot_t                                 slot_out;

  // Stage 1: bank choice and table read
  logic                                  stage1_valid_q;
  bx_single_item_t                       stage1_q;
  bx_era_t                               stage1_era_q;
  logic                                  stage1_single;
  logic                                  before_swap;
  logic                                  late;
  logic                                  bank;
  logic                                  single_step;
  logic                                  single_read;
  logic                                  late_drop;
  logic                                  host_grant;
  logic                                  ram_request;
  logic            [TABLE_ADDRESS_W-1:0] ram_address;
  logic            [               63:0] ram_rdata;

  assign advance = in_ready_o;
  assign stage1_single = (stage1_q.kind == ITEM_SINGLE);
  assign before_swap = !long_reached(
      stage1_q.single.timestamp, stage1_era_q, swap_time_q, swap_era_q
  );
  assign late = late_check_q && before_swap && (!pending_q || floor_reached);
  assign bank = active_bank_q ^ (pending_q && (floor_reached || !before_swap));
  assign single_step = advance && stage1_valid_q && stage1_single;
  assign single_read = single_step && !late;
  assign late_drop = single_step && late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
    end else if (advance) begin
      stage1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && in_valid_i) begin
      stage1_q <= in_item_i;
      stage1_era_q <= in_era_i;
    end
  end

  // Host requests take the cycles in which no single steps
  // A late single reads the RAM as well and its data is dropped. This keeps the floor compare off table_ready_o.
  assign table_ready_o = rst_ni && !single_step;
  assign host_grant = table_valid_i && table_ready_o;
  assign ram_request = single_step || host_grant;

  always_comb begin
    if (single_step) begin
      ram_address = {bank, stage1_q.single.crystal[LOCAL_W-1:0]};
    end else begin
      ram_address = {!active_bank_q, table_req_i.address[LOCAL_W-1:0]};
    end
  end

  bx_ram_sp #(
      .WIDTH(64),
      .DEPTH(TABLE_DEPTH)
  ) u_table (
      .clk_i    (clk_i),
      .req_i    (ram_request),
      .write_i  (host_grant && table_req_i.write),
      .address_i(ram_address),
      .wdata_i  (table_req_i.data),
      .rdata_o  (ram_rdata)
  );

  // Host response two cycles after the request
  logic        host_read_q;
  logic        host_write_q;
  logic        response_valid_q;
  logic [63:0] response_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_read_q <= 1'b0;
      host_write_q <= 1'b0;
      response_valid_q <= 1'b0;
    end else begin
      host_read_q <= host_grant && !table_req_i.write;
      host_write_q <= host_grant && table_req_i.write;
      response_valid_q <= host_read_q || host_write_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (host_read_q || host_write_q) begin
      response_data_q <= host_read_q ? ram_rdata : '0;
    end
  end

  assign table_rsp_valid_o = response_valid_q;
  assign table_rsp_o = '{data: response_data_q};

  // Stage 2: scale energy and offset time
  logic                           stage2_valid_q;
  bx_single_item_t                stage2_q;
  logic                           stage2_held_q;
  logic            [        63:0] stage2_entry_q;
  // The reserved entry bits are written zero and never used
  /* verilator lint_off UNUSEDSIGNAL */
  bx_calib_entry_t                entry;
  /* verilator lint_on UNUSEDSIGNAL */
  bx_era_t                        stage2_era_q;
  logic            [SCALED_W-1:0] scaled;
  bx_time_t                       time_calibrated;
  logic                           time_carry;
  bx_era_t                        era_calibrated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= 1'b0;
      stage2_held_q  <= 1'b0;
    end else if (advance) begin
      stage2_valid_q <= stage1_valid_q && !late_drop;
      stage2_held_q  <= 1'b0;
    end else if (stage2_valid_q) begin
      stage2_held_q <= 1'b1;
    end
  end

  // Keep the read data of a stalled single, because a host request may reuse the RAM
  always_ff @(posedge clk_i) begin
    if (advance && stage1_valid_q) begin
      stage2_q <= stage1_q;
      stage2_era_q <= stage1_era_q;
    end
    if (!advance && stage2_valid_q && !stage2_held_q) begin
      stage2_entry_q <= ram_rdata;
    end
  end

  assign entry = bx_calib_entry_t'(stage2_held_q ? stage2_entry_q : ram_rdata);
  assign scaled = SCALED_W'((PRODUCT_W'(stage2_q.single.energy) * PRODUCT_W'(entry.energy_gain)) >>
                            GAIN_FRACTION_BITS);
  assign {time_carry, time_calibrated} = {1'b0, stage2_q.single.timestamp} +
                                         {1'b0, TIME_W'(signed'(entry.time_offset))};

  // Step the era when the offset takes the time across a wrap
  // The carry of the sign-extended add reads one for a negative offset that stays in the era.
  always_comb begin
    era_calibrated = stage2_era_q;
    if (time_carry && !entry.time_offset[10]) begin
      era_calibrated = stage2_era_q + ERA_W'(1);
    end else if (!time_carry && entry.time_offset[10]) begin
      era_calibrated = stage2_era_q - ERA_W'(1);
    end
  end

  // Stage 3: energy sum, clamp and window
  logic                           stage3_valid_q;
  bx_single_item_t                stage3_q;
  bx_era_t                        stage3_era_q;
  logic            [SCALED_W-1:0] stage3_scaled_q;
  logic signed     [        10:0] stage3_offset_q;
  bx_energy_t                     stage3_low_q;
  bx_energy_t                     stage3_high_q;
  logic signed     [   SUM_W-1:0] energy_sum;
  bx_energy_t                     energy_clamped;
  logic                           stage3_single;
  logic                           kept;
  logic                           energy_reject;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage3_valid_q <= 1'b0;
    end else if (advance) begin
      stage3_valid_q <= stage2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && stage2_valid_q) begin
      stage3_q <= stage2_q;
      stage3_era_q <= stage2_era_q;
      if (stage2_q.kind == ITEM_SINGLE) begin
        stage3_q.single.timestamp <= time_calibrated;
        stage3_era_q <= era_calibrated;
      end
      stage3_scaled_q <= scaled;
      stage3_offset_q <= entry.energy_offset;
      stage3_low_q <= entry.window_low;
      stage3_high_q <= entry.window_high;
    end
  end

  assign energy_sum = signed'({2'b00, stage3_scaled_q}) + SUM_W'(stage3_offset_q);

  always_comb begin
    if (energy_sum < 0) begin
      energy_clamped = '0;
    end else if (energy_sum > ENERGY_MAX) begin
      energy_clamped = '1;
    end else begin
      energy_clamped = energy_sum[ENERGY_W-1:0];
    end
  end

  assign stage3_single = (stage3_q.kind == ITEM_SINGLE);
  assign kept = (energy_clamped >= stage3_low_q) && (energy_clamped <= stage3_high_q);
  assign energy_reject = advance && stage3_valid_q && stage3_single && !kept;
  assign push_valid = stage3_valid_q && (!stage3_single || kept);

  always_comb begin
    push_item = stage3_q;
    if (stage3_single) begin
      push_item.single.energy = energy_clamped;
    end
  end

  assign slot_in = '{era: stage3_era_q, item: push_item};

  bx_reg_slice #(
      .item_t(slot_t)
  ) u_output_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_valid),
      .in_ready_o (in_ready_o),
      .in_item_i  (slot_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_item_o (slot_out)
  );

  assign out_item_o = slot_out.item;
  assign out_era_o  = slot_out.era;

  // Counters
  logic                             reject_q;
  logic                             late_q;
  bx_counter_t [CALIB_COUNTERS-1:0] counters_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_q <= 1'b0;
      late_q <= 1'b0;
      counters_q <= '0;
    end else begin
      reject_q <= energy_reject;
      late_q <= late_drop;
      counters_q[ENERGY_REJECTS] <= counters_q[ENERGY_REJECTS] + COUNTER_W'(reject_q);
      counters_q[CALIB_LATE] <= counters_q[CALIB_LATE] + COUNTER_W'(late_q);
    end
  end

  assign counters_o = counters_q;

`ifndef SYNTHESIS
  OwnLinkOnly :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_ready_o && (in_item_i.kind == ITEM_SINGLE) |->
      in_item_i.single.link == LINK_W'(LINK_INDEX));
  OneResponsePerRequest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_grant |-> ##2 table_rsp_valid_o);
  SingleOwnsRam :
  assert property (@(posedge clk_i) disable iff (!rst_ni) single_step |-> !host_grant);
  PendingHeldUntilComplete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_q && !swap_complete |=> pending_q);
  SwapCompletesWithFloor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q && !swap_arm_i && !long_before(
      {lane_floor_era_i, lane_floor_i}, {swap_era_q, swap_time_q}
  ) |=> !pending_q);
  FloorReachedTakesNewBank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) single_read && pending_q && !long_before(
      {lane_floor_era_i, lane_floor_i}, {swap_era_q, swap_time_q}
  ) |-> ram_address[LOCAL_W] != active_bank_q);
  PendingBankByLongTime :
  assert property (@(posedge clk_i) disable iff (!rst_ni) single_read && pending_q && !floor_reached |->
      ram_address[LOCAL_W] == (active_bank_q ^ !long_before(
      {stage1_era_q, stage1_q.single.timestamp}, {swap_era_q, swap_time_q}
  )));

  // Cover points
  CoverSwapWithSinglesInFlight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) single_read && pending_q && !before_swap);
  CoverSwapComplete :
  cover property (@(posedge clk_i) disable iff (!rst_ni) swap_complete && stage1_valid_q);
  CoverSwapCompleteOtherEra :
  cover property (@(posedge clk_i) disable iff (!rst_ni) swap_complete && (lane_floor_era_i != swap_era_q));
  CoverCalibratedEraStep :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      advance && stage2_valid_q && (stage2_q.kind == ITEM_SINGLE) && (era_calibrated != stage2_era_q));
  CoverLateDrop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_drop);
  CoverLateCheckExpiry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_check_q && !pending_q && late_expired && !swap_arm_i);
  CoverLateAtCompletion :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_drop && pending_q);
  CoverEnergyReject :
  cover property (@(posedge clk_i) disable iff (!rst_ni) energy_reject);
  CoverHostBehindSingles :
  cover property (@(posedge clk_i) disable iff (!rst_ni) table_valid_i && single_read);
  CoverResetMidTraffic :
  cover property (@(posedge clk_i) rst_ni && in_valid_i ##1 !rst_ni);
`endif

endmodule
