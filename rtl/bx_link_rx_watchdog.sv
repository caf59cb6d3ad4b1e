// Link watchdog and synthetic heartbeats

module bx_link_rx_watchdog
  import bx_pkg::*;
#(
    localparam int unsigned LIMIT_W = 20
) (
    input logic clk_i,
    input logic rst_ni,

    // Time base and settings, registered
    input bx_time_t               timebase_i,
    input bx_era_t                timebase_era_i,
    input logic     [LIMIT_W-1:0] limit_i,
    input logic     [  LIMIT_W:0] negative_limit_i,
    input bx_time_t               synth_offset_i,

    input logic     load_i,
    input logic     accept_i,
    input bx_long_t newest_i,

    // Synthetic heartbeat slot
    input  logic     push_ready_i,
    output logic     synth_due_o,
    output logic     synth_take_o,
    output bx_time_t synth_time_o,
    output bx_era_t  synth_era_o,

    output logic stalled_o,
    output logic stall_enter_o
);

  localparam int unsigned SYNTH_INTERVAL = 16;

  bx_long_t            age;
  bx_time_t            age_q;
  logic                age_wide_q;
  logic                age_valid_q;
  logic                stalled_q;
  logic     [     3:0] synth_timer_q;
  logic     [TIME_W:0] synth_sum;
  bx_time_t            synth_time_q;
  bx_era_t             synth_era_q;
  logic                newest_change;
  logic                age_over;
  logic                stall_enter;
  logic                synth_due;
  logic                synth_take;

  // Age the newest time over two stages
  assign newest_change = load_i || accept_i;

  // Take the long distance, and keep only its low bits and whether it reaches 2^47 either way
  assign age = {timebase_era_i, timebase_i} - newest_i;

  // Compare the distance either way with the limit, because N can lead the time base by up to the limit
  always_comb begin
    if (age_wide_q) begin
      age_over = 1'b1;
    end else if (age_q[TIME_W-1]) begin
      age_over = !((&age_q[TIME_W-2:LIMIT_W]) && ({1'b0, age_q[LIMIT_W-1:0]} >= negative_limit_i));
    end else begin
      age_over = (age_q[TIME_W-2:LIMIT_W] != '0) || (age_q[LIMIT_W-1:0] > limit_i);
    end
  end

  assign stall_enter = age_valid_q && !newest_change && age_over && !stalled_q;

  // Offer a heartbeat every SYNTH_INTERVAL cycles while stalled
  assign synth_due   = stalled_q && (synth_timer_q == '0);
  assign synth_take  = synth_due && push_ready_i;

  // Place the heartbeat near the time base sample, so a carry or borrow across the wrap steps its era
  assign synth_sum   = {1'b0, timebase_i} + {1'b0, synth_offset_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
      age_wide_q <= 1'b0;
      age_valid_q <= 1'b0;
      stalled_q <= 1'b0;
      synth_timer_q <= '0;
      synth_time_q <= '0;
      synth_era_q <= '0;
    end else begin
      age_q <= age[TIME_W-1:0];
      age_wide_q <= !((age[LONG_W-1:TIME_W-1] == '0) || (&age[LONG_W-1:TIME_W-1]));
      age_valid_q <= !newest_change;
      synth_time_q <= synth_sum[TIME_W-1:0];
      if (!synth_offset_i[TIME_W-1] && synth_sum[TIME_W]) begin
        synth_era_q <= timebase_era_i + ERA_W'(1);
      end else if (synth_offset_i[TIME_W-1] && !synth_sum[TIME_W]) begin
        synth_era_q <= timebase_era_i - ERA_W'(1);
      end else begin
        synth_era_q <= timebase_era_i;
      end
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

  assign synth_due_o = synth_due;
  assign synth_take_o = synth_take;
  assign synth_time_o = synth_time_q;
  assign synth_era_o = synth_era_q;
  assign stalled_o = stalled_q;
  assign stall_enter_o = stall_enter;

`ifndef SYNTHESIS
  // Recompute the stall and the heartbeat slots from the inputs
  logic        quiet_q;
  bx_long_t    watched_age_q;
  bx_long_t    watched_distance;
  bx_time_t    watched_timebase_q;
  bx_era_t     watched_era_q;
  logic        expected_stalled_q;
  logic        heartbeat_taken_q;
  int unsigned since_heartbeat_q;

  // Take the distance either way round
  assign watched_distance = watched_age_q[LONG_W-1] ? -watched_age_q : watched_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= 1'b0;
      watched_age_q <= '0;
      expected_stalled_q <= 1'b0;
    end else begin
      quiet_q <= !(load_i || accept_i);
      watched_age_q <= (bx_long_t'(timebase_era_i) << TIME_W) + bx_long_t'(timebase_i) - newest_i;
      if (load_i || accept_i) begin
        expected_stalled_q <= 1'b0;
      end else if (quiet_q && (watched_distance > LONG_W'(limit_i))) begin
        expected_stalled_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heartbeat_taken_q <= 1'b0;
      since_heartbeat_q <= 0;
    end else if (!expected_stalled_q) begin
      heartbeat_taken_q <= 1'b0;
      since_heartbeat_q <= 0;
    end else if (synth_take_o) begin
      heartbeat_taken_q <= 1'b1;
      since_heartbeat_q <= 1;
    end else if (since_heartbeat_q < SYNTH_INTERVAL) begin
      since_heartbeat_q <= since_heartbeat_q + 1;
    end
  end

  // Check the era of each synthetic heartbeat against the sample it was made from
  always_ff @(posedge clk_i) begin
    watched_timebase_q <= timebase_i;
    watched_era_q <= timebase_era_i;
  end

  SynthEraNear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) synth_due_o |-> synth_era_o == era_near(
      synth_time_o, watched_timebase_q, watched_era_q
  ));
  StallLeavesOnAccept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled_o == expected_stalled_q);
  SynthOnlyWhenStalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      synth_due_o == (expected_stalled_q && (!heartbeat_taken_q || (since_heartbeat_q >= SYNTH_INTERVAL))));

  // Cover points
  CoverWatchdogStall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall_enter);
  CoverStallNewestAhead :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall_enter && !age_wide_q && age_q[TIME_W-1]);
  CoverStallWholeEras :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall_enter && age_wide_q && (age_q[TIME_W-1:LIMIT_W] == '0));
  CoverStalledMarker :
  cover property (@(posedge clk_i) disable iff (!rst_ni) synth_take);
  CoverStallRecovery :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stalled_q && accept_i);
`endif

endmodule
