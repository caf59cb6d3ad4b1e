// Link packet framing and checks

module bx_link_rx_frame
  import bx_pkg::*;
  import bx_link_rx_pkg::*;
#(
    parameter type link_req_t = bx_link_req_t,
    parameter type link_rsp_t = bx_link_rsp_t,
    localparam int unsigned COUNT_W = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input  link_req_t link_req_i,
    output link_rsp_t link_rsp_o,
    output logic      link_ready_o,

    input logic enable_i,
    input logic buffer_full_i,

    output logic        store_o,
    output logic [63:0] word_o,
    output logic        rollback_o,

    output logic                      packet_good_o,
    output logic                      packet_bad_crc_o,
    output logic                      framing_error_o,
    output bx_rx_kind_e               packet_kind_o,
    output logic        [COUNT_W-1:0] packet_count_o,
    output logic                      sequence_gap_o,
    output logic        [       15:0] packets_missing_o
);

  typedef enum logic [1:0] {
    PARSE_HEADER,
    PARSE_BODY,
    PARSE_SKIP
  } parse_state_e;

  // Capture the link word
  logic        link_ready;
  logic        link_transfer;
  logic        word_valid_q;
  logic        word_last_q;
  logic [63:0] word_q;

  // Gate ready with the reset to keep it low in reset and high in the first cycle after
  assign link_ready = rst_ni && !buffer_full_i;
  assign link_transfer = link_req_i.tvalid && !buffer_full_i;

  always_comb begin
    link_rsp_o = '0;
    link_rsp_o.tready = link_ready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= link_transfer;
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_transfer) begin
      word_q <= link_req_i.tdata;
      word_last_q <= link_req_i.tlast;
    end
  end

  // Check the header, ignoring its reserved bits
  /* verilator lint_off UNUSEDSIGNAL */
  bx_link_header_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            header_type_ok;
  logic            header_ok;

  assign header = bx_link_header_t'(word_q);
  assign header_type_ok = header.packet_type inside {PKT_SINGLES, PKT_EPOCH, PKT_HEARTBEAT};
  assign header_ok = (header.sync == LINK_SYNC) && header_type_ok &&
      (header.count <= 8'(LINK_MAX_PAYLOAD)) &&
      ((header.packet_type == PKT_SINGLES) || (header.count == 8'd1)) && !word_last_q;

  // Parse the packet
  parse_state_e               state_q;
  logic         [COUNT_W-1:0] remaining_q;
  logic         [COUNT_W-1:0] packet_count_q;
  bx_rx_kind_e                packet_kind_q;
  logic         [       15:0] packet_sequence_q;
  logic                       in_header;
  logic                       in_payload;
  logic                       in_trailer;
  logic                       store;
  logic                       framing_error;
  logic                       trailer_seen;
  logic                       crc_match;
  logic                       packet_good;
  logic                       packet_bad_crc;
  logic         [       31:0] crc;

  assign in_header = word_valid_q && enable_i && (state_q == PARSE_HEADER);
  assign in_payload = word_valid_q && enable_i && (state_q == PARSE_BODY) && (remaining_q != '0);
  assign in_trailer = word_valid_q && enable_i && (state_q == PARSE_BODY) && (remaining_q == '0);

  assign store = in_payload && !word_last_q;
  assign framing_error = (in_header && !header_ok) || (in_payload && word_last_q) ||
      (in_trailer && !word_last_q);
  assign trailer_seen = in_trailer && word_last_q;
  assign crc_match = (crc == word_q[31:0]);
  assign packet_good = trailer_seen && crc_match;
  assign packet_bad_crc = trailer_seen && !crc_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PARSE_HEADER;
      remaining_q <= '0;
      packet_count_q <= '0;
      packet_kind_q <= KIND_SINGLE;
      packet_sequence_q <= '0;
    end else if (!enable_i) begin
      // Drop an open packet at the disable, so the first word after the enable is a header.
      // Words sent while disabled still move the parser to the next tlast.
      if (word_valid_q) begin
        state_q <= word_last_q ? PARSE_HEADER : PARSE_SKIP;
      end else if (state_q == PARSE_BODY) begin
        state_q <= PARSE_HEADER;
      end
    end else if (word_valid_q) begin
      unique case (state_q)
        PARSE_HEADER: begin
          if (header_ok) begin
            state_q <= PARSE_BODY;
            remaining_q <= COUNT_W'(header.count);
            packet_count_q <= COUNT_W'(header.count);
            packet_kind_q <= bx_rx_kind_e'(header.packet_type[1:0]);
            packet_sequence_q <= header.sequence_number;
          end else begin
            state_q <= word_last_q ? PARSE_HEADER : PARSE_SKIP;
          end
        end
        PARSE_BODY: begin
          if (remaining_q != '0) begin
            remaining_q <= remaining_q - COUNT_W'(1);
            if (word_last_q) begin
              state_q <= PARSE_HEADER;
            end
          end else begin
            state_q <= word_last_q ? PARSE_HEADER : PARSE_SKIP;
          end
        end
        default: begin
          if (word_last_q) begin
            state_q <= PARSE_HEADER;
          end
        end
      endcase
    end
  end

  // Fold the CRC
  // Take the restart from the parse state alone, because the seed select sits in front of the
  // whole XOR tree. In a cycle that updates, the state is PARSE_HEADER only for a header word.
  logic crc_start;

  assign crc_start = (state_q == PARSE_HEADER);

  bx_crc32 u_crc32 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (crc_start),
      .update_i(in_header || store),
      .data_i  (word_q),
      .crc_o   (crc)
  );

  // Check the sequence number
  logic        sequence_valid_q;
  logic [15:0] sequence_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_valid_q <= 1'b0;
      sequence_expected_q <= '0;
    end else if (!enable_i) begin
      sequence_valid_q <= 1'b0;
    end else if (packet_good) begin
      sequence_valid_q <= 1'b1;
      sequence_expected_q <= packet_sequence_q + 16'd1;
    end
  end

  // Drive the outputs
  assign link_ready_o = link_ready;
  assign store_o = store;
  assign word_o = word_q;
  assign rollback_o = word_valid_q && (state_q == PARSE_BODY) &&
      (!enable_i || framing_error || packet_bad_crc);
  assign packet_good_o = packet_good;
  assign packet_bad_crc_o = packet_bad_crc;
  assign framing_error_o = framing_error;
  assign packet_kind_o = packet_kind_q;
  assign packet_count_o = packet_count_q;
  assign sequence_gap_o = sequence_valid_q && (packet_sequence_q != sequence_expected_q);
  assign packets_missing_o = packet_sequence_q - sequence_expected_q;

`ifndef SYNTHESIS
  // Cover points
  CoverCrcError :
  cover property (@(posedge clk_i) disable iff (!rst_ni) packet_bad_crc);
  CoverFramingError :
  cover property (@(posedge clk_i) disable iff (!rst_ni) framing_error);
  CoverSequenceGap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) packet_good && sequence_gap_o);
  CoverBufferFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enable_i && link_req_i.tvalid && !link_ready);
  CoverResetMidTraffic :
  cover property (@(posedge clk_i) rst_ni && link_req_i.tvalid ##1 !rst_ni);
  CoverDisableMidPacket :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !enable_i && (state_q == PARSE_BODY));

  // Assertions
  DisableClosesPacket :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i |=> state_q != PARSE_BODY);
`endif

endmodule
