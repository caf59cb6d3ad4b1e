// Histogram table invariants

module hist_structure #(
    parameter int unsigned SETS = 16,
    parameter int unsigned WAYS = 4,
    parameter int unsigned MSHRS = 32,
    parameter int unsigned PENDING_DEPTH = 32,
    parameter int unsigned WRITE_DEPTH = 4
) (
    input logic clk_i
);

  // The instance reaches the block (u_hist) and its merge check (u_check) by upward name rather than through ports,
  // so it must be placed beside them.

  localparam int unsigned SLOTS = SETS * WAYS;
  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int unsigned RING_DEPTH = WRITE_DEPTH - 1;
  localparam int unsigned PENDING_INDEX_W = (PENDING_DEPTH > 1) ? $clog2(PENDING_DEPTH) : 1;

  // Operation, state and phase codes of the block
  localparam logic [1:0] LOOKUP_NONE = 2'd0;
  localparam logic [1:0] LOOKUP_REFILL = 2'd2;
  localparam logic [1:0] LOOKUP_FLUSH = 2'd3;
  localparam logic [1:0] MSHR_FREE = 2'd0;
  localparam logic [1:0] MSHR_HELD = 2'd1;
  localparam logic [1:0] PHASE_RUN = 2'd0;
  localparam logic [1:0] PHASE_FLUSH = 2'd2;
  localparam logic [1:0] PHASE_FINISH = 2'd3;

  logic mshr_count;
  logic mshr_lines;
  logic mshr_held;
  logic mshr_issued;
  logic refill_line;
  logic tag_sets;
  logic pending_table;
  logic pending_lines;
  logic lookup_writes_back;
  logic credits;
  logic pending_writes;
  logic queue_state;
  logic write_halves;
  logic phase_state;
  logic done_state;
  logic stage_kinds;

  assign lookup_writes_back = (u_hist.u_lookup.lookup_kind_q == LOOKUP_REFILL)
      || (u_hist.u_lookup.lookup_kind_q == LOOKUP_FLUSH);

  always_comb begin
    int unsigned free_count;
    int unsigned position;
    int unsigned responses;
    int unsigned queued;
    int unsigned updates;
    int unsigned accesses;

    // Count free MSHRs, and check the line of every busy one
    free_count = 0;
    mshr_lines = 1'b1;
    mshr_held = 1'b1;
    mshr_issued = 1'b1;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      if (u_hist.u_lookup.u_mshr.state_q[m] == MSHR_FREE) begin
        free_count++;
      end else begin
        for (int unsigned n = m + 1; n < MSHRS; n++) begin
          if ((u_hist.u_lookup.u_mshr.state_q[n] != MSHR_FREE)
              && (u_hist.u_lookup.u_mshr.line_q[n] == u_hist.u_lookup.u_mshr.line_q[m])) begin
            mshr_lines = 1'b0;
          end
        end
        for (int unsigned s = 0; s < SLOTS; s++) begin
          if (u_hist.u_lookup.u_tags.valid_q[s]
              && (u_hist.u_lookup.u_tags.line_q[s] == u_hist.u_lookup.u_mshr.line_q[m])) begin
            mshr_lines = 1'b0;
          end
        end
      end

      // A held MSHR waits on the write-back of its own line, and an issued one on none
      if ((u_hist.u_lookup.u_mshr.state_q[m] == MSHR_HELD)
          && (!u_hist.u_lookup.u_pending.valid_q[u_hist.u_lookup.u_mshr.wait_index_q[m]]
          || (u_hist.u_lookup.u_pending.line_q[u_hist.u_lookup.u_mshr.wait_index_q[m]]
          != u_hist.u_lookup.u_mshr.line_q[m]))) begin
        mshr_held = 1'b0;
      end
      if (u_hist.u_lookup.u_mshr.state_q[m][1]) begin
        for (int unsigned p = 0; p < PENDING_DEPTH; p++) begin
          if (u_hist.u_lookup.u_pending.valid_q[p]
              && (u_hist.u_lookup.u_pending.line_q[p] == u_hist.u_lookup.u_mshr.line_q[m])) begin
            mshr_issued = 1'b0;
          end
        end
      end
    end
    mshr_count = (u_hist.u_lookup.u_mshr.free_count_q == free_count);

    // Check the tags, each line once and in its own set
    tag_sets = 1'b1;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (u_hist.u_lookup.u_tags.valid_q[s] && (SETS > 1)
          && (SET_W'(u_hist.u_lookup.u_tags.line_q[s]) != SET_W'(s / WAYS))) begin
        tag_sets = 1'b0;
      end
      for (int unsigned r = s + 1; r < SLOTS; r++) begin
        if (u_hist.u_lookup.u_tags.valid_q[s] && u_hist.u_lookup.u_tags.valid_q[r]
            && (u_hist.u_lookup.u_tags.line_q[s] == u_hist.u_lookup.u_tags.line_q[r])) begin
          tag_sets = 1'b0;
        end
      end
    end

    // Check the pending table, a run of entries from its head with each line once and none cached
    pending_table = (u_hist.u_lookup.u_pending.count_q <= PENDING_DEPTH)
        && (u_hist.u_lookup.u_pending.tail_q == PENDING_INDEX_W'((u_hist.u_lookup.u_pending.head_q
        + u_hist.u_lookup.u_pending.count_q) % PENDING_DEPTH));
    for (int unsigned k = 0; k < PENDING_DEPTH; k++) begin
      if (u_hist.u_lookup.u_pending.valid_q[(u_hist.u_lookup.u_pending.head_q + k) % PENDING_DEPTH]
          != (k < u_hist.u_lookup.u_pending.count_q)) begin
        pending_table = 1'b0;
      end
    end
    pending_lines = 1'b1;
    for (int unsigned p = 0; p < PENDING_DEPTH; p++) begin
      for (int unsigned q = p + 1; q < PENDING_DEPTH; q++) begin
        if (u_hist.u_lookup.u_pending.valid_q[p] && u_hist.u_lookup.u_pending.valid_q[q]
            && (u_hist.u_lookup.u_pending.line_q[p] == u_hist.u_lookup.u_pending.line_q[q])) begin
          pending_lines = 1'b0;
        end
      end
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (u_hist.u_lookup.u_pending.valid_q[p] && u_hist.u_lookup.u_tags.valid_q[s]
            && (u_hist.u_lookup.u_pending.line_q[p] == u_hist.u_lookup.u_tags.line_q[s])) begin
          pending_lines = 1'b0;
        end
      end
    end

    // Count the write-backs of each place, oldest first
    responses = 32'(u_hist.response_valid_q) + 32'(u_check.writes_out_q);
    queued = 32'(u_hist.u_write.u_write_queue.count_q);
    updates = 32'(u_hist.write_push);
    accesses = 32'(((u_hist.access_kind == bx_hist_pkg::RAM_REFILL) || (u_hist.access_kind == bx_hist_pkg::RAM_FLUSH))
        && u_hist.access_write_back);

    // Check the credits against every write-back admitted to the lookup stage
    credits = (32'(u_hist.u_lookup.u_pending.count_q) + 32'(lookup_writes_back) <= PENDING_DEPTH)
        && (queued + updates + accesses + 32'(lookup_writes_back) <= WRITE_DEPTH);

    // Match the pending entries to the responses due, the queue, the update stage and the access stage
    pending_writes = (32'(u_hist.u_lookup.u_pending.count_q) == responses + queued + updates + accesses)
        && (32'(u_hist.unanswered_q) == 32'(u_check.writes_out_q))
        && (u_hist.u_access.update_write_back_q == u_hist.write_push) && (32'(u_hist.access_write_back) == accesses);
    for (int unsigned k = 0; k < WRITE_DEPTH; k++) begin
      position = (u_hist.u_lookup.u_pending.head_q + responses + k) % PENDING_DEPTH;
      if ((k == 0) && (k < queued)
          && (u_hist.u_lookup.u_pending.line_q[position] != u_hist.u_write.u_write_queue.head_q.line)) begin
        pending_writes = 1'b0;
      end
      if ((k > 0) && (k < queued) && (u_hist.u_lookup.u_pending.line_q[position]
          != u_hist.u_write.u_write_queue.ring_q[(u_hist.u_write.u_write_queue.read_pointer_q + k - 1)
          % RING_DEPTH].line)) begin
        pending_writes = 1'b0;
      end
    end
    position = (u_hist.u_lookup.u_pending.head_q + responses + queued) % PENDING_DEPTH;
    if ((updates != 0) && (u_hist.u_lookup.u_pending.line_q[position] != u_hist.write_push_line)) begin
      pending_writes = 1'b0;
    end
    position = (u_hist.u_lookup.u_pending.head_q + responses + queued + updates) % PENDING_DEPTH;
    if ((accesses != 0) && (u_hist.u_lookup.u_pending.line_q[position] != u_hist.access_victim)) begin
      pending_writes = 1'b0;
    end

    // Check the write queue registers and the halves of a write sent apart
    queue_state = (u_hist.u_write.u_write_queue.count_q <= WRITE_DEPTH)
        && (u_hist.u_write.u_write_queue.head_valid_q == (u_hist.u_write.u_write_queue.count_q != 0))
        && (u_hist.u_write.u_write_queue.full_q == (u_hist.u_write.u_write_queue.count_q == WRITE_DEPTH))
        && (u_hist.u_write.u_write_queue.read_pointer_q < RING_DEPTH)
        && (u_hist.u_write.u_write_queue.write_pointer_q == (u_hist.u_write.u_write_queue.read_pointer_q
        + ((u_hist.u_write.u_write_queue.count_q == 0) ? 0 : u_hist.u_write.u_write_queue.count_q - 1))
        % RING_DEPTH);
    write_halves = (u_check.address_ahead_q == u_hist.u_write.address_done_q)
        && (u_check.data_ahead_q == u_hist.u_write.data_done_q)
        && !(u_hist.u_write.address_done_q && u_hist.u_write.data_done_q)
        && (!(u_hist.u_write.address_done_q || u_hist.u_write.data_done_q)
        || u_hist.u_write.u_write_queue.head_valid_q);

    // Check the flush sweep, which runs with every MSHR free and clears the slots in order
    phase_state = (u_hist.sweep_q <= SLOTS);
    if ((u_hist.phase_q == PHASE_FLUSH) || (u_hist.phase_q == PHASE_FINISH)) begin
      if (free_count != MSHRS) begin
        phase_state = 1'b0;
      end
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (u_hist.u_lookup.u_tags.valid_q[s] && ((u_hist.phase_q == PHASE_FINISH) || ((s < u_hist.sweep_q)
            && !((u_hist.u_lookup.lookup_kind_q == LOOKUP_FLUSH) && (u_hist.u_lookup.lookup_slot_q == s))))) begin
          phase_state = 1'b0;
        end
      end
    end
  end

  // A refill carries the line of its MSHR
  assign refill_line = (u_hist.u_lookup.lookup_kind_q != LOOKUP_REFILL)
      || (u_hist.u_lookup.u_mshr.line_q[u_hist.u_lookup.lookup_mshr_q] == u_hist.u_lookup.lookup_line_q);

  // A frame ends with every table, queue and stage empty
  assign done_state = !u_hist.done_q || ((u_hist.phase_q == PHASE_RUN)
      && (u_hist.u_lookup.u_mshr.free_count_q == MSHRS) && (u_hist.u_lookup.u_tags.valid_q == '0)
      && (u_hist.u_lookup.u_pending.count_q == '0) && (u_hist.u_write.u_write_queue.count_q == '0)
      && (u_hist.u_lookup.lookup_kind_q == LOOKUP_NONE) && (u_hist.access_kind == bx_hist_pkg::RAM_NONE)
      && (u_hist.update_kind == bx_hist_pkg::RAM_NONE) && !u_hist.response_valid_q && (u_check.writes_out_q == '0)
      && (u_check.reads_out_q == '0) && !u_hist.u_lookup.u_mshr.read_valid_q);

  assign stage_kinds = (u_hist.access_kind <= bx_hist_pkg::RAM_FLUSH)
      && (u_hist.update_kind <= bx_hist_pkg::RAM_FLUSH);

  MshrFreeCount :
  assert property (@(posedge clk_i) u_check.unchecked || mshr_count);
  MshrLinesOnce :
  assert property (@(posedge clk_i) u_check.unchecked || mshr_lines);
  MshrHeldOnWriteBack :
  assert property (@(posedge clk_i) u_check.unchecked || mshr_held);
  MshrIssuedAfterWriteBack :
  assert property (@(posedge clk_i) u_check.unchecked || mshr_issued);
  RefillLine :
  assert property (@(posedge clk_i) u_check.unchecked || refill_line);
  TagsInSet :
  assert property (@(posedge clk_i) u_check.unchecked || tag_sets);
  PendingRun :
  assert property (@(posedge clk_i) u_check.unchecked || pending_table);
  PendingLinesOnce :
  assert property (@(posedge clk_i) u_check.unchecked || pending_lines);
  WriteCredits :
  assert property (@(posedge clk_i) u_check.unchecked || credits);
  PendingWrites :
  assert property (@(posedge clk_i) u_check.unchecked || pending_writes);
  WriteQueueState :
  assert property (@(posedge clk_i) u_check.unchecked || queue_state);
  WriteHalves :
  assert property (@(posedge clk_i) u_check.unchecked || write_halves);
  FlushSweep :
  assert property (@(posedge clk_i) u_check.unchecked || phase_state);
  DoneEmpty :
  assert property (@(posedge clk_i) u_check.unchecked || done_state);
  StageKinds :
  assert property (@(posedge clk_i) u_check.unchecked || stage_kinds);

endmodule
