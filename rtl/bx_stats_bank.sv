// Statistics counter bank of one lane

module bx_stats_bank
  import bx_pkg::*;
#(
    parameter bx_cfg_t CFG = BX_CFG_DEFAULT,
    parameter int unsigned QUEUE_DEPTH = 16,
    localparam int unsigned LOCAL_W = local_crystal_bits(CFG),
    localparam int unsigned WORD_COUNTERS = 8,
    localparam int unsigned LANE_W = $clog2(WORD_COUNTERS),
    localparam int unsigned WORDS = CFG.crystals_per_link / WORD_COUNTERS,
    localparam int unsigned WORD_ADDRESS_W = LOCAL_W - LANE_W,
    localparam int unsigned WORD_W = WORD_COUNTERS * COUNTER_W
) (
    input logic clk_i,
    // The assertions sample the reset in their disable condition, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                   in_valid_i,
    input bx_time_t               in_time_i,
    input bx_era_t                in_era_i,
    input logic     [LOCAL_W-1:0] in_local_i,

    input bx_time_t frame_start_i,
    input bx_era_t  frame_start_era_i,
    input bx_time_t frame_length_i,

    input  logic                      hold_i,
    input  logic                      clear_i,
    input  logic [WORD_ADDRESS_W-1:0] clear_word_i,
    output logic [        WORD_W-1:0] rdata_o,
    output logic                      room_o,
    output logic                      idle_o
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Take the elapsed time from the frame start on long times
  // The era and 48-bit differences are registered apart to keep the subtract short. The borrow of the 48-bit one
  // takes one off the era difference, so the single is inside exactly when the era difference equals the borrow.
  logic                   elapsed_valid_q;
  logic                   elapsed_borrow_q;
  bx_time_t               elapsed_q;
  bx_era_t                elapsed_eras_q;
  logic     [LOCAL_W-1:0] elapsed_local_q;
  logic                   in_frame;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_valid_q <= 1'b0;
    end else begin
      elapsed_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      {elapsed_borrow_q, elapsed_q} <= {1'b0, in_time_i} - {1'b0, frame_start_i};
      elapsed_eras_q <= in_era_i - frame_start_era_i;
      elapsed_local_q <= in_local_i;
    end
  end

  assign in_frame = elapsed_valid_q && (elapsed_eras_q == ERA_W'(elapsed_borrow_q)) &&
      (elapsed_q < frame_length_i);

  // Queue the increments inside the frame
  logic                     queue_ready;
  logic                     head_valid;
  logic [      LOCAL_W-1:0] head_local;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic                     read_issue;

  bx_fifo #(
      .item_t(logic [LOCAL_W-1:0]),
      .DEPTH (QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_frame),
      .in_ready_o (queue_ready),
      .in_item_i  (elapsed_local_q),
      .out_valid_o(head_valid),
      .out_ready_i(read_issue),
      .out_item_o (head_local),
      .count_o    (queue_count)
  );

  // Hold the lane while the queue could overflow, counting the two increments still on their way
  logic room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
    end else begin
      room_q <= (32'(queue_count) + 32'(elapsed_valid_q) + 32'(in_valid_i) + 32'd2) <= QUEUE_DEPTH;
    end
  end

  assign room_o = room_q;

  // Read, add and write back, one increment every two cycles
  logic                             data_valid_q;
  logic        [       LOCAL_W-1:0] data_local_q;
  logic                             write_valid_q;
  logic        [WORD_ADDRESS_W-1:0] write_word_q;
  logic        [        WORD_W-1:0] write_data_q;
  logic        [WORD_ADDRESS_W-1:0] data_word;
  logic        [        LANE_W-1:0] data_lane;
  logic                             forward;
  logic        [        WORD_W-1:0] base;
  bx_counter_t                      incremented;
  logic        [        WORD_W-1:0] updated;
  logic        [        WORD_W-1:0] ram_rdata;

  // Give the write-back the port, so only the word in the write register can be newer than the RAM
  assign read_issue = head_valid && !write_valid_q && !hold_i;

  assign data_word = data_local_q[LOCAL_W-1:LANE_W];
  assign data_lane = data_local_q[LANE_W-1:0];
  assign forward = write_valid_q && (write_word_q == data_word);
  assign base = forward ? write_data_q : ram_rdata;
  assign incremented = base[COUNTER_W*data_lane+:COUNTER_W] + 1'b1;

  always_comb begin
    updated = base;
    updated[COUNTER_W*data_lane+:COUNTER_W] = incremented;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q  <= 1'b0;
      write_valid_q <= 1'b0;
    end else begin
      data_valid_q  <= read_issue;
      write_valid_q <= data_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      data_local_q <= head_local;
    end
    if (data_valid_q) begin
      write_word_q <= data_word;
      write_data_q <= updated;
    end
  end

  // Keep eight counters in each 256-bit RAM word
  logic                      ram_request;
  logic                      ram_write;
  logic [WORD_ADDRESS_W-1:0] ram_address;
  logic [        WORD_W-1:0] ram_wdata;

  assign ram_request = clear_i || write_valid_q || read_issue;
  assign ram_write   = clear_i || write_valid_q;

  always_comb begin
    if (clear_i) begin
      ram_address = clear_word_i;
    end else if (write_valid_q) begin
      ram_address = write_word_q;
    end else begin
      ram_address = head_local[LOCAL_W-1:LANE_W];
    end
  end

  // A clear writes zero and returns the old word, so one request reads and clears
  assign ram_wdata = clear_i ? '0 : write_data_q;

  bx_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(WORDS)
  ) u_ram (
      .clk_i    (clk_i),
      .req_i    (ram_request),
      .write_i  (ram_write),
      .address_i(ram_address),
      .wdata_i  (ram_wdata),
      .rdata_o  (ram_rdata)
  );

  assign rdata_o = ram_rdata;
  assign idle_o  = !elapsed_valid_q && !head_valid && !data_valid_q && !write_valid_q;

`ifndef SYNTHESIS
  // Count the increments taken and not yet written back
  int unsigned increments_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      increments_owed_q <= 0;
    end else begin
      increments_owed_q <= increments_owed_q + 32'(in_frame && queue_ready) - 32'(ram_write && !clear_i);
    end
  end

  QueueNeverFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_frame |-> queue_ready);
  ClearOnlyWhenIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |-> hold_i && !write_valid_q && !data_valid_q);
  WriteFollowsRead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      increments_owed_q == 32'(queue_count) + 32'(data_valid_q) + 32'(write_valid_q));
  NoReadBesideWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_issue |-> ram_request && !ram_write && (ram_address == head_local[LOCAL_W-1:LANE_W]));
  QueueCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(queue_count) <= QUEUE_DEPTH);

  // Cover points
  CoverBackToBackWord :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forward);
  CoverRoomLow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !room_o);
`endif

endmodule
