// List-mode write engine

module bx_lmode_write
  import bx_pkg::*;
  import bx_lmode_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 16,
    parameter int unsigned DATA_WAIT_DEPTH = 8,
    parameter int unsigned STATUS_WAIT_DEPTH = 4,
    parameter int unsigned JOB_DEPTH = 4
) (
    input logic clk_i,
    // Readies are gated with the reset to stay low in reset, so the reset also reaches flop inputs
    // that are held in reset whenever it is low
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input bx_addr_t        ring_base_i,
    input logic     [15:0] ring_size_i,
    // Bits 1:0 of the producer address are zero by register definition
    /* verilator lint_off UNUSEDSIGNAL */
    input bx_addr_t        producer_address_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                           cmd_valid_i,
    output logic                           cmd_ready_o,
    input  bx_burst_cmd_t                  cmd_i,
    input  logic                           beat_valid_i,
    output logic                           beat_ready_o,
    input  logic          [AXI_DATA_W-1:0] beat_i,

    input  logic                      dump_cmd_valid_i,
    output logic                      dump_cmd_ready_o,
    // Bits 4:0 of the dump address are zero by construction
    /* verilator lint_off UNUSEDSIGNAL */
    input  bx_addr_t                  dump_cmd_address_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [           3:0] dump_cmd_len_i,
    input  logic                      dump_cmd_final_i,
    input  logic                      dump_beat_valid_i,
    output logic                      dump_beat_ready_o,
    input  logic     [AXI_DATA_W-1:0] dump_beat_data_i,
    output logic                      dump_done_o,

    output logic       aw_valid_o,
    input  logic       aw_ready_i,
    output bx_axi_ax_t aw_o,
    output logic       w_valid_o,
    input  logic       w_ready_i,
    output bx_axi_w_t  w_o,
    input  logic       b_valid_i,
    output logic       b_ready_o,
    // Every write uses ID 0, so the response ID is not inspected
    /* verilator lint_off UNUSEDSIGNAL */
    input  bx_axi_b_t  b_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [31:0] producer_o,
    output logic        buffer_done_o,
    output logic        done_o,
    output logic        error_o
);

  localparam int unsigned SEQUENCE_W = 8;
  localparam int unsigned LANE_W = 3;

  typedef logic [SEQUENCE_W-1:0] sequence_t;

  typedef struct packed {
    logic [31:0] index;
    bx_buffer_status_t status;
    sequence_t target;
  } data_wait_t;

  typedef struct packed {
    logic [31:0] index;
    logic frame_end;
    sequence_t target;
  } status_wait_t;

  typedef struct packed {
    logic single;
    logic dump;
    logic [3:0] len;
    logic [LANE_W-1:0] lane;
    logic [31:0] value;
  } job_t;

  // Write sequence numbers: B responses return in order, all with ID 0
  // The address handshakes are counted apart from the issue count, because a response with no handshake before it
  // has no write to answer.
  sequence_t aw_count_q;
  sequence_t accepted_q;
  sequence_t b_count_q;
  logic      b_fire;
  logic      b_stray;
  logic      b_take;

  function automatic logic acknowledged(sequence_t responses, sequence_t target);
    sequence_t distance;
    distance = responses - target;
    return !distance[SEQUENCE_W-1];
  endfunction

  assign b_ready_o = rst_ni;
  assign b_fire = b_valid_i && b_ready_o;
  assign b_stray = (accepted_q == b_count_q);
  assign b_take = b_fire && !b_stray;
  assign error_o = b_fire && (b_i.resp[1] || b_stray);

  // Completion queues
  logic                                           data_wait_push;
  data_wait_t                                     data_wait_in;
  logic                                           data_wait_ready;
  logic                                           data_wait_valid;
  logic                                           data_wait_pop;
  data_wait_t                                     data_wait_head;
  logic         [  $clog2(DATA_WAIT_DEPTH+1)-1:0] data_wait_count;
  logic                                           status_wait_push;
  status_wait_t                                   status_wait_in;
  logic                                           status_wait_ready;
  logic                                           status_wait_valid;
  logic                                           status_wait_pop;
  status_wait_t                                   status_wait_head;
  logic         [$clog2(STATUS_WAIT_DEPTH+1)-1:0] status_wait_count;

  bx_fifo #(
      .item_t(data_wait_t),
      .DEPTH (DATA_WAIT_DEPTH)
  ) u_data_wait (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (data_wait_push),
      .in_ready_o (data_wait_ready),
      .in_item_i  (data_wait_in),
      .out_valid_o(data_wait_valid),
      .out_ready_i(data_wait_pop),
      .out_item_o (data_wait_head),
      .count_o    (data_wait_count)
  );

  bx_fifo #(
      .item_t(status_wait_t),
      .DEPTH (STATUS_WAIT_DEPTH)
  ) u_status_wait (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (status_wait_push),
      .in_ready_o (status_wait_ready),
      .in_item_i  (status_wait_in),
      .out_valid_o(status_wait_valid),
      .out_ready_i(status_wait_pop),
      .out_item_o (status_wait_head),
      .count_o    (status_wait_count)
  );

  // W jobs in AW order
  logic                           job_push;
  job_t                           job_in;
  logic                           job_ready;
  logic                           job_valid;
  logic                           job_pop;
  job_t                           job_head;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;

  bx_fifo #(
      .item_t(job_t),
      .DEPTH (JOB_DEPTH)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_push),
      .in_ready_o (job_ready),
      .in_item_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_item_o (job_head),
      .count_o    (job_count)
  );

  // Arbitrate the write address channel
  logic              aw_valid_q;
  bx_axi_ax_t        aw_q;
  logic              aw_load;
  logic              room;
  logic              issue_producer;
  logic              issue_status;
  logic              take_cmd;
  logic              issue_data;
  logic              issue_dump;
  sequence_t         aw_count_next;
  logic       [15:0] status_slot;
  // The status beat address drops the byte offset inside the beat
  /* verilator lint_off UNUSEDSIGNAL */
  bx_addr_t          status_address;
  /* verilator lint_on UNUSEDSIGNAL */

  assign aw_load = !aw_valid_q || aw_ready_i;
  assign room = aw_load && job_ready && (32'(sequence_t'(aw_count_q - b_count_q)) < OUTSTANDING);
  assign aw_count_next = aw_count_q + 1'b1;

  assign issue_producer = room && status_wait_valid && acknowledged(
      b_count_q, status_wait_head.target
  );
  assign issue_status = room && !issue_producer && data_wait_valid && status_wait_ready &&
      acknowledged(
      b_count_q, data_wait_head.target
  );
  assign take_cmd = cmd_valid_i && data_wait_ready && (!cmd_i.has_data ||
      (room && !issue_producer && !issue_status));
  assign issue_data = take_cmd && cmd_i.has_data;

  // Give the statistics dump the lowest priority, so list mode never waits for it
  assign issue_dump = dump_cmd_valid_i && room && !issue_producer && !issue_status && !take_cmd;
  assign dump_cmd_ready_o = issue_dump;

  assign status_slot = data_wait_head.index[15:0] & (ring_size_i - 16'd1);
  assign status_address = ring_base_i + {20'b0, status_slot, 4'b0};

  assign cmd_ready_o = take_cmd;
  assign status_wait_pop = issue_producer;
  assign data_wait_pop = issue_status;

  // A completion-only command waits for every write issued so far, which covers the data of its buffer.
  assign data_wait_push = take_cmd && cmd_i.buffer_end;
  assign data_wait_in.index = cmd_i.index;
  assign data_wait_in.status = cmd_i.status;
  assign data_wait_in.target = issue_data ? aw_count_next : aw_count_q;

  assign status_wait_push = issue_status;
  assign status_wait_in.index = data_wait_head.index;
  assign status_wait_in.frame_end = data_wait_head.status.frame_end;
  assign status_wait_in.target = aw_count_next;

  always_comb begin
    job_push = issue_producer || issue_status || issue_data || issue_dump;
    job_in   = '0;
    if (issue_producer) begin
      job_in.single = 1'b1;
      job_in.lane   = producer_address_i[4:2];
      job_in.value  = status_wait_head.index + 32'd1;
    end else if (issue_status) begin
      job_in.single = 1'b1;
      job_in.lane   = {data_wait_head.index[0], 2'b11};
      job_in.value  = data_wait_head.status;
    end else if (issue_dump) begin
      job_in.dump = 1'b1;
      job_in.len  = dump_cmd_len_i;
    end else begin
      job_in.len = cmd_i.len;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_count_q <= '0;
      accepted_q <= '0;
      b_count_q  <= '0;
    end else begin
      if (aw_load) begin
        aw_valid_q <= job_push;
      end
      if (job_push) begin
        aw_count_q <= aw_count_next;
      end
      if (aw_valid_q && aw_ready_i) begin
        accepted_q <= accepted_q + 1'b1;
      end
      if (b_take) begin
        b_count_q <= b_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_push) begin
      aw_q <= '0;
      aw_q.size <= AXI_SIZE_32B;
      aw_q.burst <= AXI_BURST_INCR;
      if (issue_producer) begin
        aw_q.addr <= {producer_address_i[AXI_ADDR_W-1:5], 5'b0};
      end else if (issue_status) begin
        aw_q.addr <= {status_address[AXI_ADDR_W-1:5], 5'b0};
      end else if (issue_dump) begin
        aw_q.addr <= {dump_cmd_address_i[AXI_ADDR_W-1:5], 5'b0};
        aw_q.len  <= 8'(dump_cmd_len_i);
      end else begin
        aw_q.addr <= {cmd_i.address, 5'b0};
        aw_q.len  <= 8'(cmd_i.len);
      end
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;

  // Producer index and frame done
  logic      [31:0] producer_q;
  logic             done_pending_q;
  sequence_t        done_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      producer_q <= '0;
      done_pending_q <= 1'b0;
      done_target_q <= '0;
    end else begin
      if (issue_producer) begin
        producer_q <= status_wait_head.index + 32'd1;
      end
      if (issue_producer && status_wait_head.frame_end) begin
        done_pending_q <= 1'b1;
        done_target_q  <= aw_count_next;
      end else if (done_o) begin
        done_pending_q <= 1'b0;
      end
    end
  end

  // Register the done pulse and the index shown outside
  // The pulse would be combinational from aw_ready_i, so both are delayed by one cycle, and
  // RING_PRODUCER and the BUFFER_DONE source still move in the same cycle.
  logic [31:0] producer_shown_q;
  logic        buffer_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      producer_shown_q <= '0;
      buffer_done_q <= 1'b0;
    end else begin
      producer_shown_q <= producer_q;
      buffer_done_q <= issue_producer;
    end
  end

  assign producer_o = producer_shown_q;

  // Dump done once the final dump burst has its response
  logic      dump_pending_q;
  sequence_t dump_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_pending_q <= 1'b0;
      dump_target_q  <= '0;
    end else begin
      if (issue_dump && dump_cmd_final_i) begin
        dump_pending_q <= 1'b1;
        dump_target_q  <= aw_count_next;
      end else if (dump_done_o) begin
        dump_pending_q <= 1'b0;
      end
    end
  end

  assign dump_done_o = dump_pending_q && acknowledged(b_count_q, dump_target_q);
  assign buffer_done_o = buffer_done_q;
  assign done_o = done_pending_q && acknowledged(b_count_q, done_target_q);

  // Write data
  logic            w_valid_q;
  bx_axi_w_t       w_q;
  logic            w_load;
  logic      [3:0] beat_q;
  logic            send_single;
  logic            send_beat;
  logic            last_beat;
  logic            source_valid;

  assign w_load = !w_valid_q || w_ready_i;
  assign send_single = w_load && job_valid && job_head.single;
  assign source_valid = job_head.dump ? dump_beat_valid_i : beat_valid_i;
  assign send_beat = w_load && job_valid && !job_head.single && source_valid;
  assign last_beat = (beat_q == job_head.len);
  assign job_pop = send_single || (send_beat && last_beat);
  assign beat_ready_o = send_beat && !job_head.dump;
  assign dump_beat_ready_o = send_beat && job_head.dump;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      beat_q <= '0;
    end else begin
      if (w_load) begin
        w_valid_q <= send_single || send_beat;
      end
      if (send_beat) begin
        beat_q <= last_beat ? '0 : beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_single) begin
      w_q.data <= AXI_DATA_W'(job_head.value) << (32 * job_head.lane);
      w_q.strb <= AXI_STRB_W'(4'hF) << (4 * job_head.lane);
      w_q.last <= 1'b1;
    end else if (send_beat) begin
      w_q.data <= job_head.dump ? dump_beat_data_i : beat_i;
      w_q.strb <= '1;
      w_q.last <= last_beat;
    end
  end

  assign w_valid_o = w_valid_q;
  assign w_o = w_q;

`ifndef SYNTHESIS
  AddressHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));
  DataHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));
  ResponseExpected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_take |-> aw_count_q != b_count_q);
  AddressesAccepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sequence_t'(aw_count_q - accepted_q) == sequence_t'(aw_valid_q));
  OutstandingBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(sequence_t'(aw_count_q - b_count_q)) <= OUTSTANDING);
  NoPageCrossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_data |-> 32'(cmd_i.address[6:0]) + 32'(cmd_i.len) < 128);
  DumpNoPageCrossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_dump |-> 32'(dump_cmd_address_i[11:5]) + 32'(dump_cmd_len_i) < 128);
  DumpOneFinal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_dump && dump_cmd_final_i |-> !dump_pending_q);
  DumpCommandHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dump_cmd_valid_i && !dump_cmd_ready_o |=> dump_cmd_valid_i && $stable(
      dump_cmd_address_i
  ) && $stable(
      dump_cmd_len_i
  ) && $stable(
      dump_cmd_final_i
  ));
  DumpBeatHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dump_beat_valid_i && !dump_beat_ready_o |=> dump_beat_valid_i && $stable(
      dump_beat_data_i
  ));
  OneIssue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(issue_producer && issue_status) && !(issue_data && (issue_producer || issue_status)) &&
      !(issue_dump && (issue_producer || issue_status || issue_data)));
  DataWaitAccepts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_wait_push |-> data_wait_ready);
  CompletionCounts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(data_wait_count) <= DATA_WAIT_DEPTH && 32'(status_wait_count) <= STATUS_WAIT_DEPTH &&
      32'(job_count) <= JOB_DEPTH);
  StatusWaitAccepts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_wait_push |-> status_wait_ready);

  // Cover points
  CoverWriteError :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error_o);
  CoverStrayResponse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_fire && b_stray);
  CoverStrayBesideAddress :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_fire && b_stray && aw_valid_q);
  CoverDumpIssue :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_dump);
  CoverDumpBesideRecords :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_dump && beat_valid_i);
  CoverOutstandingLimit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_load && job_ready && !room);
`endif

endmodule
