// Frame arm, bank swap and interrupts

module bx_ctrl_frame
  import bx_pkg::*;
#(
    parameter bx_cfg_t CFG = BX_CFG_DEFAULT,
    parameter int unsigned INTERRUPTS = 10
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     arm_write_i,
    input logic     swap_request_i,
    input logic     arm_check_i,
    input bx_time_t frame_start_i,
    input bx_time_t frame_stop_i,
    input bx_time_t timebase_i,

    input logic                  int_clear_i,
    input logic [INTERRUPTS-1:0] int_clear_mask_i,
    input logic [INTERRUPTS-1:0] int_enable_i,

    input logic [CFG.links-1:0] link_enable_i,
    input logic [CFG.links-1:0] swap_pending_i,
    input logic                 frame_close_event_i,
    input logic                 hist_done_i,
    input logic                 lmode_done_i,
    input logic                 init_done_i,
    input logic                 stats_done_i,

    input logic link_watchdog_i,
    input logic link_error_i,
    input logic hist_error_i,
    input logic lmode_loss_i,
    input logic lmode_error_i,
    input logic buffer_done_i,

    output logic                  frame_busy_o,
    output logic                  frame_closing_o,
    output logic                  swap_armed_o,
    output logic                  swap_pending_o,
    output logic                  armed_at_write_o,
    output logic                  swap_pending_at_write_o,
    output logic [           3:0] arm_error_o,
    output logic [INTERRUPTS-1:0] int_status_o,
    output logic                  arm_o,
    output logic                  swap_arm_o,
    output bx_era_t               start_era_o,
    output logic                  close_done_o,
    output logic                  irq_o
);

  // Interrupt sources
  localparam int unsigned INT_FRAME_DONE = 0;
  localparam int unsigned INT_ARM_REFUSED = 1;
  localparam int unsigned INT_SWAP_DONE = 2;
  localparam int unsigned INT_LINK_WATCHDOG = 3;
  localparam int unsigned INT_LINK_ERROR = 4;
  localparam int unsigned INT_HIST_ERROR = 5;
  localparam int unsigned INT_LMODE_LOSS = 6;
  localparam int unsigned INT_LMODE_ERROR = 7;
  localparam int unsigned INT_INIT_DONE = 8;
  localparam int unsigned INT_BUFFER_DONE = 9;

  // Arm margin behind the time base, 2^24 LSB
  localparam int unsigned ARM_MARGIN_LOG2 = 24;

  // Shortest lead of the start over the time base, 2^10 LSB
  localparam int unsigned ARM_LEAD_LOG2 = 10;

  // Frame state
  logic frame_busy_q;
  logic frame_closing_q;
  logic hist_done_q;
  logic lmode_done_q;
  logic dumping_q;
  logic swap_armed_q;
  logic swap_requested_q;
  logic swap_pending_q;
  logic init_done_q;
  logic [3:0] arm_error_q;
  bx_era_t era;
  bx_era_t timebase_era_q;
  bx_era_t start_era_write_q;
  bx_era_t start_era_q;
  logic [INTERRUPTS-1:0] int_status_q;

  // Frame state of the previous cycle and of the last arm handshake
  logic frame_busy_prev_q;
  logic swap_pending_prev_q;
  logic armed_at_write_q;
  logic init_at_write_q;
  logic swap_pending_at_write_q;

  // Arm check operands
  bx_time_t timebase_q;
  bx_time_t lead_q;
  bx_time_t length_q;

  logic swap_pending_any;
  logic close_done;
  logic frame_done;
  logic swap_done;
  logic [INTERRUPTS-1:0] int_events;
  logic [INTERRUPTS-1:0] int_events_q;
  logic [3:0] arm_reasons;
  logic [TIME_W:0] lead_plus_length;
  logic stop_in_margin;
  logic swap_too_far;
  logic lead_short;

  assign swap_pending_any = |(swap_pending_i & link_enable_i);

  // Close-out done once both reports have arrived, frame done once statistics have dumped
  assign close_done = frame_closing_q && !dumping_q && (hist_done_q || hist_done_i)
      && (lmode_done_q || lmode_done_i);
  assign frame_done = dumping_q && stats_done_i;
  assign swap_done = swap_pending_q && !swap_pending_any && !swap_arm_o;
  assign lead_plus_length = {1'b0, lead_q} + {1'b0, length_q};

  // Keep the stop at least the margin behind the time base
  // Times still in flight at the arm lag the time base by far less than the margin. A stop closer behind it would
  // make them read as inside the frame.
  assign stop_in_margin = lead_plus_length[TIME_W] || (&lead_plus_length[TIME_W-1:ARM_MARGIN_LOG2]);

  // Keep a swap time less than 2^47 - 2^24 ahead of the time base
  // Bank selection and swap completion compare times with S in serial order. A lane floor or raw time lagging
  // the time base by up to the margin must still read as before S.
  assign swap_too_far = lead_q[TIME_W-1] || (&lead_q[TIME_W-2:ARM_MARGIN_LOG2]);

  // Keep the start at least 2^10 LSB ahead of the time base
  // Every item that reaches the gate before the first floor of a link just enabled was stamped before the arm, so
  // it leads the time base of the arm by at most the largest calibration offset. A frame opened on such an item
  // would close when that floor steps back before the start.
  assign lead_short = (lead_q[TIME_W-1:ARM_LEAD_LOG2] == '0);

  // Collect the arm refusal reasons
  always_comb begin
    arm_reasons = '0;
    arm_reasons[0] = armed_at_write_q;
    arm_reasons[1] = !init_at_write_q;
    arm_reasons[2] = lead_short || (length_q == '0) || stop_in_margin || (swap_requested_q && swap_too_far);
    arm_reasons[3] = swap_requested_q && swap_pending_at_write_q;
  end

  // Raise the interrupt sources
  always_comb begin
    int_events = '0;
    int_events[INT_FRAME_DONE] = frame_done;
    int_events[INT_ARM_REFUSED] = arm_check_i && (arm_reasons != '0);
    int_events[INT_SWAP_DONE] = swap_done;
    int_events[INT_LINK_WATCHDOG] = link_watchdog_i;
    int_events[INT_LINK_ERROR] = link_error_i;
    int_events[INT_HIST_ERROR] = hist_error_i;
    int_events[INT_LMODE_LOSS] = lmode_loss_i;
    int_events[INT_LMODE_ERROR] = lmode_error_i;
    int_events[INT_INIT_DONE] = init_done_i && !init_done_q;
    int_events[INT_BUFFER_DONE] = buffer_done_i;
  end

  // Count eras of the time base
  bx_time_era u_era (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .timebase_i(timebase_i),
      .era_o     (era)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_busy_q <= 1'b0;
      frame_closing_q <= 1'b0;
      hist_done_q <= 1'b0;
      lmode_done_q <= 1'b0;
      dumping_q <= 1'b0;
      close_done_o <= 1'b0;
      swap_armed_q <= 1'b0;
      swap_requested_q <= 1'b0;
      swap_pending_q <= 1'b0;
      init_done_q <= 1'b0;
      arm_error_q <= '0;
      int_status_q <= '0;
      int_events_q <= '0;
      frame_busy_prev_q <= 1'b0;
      swap_pending_prev_q <= 1'b0;
      armed_at_write_q <= 1'b0;
      init_at_write_q <= 1'b0;
      swap_pending_at_write_q <= 1'b0;
      timebase_q <= '0;
      timebase_era_q <= '0;
      start_era_write_q <= '0;
      start_era_q <= '0;
      lead_q <= '0;
      length_q <= '0;
      arm_o <= 1'b0;
      swap_arm_o <= 1'b0;
    end else begin
      arm_o <= 1'b0;
      swap_arm_o <= 1'b0;
      init_done_q <= init_done_i;

      // Latch interrupt events, which win over a clearing write
      // The clear lands in the cycle after the write handshake, so the mask spares the events
      // of the handshake cycle as well.
      int_events_q <= int_events;
      if (int_clear_i) begin
        int_status_q <= (int_status_q & ~(int_clear_mask_i & ~int_events_q)) | int_events;
      end else begin
        int_status_q <= int_status_q | int_events;
      end

      // Follow the frame close-out
      if (frame_close_event_i && frame_busy_q) begin
        frame_closing_q <= 1'b1;
      end
      if (hist_done_i) begin
        hist_done_q <= 1'b1;
      end
      if (lmode_done_i) begin
        lmode_done_q <= 1'b1;
      end
      close_done_o <= close_done;
      if (close_done) begin
        dumping_q <= 1'b1;
      end
      if (frame_done) begin
        frame_busy_q <= 1'b0;
        frame_closing_q <= 1'b0;
        hist_done_q <= 1'b0;
        lmode_done_q <= 1'b0;
        dumping_q <= 1'b0;
      end
      if (swap_done) begin
        swap_pending_q <= 1'b0;
        swap_armed_q   <= 1'b0;
      end

      // Delay the frame state and the time base by a cycle
      // A write is decoded in the cycle after its handshake and is checked against the state of
      // the handshake cycle. A frame done, swap done or sweep end before the decode or the arm
      // check would otherwise change the outcome.
      frame_busy_prev_q <= frame_busy_q;
      swap_pending_prev_q <= swap_pending_q;
      timebase_q <= timebase_i;
      timebase_era_q <= era;

      // Capture the arm operands
      // A start leads the sampled time base by less than 2^48 LSB, so it lies in the sample's era or the next.
      if (arm_write_i) begin
        start_era_write_q <= timebase_era_q + ERA_W'(frame_start_i < timebase_q);
        armed_at_write_q <= frame_busy_prev_q;
        init_at_write_q <= init_done_q;
        swap_pending_at_write_q <= swap_pending_prev_q;
        lead_q <= frame_start_i - timebase_q;
        length_q <= frame_stop_i - frame_start_i;
        swap_requested_q <= swap_request_i;
      end

      // Arm the frame and the swap, or record why not
      if (arm_check_i) begin
        if (arm_reasons != '0) begin
          arm_error_q <= arm_reasons;
        end else begin
          arm_error_q <= '0;
          arm_o <= 1'b1;
          start_era_q <= start_era_write_q;
          frame_busy_q <= 1'b1;
          frame_closing_q <= 1'b0;
          hist_done_q <= 1'b0;
          lmode_done_q <= 1'b0;
          if (swap_requested_q) begin
            swap_arm_o <= 1'b1;
            swap_armed_q <= 1'b1;
            swap_pending_q <= 1'b1;
          end
        end
      end
    end
  end

  assign frame_busy_o = frame_busy_q;
  assign start_era_o = start_era_q;
  assign frame_closing_o = frame_closing_q;
  assign swap_armed_o = swap_armed_q;
  assign swap_pending_o = swap_pending_q;
  assign armed_at_write_o = frame_busy_prev_q;
  assign swap_pending_at_write_o = swap_pending_prev_q;
  assign arm_error_o = arm_error_q;
  assign int_status_o = int_status_q;
  assign irq_o = (int_status_q & int_enable_i) != '0;

`ifndef SYNTHESIS
  ArmCheckAlone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(arm_write_i && arm_check_i));
  ArmedUntilChecked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm_check_i && frame_busy_q |-> armed_at_write_q);
  BusyBeforeClosing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_closing_q |-> frame_busy_q);

  // Cover points
  CoverArmRefused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arm_check_i && (arm_reasons != '0));
  CoverSwapArm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) swap_arm_o);
  CoverLeadShort :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arm_check_i && lead_short && (lead_q != '0));
  CoverSwapTooFar :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arm_check_i && swap_requested_q && swap_too_far);
  CoverStatsDumpDone :
  cover property (@(posedge clk_i) disable iff (!rst_ni) frame_done);
  CoverInterrupt :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_o);
`endif

endmodule
