// Lane reorder buffer

module bx_reorder #(
    // CFG is kept for the common parameter list although no size here depends on it
    // verilator lint_off UNUSEDPARAM
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   in_valid_i,
    output logic                                                   in_ready_o,
    input  bx_pkg::bx_single_item_t                                in_item_i,
    input  bx_pkg::bx_era_t                                        in_era_i,
    output logic                                                   out_valid_o,
    input  logic                                                   out_ready_i,
    output bx_pkg::bx_single_item_t                                out_item_o,
    output bx_pkg::bx_era_t                                        out_era_o,
    input  logic                                                   enable_i,
    input  bx_pkg::bx_time_t                                       timebase_i,
    input  logic                    [                        19:0] horizon_i,
    output bx_pkg::bx_time_t                                       lane_floor_o,
    output bx_pkg::bx_era_t                                        lane_floor_era_o,
    output bx_pkg::bx_counter_t     [bx_pkg::REORDER_COUNTERS-1:0] counters_o
);

  import bx_pkg::*;

  localparam int unsigned DEPTH = 32;
  localparam int unsigned COUNTER_LATE = 0;
  localparam int unsigned COUNTER_OVERFLOW = 1;
  localparam int unsigned COUNTER_RELEASED = 2;
  localparam bx_time_t FLOOR_AHEAD = {1'b0, {(TIME_W - 1) {1'b1}}};
  localparam bx_era_t ERA_AHEAD = {1'b0, {(ERA_W - 1) {1'b1}}};
  localparam bx_time_t STEP = bx_time_t'(1) << (TIME_W - 2);
  localparam logic [TIME_W:0] LAG_LIMIT = (TIME_W + 1)'(3) << (TIME_W - 2);

  // Modular order with the equality test beside the subtract
  function automatic logic precedes(bx_time_t a, bx_time_t b);
    bx_time_t diff;
    diff = b - a;
    return !diff[TIME_W-1] && (a != b);
  endfunction

  // Order of a held time a against a later time b that it never leads by HORIZON or more
  function automatic logic behind(bx_time_t a, bx_time_t b);
    bx_time_t diff;
    diff = b - a;
    return (diff != '0) && !(&diff[TIME_W-1:20]);
  endfunction

  // Order of an arriving single a against a held time b, which lies less than 2^45 LSB after it and less than
  // 3 * 2^46 LSB before it
  function automatic logic below(bx_time_t a, bx_time_t b);
    bx_time_t diff;
    diff = b - a;
    return (diff != '0) && (diff[TIME_W-1:TIME_W-3] == '0);
  endfunction

  // Lane enable and time loading
  logic                                   enabled_q;
  logic                                   first_cycle_q;
  bx_time_t                               reset_time_q;
  logic                                   load;
  bx_time_t                               load_time;
  bx_era_t                                timebase_era;
  bx_era_t                                load_era;
  bx_era_t                                load_floor_era;

  // Input stage
  logic                                   stage_valid_q;
  bx_single_item_t                        stage_item_q;
  bx_era_t                                stage_era_q;
  bx_time_t                               stage_time;
  bx_time_t                               stage_span;
  logic                                   stage_wraps;
  bx_era_t                                stage_eras;
  bx_era_t                                stage_eras_less;
  logic                                   stage_near;
  logic                                   stage_back;
  logic                                   stage_above;
  logic                                   stage_single;
  logic                                   stage_beat;
  logic                                   stage_active;
  logic                                   stage_leads;
  logic                                   stage_due;
  logic                                   lag_full;
  logic                                   stage_blocked;
  logic                                   stage_advance;
  logic                                   late;
  logic                                   insert;

  // Sorted buffer, oldest at index 0
  bx_single_t      [           DEPTH-1:0] entry_q;
  logic            [           DEPTH-1:0] used_q;
  logic            [             DEPTH:0] ahead;
  logic            [           DEPTH-1:0] prior;
  bx_single_t      [           DEPTH-1:0] shift_up;
  bx_single_t      [           DEPTH-1:0] shift_down;
  logic                                   full;
  logic                                   release_due;
  logic                                   release_close;
  logic                                   pop;
  bx_single_t                             popped;

  // Lane time state
  bx_time_t                               newest_q;
  bx_era_t                                newest_era_q;
  bx_era_t                                newest_era_before;
  bx_time_t                               threshold_q;
  logic                                   newer;
  logic                                   below_threshold;
  logic                                   transit_single;
  bx_time_t                               floor_q;
  bx_era_t                                floor_era_q;
  logic                                   popped_above;
  bx_era_t                                popped_era;
  logic                                   floor_next_above;
  bx_time_t                               lag_base;
  bx_time_t                               newest_lag;
  logic                                   catch_up;
  logic        [                  TIME_W:0] lag_next;
  logic                                   floor_behind;
  logic                                   floor_far;
  logic                                   floor_sent;
  bx_time_t                               floor_next;
  bx_time_t                               sent_q;
  logic                                   sent_valid_q;
  logic                                   transit_next;
  logic                                   floor_advance;
  logic                                   send_marker;

  // Output register
  logic                                   out_valid_q;
  bx_single_item_t                        out_item_q;
  bx_era_t                                out_era_q;
  logic                                   out_free;

  bx_counter_t     [REORDER_COUNTERS-1:0] counter_q;

  // Count the eras of the time base
  bx_time_era u_era (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .timebase_i(timebase_i),
      .era_o(timebase_era)
  );

  // Load newest from the time base of the last reset cycle or on an enable edge
  // The last reset cycle is the start of era 0. A floor loaded below a wrap of the time base takes the era before.
  assign load = enable_i && !enabled_q;
  assign load_time = first_cycle_q ? reset_time_q : timebase_i;
  assign load_era = first_cycle_q ? '0 : timebase_era;
  assign load_floor_era = (load_time < bx_time_t'(horizon_i)) ? load_era - ERA_W'(1) : load_era;

  always_ff @(posedge clk_i) begin
    reset_time_q <= timebase_i;
  end

  // Decode the input stage
  assign stage_time = stage_item_q.single.timestamp;
  assign stage_single = (stage_item_q.kind == ITEM_SINGLE);
  assign stage_beat = (stage_item_q.kind == ITEM_MARKER);
  assign stage_active = stage_valid_q && enabled_q;
  assign full = used_q[DEPTH-1];
  assign out_free = !out_valid_q || out_ready_i;

  // Distances of the last item sent behind T and its threshold
  // The floor stays less than 2^46 + 2^20 LSB past the last item sent and every held time lies between the floor and T. The
  // lag hold below keeps T and every item taken less than 3 * 2^46 LSB past the last item sent, so these distances,
  // and the orders that behind() and below() take, are exact however long the output is held. Until the first marker
  // after a load is sent, the lag is measured from the floor, which that marker carries.
  assign lag_base = sent_valid_q ? sent_q : floor_q;
  assign newest_lag = newest_q - lag_base;
  assign floor_behind = behind(floor_q, threshold_q);

  // Step the floor while T lies 2^46 + 2^20 LSB or more past the last item sent
  // The threshold then lies more than 2^46 LSB past that item for any HORIZON. sent_q is ignored in the cycle after a
  // load, when it still holds the time before the load, because leaving it off the load keeps the time base path
  // short. The floor equals the threshold in that cycle.
  assign floor_far = sent_valid_q &&
      (newest_lag[TIME_W-1] || (newest_lag[TIME_W-2] && (newest_lag[TIME_W-3:20] != '0)));

  // Place the arriving item against T by long time
  // The era and 48-bit differences are taken apart to keep the compare short, and the borrow of the 48-bit one takes
  // one off the era difference. An item whose era difference is not zero then lies 2^48 LSB or more from T.
  assign {stage_wraps, stage_span} = {1'b0, stage_time} - {1'b0, newest_q};
  assign stage_eras = stage_era_q - newest_era_q;
  assign stage_eras_less = stage_eras - ERA_W'(1);
  assign stage_near = stage_wraps ? (stage_eras == ERA_W'(1)) : (stage_eras == '0);
  assign stage_back = stage_wraps ? stage_eras_less[ERA_W-1] : stage_eras[ERA_W-1];
  assign stage_leads = stage_near ? (stage_span != '0) : !stage_back;
  assign stage_above = !stage_wraps && (stage_span != '0);
  assign stage_due = below(stage_time, threshold_q);

  // Hold an item that would move T 3 * 2^46 LSB or more past the last item sent
  assign lag_next = {1'b0, newest_lag} + {1'b0, stage_span};
  assign lag_full = stage_leads && (stage_single || stage_beat) && (!stage_near || (lag_next >= LAG_LIMIT));

  // Step T 2^46 LSB toward a held item while T lies less than 2^47 LSB past the last item sent
  // T stays before the item, which lies at least 3 * 2^46 LSB past that item, and the floor steps move the last item
  // sent on behind it, so the lane takes the item after about one step per 2^46 LSB of distance.
  assign catch_up = stage_active && lag_full && !newest_lag[TIME_W-1];

  // Judge a single against T - HORIZON as well as the floor, because the floor reaches a new threshold two cycles
  // after the item that moved T. A held single at or before it, or one on offer, still holds the floor below it.
  assign transit_single = out_valid_q && (out_item_q.kind == ITEM_SINGLE);
  assign below_threshold = stage_due && !ahead[0] && !transit_single;
  assign late = stage_single && (below(stage_time, floor_q) || below_threshold);

  // Hold a single that meets a full buffer while the output is busy or the floor is catching up
  assign stage_blocked = stage_active && ((stage_single && full && (!out_free || floor_far)) || lag_full);
  assign stage_advance = !stage_blocked;
  assign insert = stage_active && stage_single && !late && stage_advance;
  assign in_ready_o = !stage_blocked;

  // Compare every entry with the incoming single
  always_comb begin
    ahead = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      ahead[i] = used_q[i] && !below(stage_time, entry_q[i].timestamp);
    end
  end

  // Neighbours for the shift
  assign prior = {ahead[DEPTH-2:0], 1'b1};
  assign shift_up = {entry_q[DEPTH-2:0], stage_item_q.single};
  assign shift_down = {entry_q[DEPTH-1], entry_q[DEPTH-1:1]};

  // Newest time after this cycle's item
  // The late check is left out of the select to keep it off the threshold path. A late single never leads the
  // newest time, because the floor never does.
  assign newer = stage_active && stage_advance && (stage_beat || stage_single) && stage_leads;

  // Release the oldest, or the incoming single when it is older still
  // While the floor steps, release only a single less than 2^46 LSB past
  // that item, because the merge reads a step of 2^47 LSB or more between two items of a lane as a step back.
  assign release_due = used_q[0] && behind(entry_q[0].timestamp, threshold_q);
  assign release_close = (bx_time_t'(entry_q[0].timestamp - sent_q) >> (TIME_W - 2)) == '0;
  assign pop = enabled_q && out_free && ((release_due && (!floor_far || release_close)) || (insert && full));
  assign popped = (insert && !ahead[0]) ? stage_item_q.single : entry_q[0];

  // Move the floor to the threshold only when nothing held or in transit is older
  // A stepping floor moves to 2^46 LSB past the last item sent instead, so every marker lies less than 2^47 LSB past
  // the item before it while the output is held. It steps only from the last item sent, because the threshold can
  // have taken it further than 2^46 LSB past that item.
  assign transit_next = pop || (out_valid_q && !out_ready_i && (out_item_q.kind == ITEM_SINGLE));
  assign floor_advance = !transit_next && !(insert && stage_due) &&
      (floor_far ? (floor_sent && !(release_due && release_close)) : (!release_due && floor_behind));
  assign floor_next = floor_far ? sent_q + STEP : threshold_q;

  // Take the era of the next floor from T's
  // The floor never leads T and lies less than 2^48 LSB behind it, so it lies in the era before T's exactly when it
  // is above T as a 48-bit value.
  assign newest_era_before = newest_era_q - ERA_W'(1);
  assign popped_above = (insert && !ahead[0]) ? stage_above : (entry_q[0].timestamp > newest_q);
  assign popped_era = popped_above ? newest_era_before : newest_era_q;
  assign floor_next_above = floor_far ? (bx_time_t'(sent_q + STEP) > newest_q) : (threshold_q > newest_q);
  assign floor_sent = sent_valid_q && (floor_q == sent_q);
  assign send_marker = enabled_q && out_free && !pop && !floor_sent;

  // Lane control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= 1'b0;
      first_cycle_q <= 1'b1;
      stage_valid_q <= 1'b0;
      used_q <= '0;
      newest_q <= '0;
      newest_era_q <= '0;
      threshold_q <= '0;
      floor_q <= '0;
      floor_era_q <= '0;
      sent_q <= '0;
      sent_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      enabled_q <= enable_i;
      first_cycle_q <= 1'b0;

      // Accept the next item
      if (stage_advance) begin
        stage_valid_q <= in_valid_i && enable_i;
      end

      if (!enable_i) begin
        used_q  <= '0;

        // Hold the latest time that still compares as ahead of the time base, because a disabled lane has an
        // infinite floor and bx_calib must complete a pending bank swap at once.
        floor_q <= timebase_i + FLOOR_AHEAD;
        floor_era_q <= timebase_era + ERA_AHEAD;
      end else if (load) begin
        used_q <= '0;
        newest_q <= load_time;
        newest_era_q <= load_era;
        threshold_q <= load_time - bx_time_t'(horizon_i);
        floor_q <= load_time - bx_time_t'(horizon_i);
        floor_era_q <= load_floor_era;
        sent_valid_q <= 1'b0;
      end else begin
        // Track the occupancy
        if (insert && !pop) begin
          used_q <= {used_q[DEPTH-2:0], 1'b1};
        end else if (pop && !insert) begin
          used_q <= {1'b0, used_q[DEPTH-1:1]};
        end

        // Move the newest time and its threshold together
        if (newer) begin
          newest_q <= stage_time;
          newest_era_q <= stage_era_q;
          threshold_q <= stage_time - bx_time_t'(horizon_i);
        end else if (catch_up) begin
          newest_q <= newest_q + STEP;
          newest_era_q <= newest_era_q + ERA_W'(&newest_q[TIME_W-1:TIME_W-2]);
          threshold_q <= newest_q - bx_time_t'(horizon_i) + STEP;
        end else begin
          threshold_q <= newest_q - bx_time_t'(horizon_i);
        end

        // Raise the floor
        if (pop) begin
          floor_q <= popped.timestamp;
          floor_era_q <= popped_era;
        end else if (floor_advance) begin
          floor_q <= floor_next;
          floor_era_q <= floor_next_above ? newest_era_before : newest_era_q;
        end

        // Remember the last time sent
        if (pop) begin
          sent_q <= popped.timestamp;
          sent_valid_q <= 1'b1;
        end else if (send_marker) begin
          sent_q <= floor_q;
          sent_valid_q <= 1'b1;
        end
      end

      // Output register
      // Drop the item on offer at a disable, because after the enable it would reach the merge ahead of the reloaded
      // floor and below it.
      if (!enable_i) begin
        out_valid_q <= 1'b0;
      end else if (pop || send_marker) begin
        out_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Input stage and buffer data
  always_ff @(posedge clk_i) begin
    if (stage_advance) begin
      stage_item_q <= in_item_i;
      stage_era_q  <= in_era_i;
    end

    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (insert && !pop) begin
        if (!ahead[i]) begin
          entry_q[i] <= prior[i] ? stage_item_q.single : shift_up[i];
        end
      end else if (pop && !insert) begin
        entry_q[i] <= shift_down[i];
      end else if (pop && insert && ahead[0]) begin
        if (ahead[i+1]) begin
          entry_q[i] <= shift_down[i];
        end else if (ahead[i]) begin
          entry_q[i] <= stage_item_q.single;
        end
      end
    end

    if (pop) begin
      out_item_q.kind   <= ITEM_SINGLE;
      out_item_q.single <= popped;
      out_era_q         <= popped_era;
    end else if (send_marker) begin
      out_item_q.kind   <= ITEM_MARKER;
      out_item_q.single <= '{timestamp: floor_q, default: '0};
      out_era_q         <= floor_era_q;
    end
  end

  // Counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      if (stage_active && stage_advance && late) begin
        counter_q[COUNTER_LATE] <= counter_q[COUNTER_LATE] + 1'b1;
      end
      if (insert && full) begin
        counter_q[COUNTER_OVERFLOW] <= counter_q[COUNTER_OVERFLOW] + 1'b1;
      end
      if (out_valid_q && out_ready_i && (out_item_q.kind == ITEM_SINGLE)) begin
        counter_q[COUNTER_RELEASED] <= counter_q[COUNTER_RELEASED] + 1'b1;
      end
    end
  end

  assign out_valid_o      = out_valid_q;
  assign out_item_o       = out_item_q;
  assign out_era_o        = out_era_q;
  assign lane_floor_o     = floor_q;
  assign lane_floor_era_o = floor_era_q;
  assign counters_o       = counter_q;

`ifndef SYNTHESIS
  // Enable and horizon of the cycle before
  logic            check_enabled_before_q;
  logic            check_seed_q;
  logic     [19:0] check_horizon_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_enabled_before_q <= 1'b0;
      check_seed_q <= 1'b0;
      check_horizon_q <= '0;
    end else begin
      check_enabled_before_q <= enabled_q;
      check_seed_q <= load;
      check_horizon_q <= horizon_i;
    end
  end

  // Long times for the order checks
  // T and the floor carry their own eras, and every other time is placed below T, because nothing that the lane holds
  // or sends leads T or lies 2^48 LSB or more behind it.
  localparam bx_long_t CHECK_HALF = bx_long_t'(1) << (TIME_W - 1);

  bx_long_t check_newest;
  bx_long_t check_floor;
  bx_long_t check_newest_q;
  bx_long_t check_floor_q;
  bx_long_t check_out_q;
  bx_long_t check_last_q;
  logic     check_last_valid_q;

  // Place a time that does not lead T
  function automatic bx_long_t check_unwrap(bx_time_t t);
    return check_newest - bx_long_t'(bx_time_t'(newest_q - t));
  endfunction

  // Move a long time by the forward step between two 48-bit times
  function automatic bx_long_t check_step(bx_long_t from, bx_time_t to);
    return from + bx_long_t'(bx_time_t'(to - from[TIME_W-1:0]));
  endfunction

  assign check_newest = {newest_era_q, newest_q};
  assign check_floor  = {floor_era_q, floor_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_newest_q <= '0;
      check_floor_q <= '0;
      check_out_q <= '0;
      check_last_q <= '0;
      check_last_valid_q <= 1'b0;
    end else begin
      check_newest_q <= check_newest;
      check_floor_q <= check_floor;

      // Follow the last item sent
      if (pop || send_marker) begin
        check_out_q <= check_unwrap(pop ? popped.timestamp : floor_q);
      end

      // Last item taken downstream
      if (load) begin
        check_last_valid_q <= 1'b0;
      end else if (out_valid_o && out_ready_i) begin
        check_last_valid_q <= 1'b1;
        check_last_q <= check_out_q;
      end
    end
  end

  OutputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && enable_i |=> out_valid_o && $stable(
      out_item_o
  ));
  DisabledOffersNothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i |=> !out_valid_o);
  OutputOrdered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_ready_i && check_last_valid_q && !load |-> !long_before(check_out_q, check_last_q));
  FloorBelowHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enabled_q && used_q[0] |-> !long_before(check_unwrap(entry_q[0].timestamp), check_floor));
  FloorBelowTransit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enabled_q && out_valid_q && (out_item_q.kind == ITEM_SINGLE) |-> !long_before(check_out_q, check_floor));
  FloorMonotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enabled_q && $past(
      enabled_q
  ) |-> !precedes(
      floor_q, $past(floor_q)
  ));
  FloorNotAheadOfNewest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enabled_q |-> !long_before(check_newest, check_floor));
  FloorLagBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enabled_q && sent_valid_q |-> check_newest - check_unwrap(sent_q) < bx_long_t'(LAG_LIMIT));
  FloorNearSent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enabled_q && sent_valid_q |-> check_floor - check_unwrap(sent_q) < bx_long_t'(STEP) + (1 << 20));
  OutputEra :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> {out_era_o, out_item_o.single.timestamp} == check_out_q);
  OutputStepBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_ready_i && check_last_valid_q && !load |-> check_out_q - check_last_q < CHECK_HALF);
  ThresholdFollowsNewest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enabled_q && check_enabled_before_q |->
      threshold_q == newest_q - bx_time_t'(check_horizon_q));
  MarkerAtFloor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_marker |-> !sent_valid_q || long_before(check_out_q, check_floor));

  // Eras of T and the floor
  // Each moves less than 2^48 LSB a cycle, so its era must follow its 48-bit step. The floor starts HORIZON behind T.
  NewestEraFollows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enabled_q && check_enabled_before_q |->
      check_newest == check_step(check_newest_q, newest_q));
  FloorEraFollows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enabled_q && check_enabled_before_q |->
      check_floor == check_step(check_floor_q, floor_q));
  FloorEraLoaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_seed_q |-> check_floor == check_newest - bx_long_t'(check_horizon_q));
  CatchUpBehindItem :
  assert property (@(posedge clk_i) disable iff (!rst_ni) catch_up |-> !stage_near || (stage_span > STEP));

  for (genvar i = 0; i + 1 < DEPTH; i++) begin : g_sorted_check
    EntriesPacked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) used_q[i+1] |-> used_q[i]);
    EntriesSorted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) enabled_q && used_q[i+1] |->
        !long_before(check_unwrap(entry_q[i+1].timestamp), check_unwrap(entry_q[i].timestamp)));
  end

  // Cover points
  CoverLateSingle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stage_active && stage_advance && late);
  CoverOverflowRelease :
  cover property (@(posedge clk_i) disable iff (!rst_ni) insert && full);
  CoverFullStall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stage_blocked);
  CoverEnableReload :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load);
  CoverResetMidTraffic :
  cover property (@(posedge clk_i) rst_ni && out_valid_o ##1 !rst_ni);
  CoverFloorStep :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enabled_q && floor_advance && floor_far);
  CoverLagHold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stage_active && lag_full);
  CoverCatchUp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) catch_up);
  CoverFarItem :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stage_active && stage_leads && !stage_near);
`endif

endmodule
