// List-mode descriptor fetch

module bx_lmode_fetch
  import bx_pkg::*;
  import bx_lmode_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    // Readies are gated with the reset to stay low in reset, so the reset also reaches flop inputs
    // that are held in reset whenever it is low
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input bx_addr_t        ring_base_i,
    input logic     [15:0] ring_size_i,
    input logic     [31:0] consumer_i,

    input logic        enable_i,
    input logic        flush_i,
    input logic [31:0] flush_index_i,

    output logic       ar_valid_o,
    input  logic       ar_ready_i,
    output bx_axi_ax_t ar_o,
    input  logic       r_valid_i,
    output logic       r_ready_o,
    // Every read uses ID 0, so the response ID is not inspected
    /* verilator lint_off UNUSEDSIGNAL */
    input  bx_axi_r_t  r_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                         descriptor_valid_o,
    input  logic                         descriptor_ready_i,
    output bx_descriptor_t               descriptor_o,
    output logic           [COUNT_W-1:0] descriptor_count_o,
    output logic                         descriptor_expected_o,

    output logic error_o
);

  localparam int unsigned DESCRIPTOR_W = 128;
  localparam int unsigned LENGTH_LSB = 64 + 5;

  logic       [       31:0] fetch_index_q;
  logic       [       31:0] receive_index_q;
  logic       [COUNT_W-1:0] outstanding_q;
  logic       [COUNT_W-1:0] discard_q;
  logic       [COUNT_W-1:0] drain_q;
  logic                     ar_valid_q;
  bx_axi_ax_t               ar_q;
  logic       [COUNT_W-1:0] fifo_count;
  logic                     fifo_in_ready;
  logic                     fifo_out_valid;
  logic                     busy;

  // Ownership and credit
  logic       [       31:0] ahead;
  logic                     owned;
  logic                     credit;
  logic                     ar_load;
  logic                     issue;
  logic       [       15:0] slot;
  // The read address drops the byte offset inside the beat
  /* verilator lint_off UNUSEDSIGNAL */
  bx_addr_t                 descriptor_address;
  /* verilator lint_on UNUSEDSIGNAL */

  assign busy = (drain_q != '0) || (discard_q != '0);
  assign ahead = fetch_index_q - consumer_i;
  assign owned = ahead < {16'b0, ring_size_i};
  assign credit = (32'(fifo_count) + 32'(outstanding_q)) < DEPTH;
  assign ar_load = !ar_valid_q || ar_ready_i;
  assign issue = ar_load && enable_i && owned && credit && !busy && !flush_i;
  assign slot = fetch_index_q[15:0] & (ring_size_i - 16'd1);
  assign descriptor_address = ring_base_i + {20'b0, slot, 4'b0};

  // Read requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ar_q <= '0;
      ar_q.addr <= {descriptor_address[AXI_ADDR_W-1:5], 5'b0};
      ar_q.size <= AXI_SIZE_32B;
      ar_q.burst <= AXI_BURST_INCR;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // Read data
  logic                              r_fire;
  logic                              r_stray;
  logic                              r_take;
  logic                              keep;
  // The status word and the ignored address and length bits of the descriptor are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [DESCRIPTOR_W-1:0] descriptor_word;
  /* verilator lint_on UNUSEDSIGNAL */
  bx_descriptor_t                    descriptor_in;

  assign r_ready_o = rst_ni;
  assign r_fire = r_valid_i && r_ready_o;
  // Drop data that arrive with no read outstanding. The count takes a read in when its address is loaded, so a read
  // whose address still waits for its handshake is left out.
  assign r_stray = (outstanding_q == COUNT_W'(ar_valid_q));
  assign r_take = r_fire && !r_stray;
  assign keep = r_take && (discard_q == '0) && !flush_i;
  assign descriptor_word = receive_index_q[0] ? r_i.data[DESCRIPTOR_W+:DESCRIPTOR_W] :
      r_i.data[0+:DESCRIPTOR_W];
  assign descriptor_in.address = descriptor_word[AXI_ADDR_W-1:5];
  assign descriptor_in.beats = descriptor_word[LENGTH_LSB+:BUFFER_BEAT_W];
  assign error_o = r_fire && (r_i.resp[1] || r_stray);

  // Indices and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_index_q <= '0;
      receive_index_q <= '0;
      outstanding_q <= '0;
      discard_q <= '0;
      drain_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + COUNT_W'(issue) - COUNT_W'(r_take);
      if (flush_i) begin
        fetch_index_q <= flush_index_i;
        receive_index_q <= flush_index_i;
        discard_q <= outstanding_q - COUNT_W'(r_take);
        drain_q <= fifo_count;
      end else begin
        if (issue) begin
          fetch_index_q <= fetch_index_q + 32'd1;
        end
        if (keep) begin
          receive_index_q <= receive_index_q + 32'd1;
        end
        if (r_take && (discard_q != '0)) begin
          discard_q <= discard_q - 1'b1;
        end
        if (drain_q != '0) begin
          drain_q <= drain_q - 1'b1;
        end
      end
    end
  end

  // Descriptor queue
  logic drain_pop;

  assign drain_pop = (drain_q != '0);

  bx_fifo #(
      .item_t(bx_descriptor_t),
      .DEPTH (DEPTH)
  ) u_descriptor_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (keep),
      .in_ready_o (fifo_in_ready),
      .in_item_i  (descriptor_in),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(descriptor_ready_i || drain_pop),
      .out_item_o (descriptor_o),
      .count_o    (fifo_count)
  );

  assign descriptor_valid_o = fifo_out_valid && !busy;
  assign descriptor_count_o = busy ? '0 : fifo_count;
  assign descriptor_expected_o = busy || (outstanding_q != '0) || owned;

`ifndef SYNTHESIS
  ReadAddressHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));
  ResponseExpected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_take |-> outstanding_q != '0);
  QueueHasRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keep |-> fifo_in_ready);
  CreditBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(fifo_count) + 32'(outstanding_q) <= DEPTH);
  SingleBeatReads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_take |-> r_i.last);
  NoPopWhileBusy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) descriptor_ready_i |-> !busy);
  DrainOnlyFilled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_pop |-> fifo_out_valid);
  AddressCounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_q |-> outstanding_q != '0);

  // Cover points
  CoverFetchError :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error_o);
  CoverRingEmpty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enable_i && !owned);
  CoverFlushDiscard :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush_i && (outstanding_q != '0));
  CoverStrayData :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_fire && r_stray);
  CoverStrayBesideAddress :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_fire && r_stray && ar_valid_q);
`endif

endmodule
