// Histogram miss status registers

module bx_hist_mshr #(
    parameter int unsigned MSHRS = 32,
    parameter int unsigned PENDING_DEPTH = 32,
    parameter int unsigned LINE_W = 35,
    localparam int unsigned MSHR_W = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    localparam int unsigned PENDING_W = (PENDING_DEPTH > 1) ? $clog2(PENDING_DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(MSHRS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup against every busy entry in parallel
    input  logic [ LINE_W-1:0] lookup_line_i,
    output logic               match_o,
    output logic [ MSHR_W-1:0] match_index_o,
    output logic [ MSHR_W-1:0] free_index_o,
    output logic [COUNT_W-1:0] free_count_o,
    output logic               busy_o,

    // Allocate from the lookup stage
    input logic                              allocate_i,
    input logic              [   LINE_W-1:0] allocate_line_i,
    input bx_pkg::bx_class_e                 allocate_class_i,
    input logic                              allocate_held_i,
    input logic              [PENDING_W-1:0] allocate_wait_index_i,

    // Retire from the lookup stage on refill
    input logic              retire_i,
    input logic [MSHR_W-1:0] retire_index_i,

    // Line and class of the entry whose read data arrived
    input  logic              [MSHR_W-1:0] data_id_i,
    output logic              [LINE_W-1:0] data_line_o,
    output bx_pkg::bx_class_e              data_class_o,

    // Read data beat taken at the port, and whether its read was outstanding then
    input  logic              beat_i,
    input  logic [MSHR_W-1:0] beat_index_i,
    output logic              beat_outstanding_o,

    // Release reads held on the retired write-back
    input logic                 release_i,
    input logic [PENDING_W-1:0] release_index_i,

    // Read address channel
    output logic              read_valid_o,
    input  logic              read_ready_i,
    output logic [MSHR_W-1:0] read_id_o,
    output logic [LINE_W-1:0] read_line_o
);

  typedef enum logic [1:0] {
    MSHR_FREE  = 2'd0,
    MSHR_HELD  = 2'd1,
    MSHR_ISSUE = 2'd2,
    MSHR_READ  = 2'd3
  } mshr_state_e;

  mshr_state_e       [  MSHRS-1:0]                state_q;
  logic              [  MSHRS-1:0][   LINE_W-1:0] line_q;
  bx_pkg::bx_class_e [  MSHRS-1:0]                class_q;
  logic              [  MSHRS-1:0][PENDING_W-1:0] wait_index_q;
  logic              [COUNT_W-1:0]                free_count_q;
  logic              [  MSHRS-1:0]                outstanding_q;

  logic              [  MSHRS-1:0]                free;
  logic              [  MSHRS-1:0]                match;
  logic              [  MSHRS-1:0]                issue;
  logic              [  MSHRS-1:0]                issue_masked;
  logic              [  MSHRS-1:0]                priority_mask_q;
  logic                                           issue_found;
  logic              [ MSHR_W-1:0]                issue_index;
  logic                                           read_valid_q;
  logic              [ MSHR_W-1:0]                read_id_q;
  logic                                           read_load;

  // Parallel compare and state vectors
  always_comb begin
    for (int unsigned i = 0; i < MSHRS; i++) begin
      free[i]  = (state_q[i] == MSHR_FREE);
      issue[i] = (state_q[i] == MSHR_ISSUE);
      match[i] = !free[i] && (line_q[i] == lookup_line_i);
    end
  end

  assign match_o = |match;
  assign busy_o  = !(&free);

  // Encode the single match
  always_comb begin
    match_index_o = '0;
    for (int unsigned i = 0; i < MSHRS; i++) begin
      if (match[i]) begin
        match_index_o = match_index_o | MSHR_W'(i);
      end
    end
  end

  // Lowest free entry
  always_comb begin
    free_index_o = '0;
    for (int i = MSHRS - 1; i >= 0; i--) begin
      if (free[i]) begin
        free_index_o = MSHR_W'(i);
      end
    end
  end

  assign free_count_o = free_count_q;

  // Entry of arriving read data
  assign data_line_o = line_q[data_id_i];
  assign data_class_o = class_q[data_id_i];
  assign beat_outstanding_o = outstanding_q[beat_index_i];

  // Round-robin pick of the next read, above the last one first
  assign issue_masked = issue & priority_mask_q;

  always_comb begin
    issue_found = 1'b0;
    issue_index = '0;
    for (int i = MSHRS - 1; i >= 0; i--) begin
      if (issue[i]) begin
        issue_found = 1'b1;
        issue_index = MSHR_W'(i);
      end
    end
    for (int i = MSHRS - 1; i >= 0; i--) begin
      if (issue_masked[i]) begin
        issue_index = MSHR_W'(i);
      end
    end
  end

  assign read_load = issue_found && (!read_valid_q || read_ready_i);

  // Entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {MSHRS{MSHR_FREE}};
      free_count_q <= COUNT_W'(MSHRS);
    end else begin
      for (int unsigned i = 0; i < MSHRS; i++) begin
        if (allocate_i && (free_index_o == MSHR_W'(i))) begin
          state_q[i] <= allocate_held_i ? MSHR_HELD : MSHR_ISSUE;
        end else if (retire_i && (retire_index_i == MSHR_W'(i))) begin
          state_q[i] <= MSHR_FREE;
        end else if (release_i && (state_q[i] == MSHR_HELD) && (wait_index_q[i] == release_index_i)) begin
          state_q[i] <= MSHR_ISSUE;
        end else if (read_load && (issue_index == MSHR_W'(i))) begin
          state_q[i] <= MSHR_READ;
        end
      end
      free_count_q <= free_count_q - COUNT_W'(allocate_i) + COUNT_W'(retire_i);
    end
  end

  // Entry contents
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < MSHRS; i++) begin
      if (allocate_i && (free_index_o == MSHR_W'(i))) begin
        line_q[i] <= allocate_line_i;
        class_q[i] <= allocate_class_i;
        wait_index_q[i] <= allocate_wait_index_i;
      end
    end
  end

  // Read address register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_id_q <= '0;
      priority_mask_q <= '1;
    end else if (!read_valid_q || read_ready_i) begin
      read_valid_q <= issue_found;
      if (issue_found) begin
        read_id_q <= issue_index;
        priority_mask_q <= ~((MSHRS'(2) << issue_index) - MSHRS'(1));
      end
    end
  end

  assign read_valid_o = read_valid_q;
  assign read_id_o = read_id_q;
  assign read_line_o = line_q[read_id_q];

  // Track reads from the address handshake to their data beat
  // A read counts as outstanding only between the two handshakes at the port, because a beat waits in the channel
  // register and the MSHR state changes later than the port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned i = 0; i < MSHRS; i++) begin
        if (read_valid_q && read_ready_i && (read_id_q == MSHR_W'(i))) begin
          outstanding_q[i] <= 1'b1;
        end else if (beat_i && (beat_index_i == MSHR_W'(i))) begin
          outstanding_q[i] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  FreeCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count_q == COUNT_W'($countones(
      free
  )));
  AllocateFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) allocate_i |-> free_count_q != '0);
  AllocateNoMatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) allocate_i |-> !match_o);
  RetireRead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_i |-> state_q[retire_index_i] == MSHR_READ);
  OneMatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(match));
  ReadStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_o && !read_ready_i |=> read_valid_o
                   && $stable(
      read_id_o
  ) && $stable(
      read_line_o
  ));
  ReadOwned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_o |-> state_q[read_id_q] == MSHR_READ);
  for (genvar i = 0; i < MSHRS; i++) begin : g_outstanding_check
    OutstandingRead :
    assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q[i] |-> state_q[i] == MSHR_READ
                     && !(read_valid_q && (read_id_q == MSHR_W'(i))));
  end

  // Cover points
  CoverAllBusy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) free_count_q == '0);
  CoverAllocateHeld :
  cover property (@(posedge clk_i) disable iff (!rst_ni) allocate_i && allocate_held_i);
`endif

endmodule
