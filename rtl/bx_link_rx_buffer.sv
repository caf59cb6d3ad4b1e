// Link receive buffer

module bx_link_rx_buffer
  import bx_link_rx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Write side
    input  logic         store_i,
    input  bx_rx_entry_t store_entry_i,
    input  logic         commit_i,
    input  logic         rollback_i,
    output logic         full_o,

    // Read stage
    input  logic         advance_i,
    output logic         out_valid_o,
    output bx_rx_entry_t out_entry_o
);

  localparam int unsigned DEPTH = RX_BUFFER_DEPTH;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned POINTER_W = INDEX_W + 1;

  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] commit_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [POINTER_W-1:0] release_pointer_q;
  logic [POINTER_W-1:0] unread;
  logic [POINTER_W-1:0] used;
  logic                 fetch;
  logic                 out_valid_q;
  logic [          1:0] stages_valid_q;
  logic                 release_slot;

  // Count uncommitted words too, because a packet is written before its trailer is checked. Keep a slot until its
  // word leaves the time stages, so that the words waiting behind a held output are exactly a full buffer.
  assign unread = write_pointer_q - read_pointer_q;
  assign used   = write_pointer_q - release_pointer_q;
  assign full_o = (used == POINTER_W'(DEPTH)) || (store_i && (used == POINTER_W'(DEPTH - 1)));

  // Read only committed words, and only when the pipeline moves
  assign fetch  = advance_i && enable_i && (read_pointer_q != commit_pointer_q);

  // Free a slot as its word leaves the last time stage
  assign release_slot = advance_i && enable_i && stages_valid_q[1];

  // Move the pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q   <= '0;
      commit_pointer_q  <= '0;
      read_pointer_q    <= '0;
      release_pointer_q <= '0;
    end else if (!enable_i) begin
      write_pointer_q   <= '0;
      commit_pointer_q  <= '0;
      read_pointer_q    <= '0;
      release_pointer_q <= '0;
    end else begin
      if (rollback_i) begin
        write_pointer_q <= commit_pointer_q;
      end else if (store_i) begin
        write_pointer_q <= write_pointer_q + POINTER_W'(1);
      end
      if (commit_i) begin
        commit_pointer_q <= write_pointer_q;
      end
      if (fetch) begin
        read_pointer_q <= read_pointer_q + POINTER_W'(1);
      end
      if (release_slot) begin
        release_pointer_q <= release_pointer_q + POINTER_W'(1);
      end
    end
  end

  // Store the words
  // The RAM output register is the read stage. A stall holds read_i low and the wrapper keeps the
  // last word on rdata_o, so no skid register is needed behind it.
  bx_ram_1r1w #(
      .WIDTH($bits(bx_rx_entry_t)),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i          (clk_i),
      .write_i        (store_i),
      .write_address_i(write_pointer_q[INDEX_W-1:0]),
      .wdata_i        (store_entry_i),
      .read_i         (fetch),
      .read_address_i (read_pointer_q[INDEX_W-1:0]),
      .rdata_o        (out_entry_o)
  );

  // Track the read stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (!enable_i) begin
      out_valid_q <= 1'b0;
    end else if (advance_i) begin
      out_valid_q <= fetch;
    end
  end

  // Follow the words through the two time stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stages_valid_q <= '0;
    end else if (!enable_i) begin
      stages_valid_q <= '0;
    end else if (advance_i) begin
      stages_valid_q <= {stages_valid_q[0], out_valid_q};
    end
  end

  assign out_valid_o = out_valid_q;

`ifndef SYNTHESIS
  // Count the open packet's words independently of the commit pointer
  logic [POINTER_W-1:0] unchecked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unchecked_q <= '0;
    end else if (!enable_i || commit_i || rollback_i) begin
      unchecked_q <= '0;
    end else if (store_i) begin
      unchecked_q <= unchecked_q + POINTER_W'(1);
    end
  end

  // Remember the last write for the read-after-write check
  logic               stored_q;
  logic [INDEX_W-1:0] stored_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= 1'b0;
      stored_index_q <= '0;
    end else begin
      stored_q <= store_i;
      stored_index_q <= write_pointer_q[INDEX_W-1:0];
    end
  end

  // Count the stored words from the handshakes
  int unsigned words_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_held_q <= 0;
    end else if (!enable_i) begin
      words_held_q <= 0;
    end else begin
      words_held_q <= words_held_q + 32'(store_i) - 32'(release_slot) - (rollback_i ? 32'(unchecked_q) : 0);
    end
  end

  BufferNoOverflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_i |-> used < POINTER_W'(DEPTH));
  BufferNoUnderflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch |-> unread != '0);
  ReleaseOnlyReadWords :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_slot |-> release_pointer_q != read_pointer_q);
  ReadyLowOnlyWhenFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable_i |-> full_o == (words_held_q + 32'(store_i) >= DEPTH));
  CommitInsideBuffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (commit_pointer_q - read_pointer_q) <= unread);
  StoreAndRollbackApart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_i && rollback_i));
  StoreAndCommitApart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_i && commit_i));
  ReadOnlyCheckedWords :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch |-> unread > unchecked_q);
  ReadNeverMeetsWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_i && fetch |-> write_pointer_q[INDEX_W-1:0] != read_pointer_q[INDEX_W-1:0]);
  ReadAfterWriteSettled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch |-> !(stored_q && (stored_index_q == read_pointer_q[INDEX_W-1:0])));
  ReadStageHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && !advance_i && enable_i |=> out_valid_q && $stable(
      out_entry_o
  ));
`endif

endmodule
