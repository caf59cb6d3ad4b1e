// Link receive counters

module bx_link_rx_counters
  import bx_pkg::*;
#(
    localparam int unsigned COUNT_W = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Packet events
    input logic               packet_good_i,
    input logic               packet_single_i,
    input logic [COUNT_W-1:0] packet_count_i,
    input logic               packet_bad_crc_i,
    input logic               framing_error_i,
    input logic               sequence_gap_i,
    input logic [       15:0] packets_missing_i,

    // Word and link events
    input logic range_error_i,
    input logic time_error_i,
    input logic stall_enter_i,
    input logic tready_low_i,

    output bx_counter_t [LINK_RX_COUNTERS-1:0] counters_o,
    output logic                               error_event_o,
    output logic                               watchdog_event_o
);

  localparam int unsigned INCREMENT_W = 16;

  logic        [LINK_RX_COUNTERS-1:0][INCREMENT_W-1:0] increment;
  logic        [LINK_RX_COUNTERS-1:0][INCREMENT_W-1:0] increment_q;
  bx_counter_t [LINK_RX_COUNTERS-1:0]                  counters_q;
  logic                                                error_q;
  logic                                                watchdog_q;

  // Collect the increments
  always_comb begin
    increment = '0;
    increment[LINK_CNT_PACKETS] = INCREMENT_W'(packet_good_i);
    if (packet_good_i && packet_single_i) begin
      increment[LINK_CNT_SINGLES] = INCREMENT_W'(packet_count_i);
    end
    increment[LINK_CNT_CRC_ERRORS] = INCREMENT_W'(packet_bad_crc_i);
    increment[LINK_CNT_FRAMING_ERRORS] = INCREMENT_W'(framing_error_i);
    increment[LINK_CNT_SEQUENCE_GAPS] = INCREMENT_W'(packet_good_i && sequence_gap_i);
    if (packet_good_i && sequence_gap_i) begin
      increment[LINK_CNT_LOST_PACKETS] = packets_missing_i;
    end
    if (packet_bad_crc_i) begin
      increment[LINK_CNT_LOST_SINGLES] = INCREMENT_W'(packet_count_i);
    end
    increment[LINK_CNT_RANGE_ERRORS] = INCREMENT_W'(range_error_i);
    increment[LINK_CNT_TIME_ERRORS] = INCREMENT_W'(time_error_i);
    increment[LINK_CNT_WATCHDOG] = INCREMENT_W'(stall_enter_i);
    increment[LINK_CNT_TREADY_LOW] = INCREMENT_W'(tready_low_i);
  end

  // Register the increments, then add
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      increment_q <= '0;
      counters_q <= '0;
      error_q <= 1'b0;
      watchdog_q <= 1'b0;
    end else begin
      increment_q <= increment;
      for (int index = 0; index < LINK_RX_COUNTERS; index++) begin
        counters_q[index] <= counters_q[index] + COUNTER_W'(increment_q[index]);
      end
      error_q <= framing_error_i || packet_bad_crc_i || (packet_good_i && sequence_gap_i) ||
          range_error_i || time_error_i;
      watchdog_q <= stall_enter_i;
    end
  end

  assign counters_o = counters_q;
  assign error_event_o = error_q;
  assign watchdog_event_o = watchdog_q;

`ifndef SYNTHESIS
  OneVerdictPerTrailer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {packet_good_i, packet_bad_crc_i, framing_error_i}
  ));
`endif

endmodule
