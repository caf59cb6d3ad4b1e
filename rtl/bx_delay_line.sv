// Delay line of copies

module bx_delay_line #(
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT,
    localparam int unsigned PrefetchDepth = 4,
    localparam int unsigned PrefetchIndexWidth = $clog2(PrefetchDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      write_i,
    input  bx_pkg::bx_single_t        write_single_i,
    input  logic               [16:0] delay_i,
    output logic                      drop_o,

    output logic                                        head_valid_o,
    output bx_pkg::bx_single_t                          head_copy_o,
    output logic                                        next_valid_o,
    output bx_pkg::bx_time_t                            next_time_o,
    output logic               [PrefetchIndexWidth-1:0] head_index_o,
    input  logic                                        pop_i,

    output logic empty_o
);

  import bx_pkg::*;

  localparam int unsigned LineDepth = CFG.delay_depth;
  localparam int unsigned BankDepth = LineDepth / 2;
  localparam int unsigned PointerWidth = delay_bits(CFG);
  localparam int unsigned BankAddressWidth = PointerWidth - 1;
  localparam int unsigned OccupancyWidth = PointerWidth + 1;
  localparam int unsigned PrefetchCountWidth = $clog2(PrefetchDepth + 1);
  localparam int unsigned CopyWidth = $bits(bx_single_t);
  localparam int unsigned Banks = 2;

  // Occupancy
  logic accept;
  logic [OccupancyWidth-1:0] occupancy_q;

  // Write stage
  bx_single_t delayed_copy;
  logic stage_valid_q;
  bx_single_t stage_copy_q;
  logic [PointerWidth-1:0] write_pointer_q;

  // Read side
  logic [OccupancyWidth-1:0] stored_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic read;
  logic read_pending_q;
  logic read_bank_q;
  logic bank_conflict;
  logic prefetch_room;

  // Banks
  logic [Banks-1:0] bank_request;
  logic [Banks-1:0] bank_write;
  logic [Banks-1:0][BankAddressWidth-1:0] bank_address;
  logic [Banks-1:0][CopyWidth-1:0] bank_rdata;

  // Prefetch buffer
  bx_single_t [PrefetchDepth-1:0] prefetch_q;
  logic [PrefetchIndexWidth-1:0] prefetch_read_q;
  logic [PrefetchIndexWidth-1:0] prefetch_write_q;
  logic [PrefetchCountWidth-1:0] prefetch_count_q;

  // Count every copy from acceptance until it is popped
  assign accept = write_i && (occupancy_q != OccupancyWidth'(LineDepth));
  assign drop_o = write_i && !accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + OccupancyWidth'(accept) - OccupancyWidth'(pop_i);
    end
  end

  // Stage the copy with its delayed time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= accept;
    end
  end

  always_comb begin
    delayed_copy = write_single_i;
    delayed_copy.timestamp = write_single_i.timestamp + TIME_W'(delay_i);
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      stage_copy_q <= delayed_copy;
    end
  end

  // Read the oldest stored copy when its bank is not being written
  // Writes always win the bank, so the original stream never waits. After one conflict the
  // two pointers sit on opposite banks while both run every cycle.
  assign bank_conflict = stage_valid_q && (write_pointer_q[0] == read_pointer_q[0]);
  assign prefetch_room = (prefetch_count_q + PrefetchCountWidth'(read_pending_q)) <
      PrefetchCountWidth'(PrefetchDepth);
  assign read = (stored_q != '0) && prefetch_room && !bank_conflict;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      stored_q <= '0;
      read_pending_q <= 1'b0;
      read_bank_q <= 1'b0;
    end else begin
      if (stage_valid_q) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (read) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      stored_q <= stored_q + OccupancyWidth'(stage_valid_q) - OccupancyWidth'(read);
      read_pending_q <= read;
      read_bank_q <= read_pointer_q[0];
    end
  end

  // Alternate copies between an even and an odd bank
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign bank_write[bank] = stage_valid_q && (write_pointer_q[0] == 1'(bank));
    assign bank_request[bank] = bank_write[bank] || (read && (read_pointer_q[0] == 1'(bank)));
    assign bank_address[bank] = bank_write[bank] ? write_pointer_q[PointerWidth-1:1] :
        read_pointer_q[PointerWidth-1:1];

    bx_ram_sp #(
        .WIDTH(CopyWidth),
        .DEPTH(BankDepth)
    ) u_ram (
        .clk_i    (clk_i),
        .req_i    (bank_request[bank]),
        .write_i  (bank_write[bank]),
        .address_i(bank_address[bank]),
        .wdata_i  (stage_copy_q),
        .rdata_o  (bank_rdata[bank])
    );
  end

  // Move read data into the prefetch buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_read_q  <= '0;
      prefetch_write_q <= '0;
      prefetch_count_q <= '0;
    end else begin
      if (read_pending_q) begin
        prefetch_write_q <= prefetch_write_q + 1'b1;
      end
      if (pop_i) begin
        prefetch_read_q <= prefetch_read_q + 1'b1;
      end
      prefetch_count_q <= prefetch_count_q + PrefetchCountWidth'(read_pending_q) -
          PrefetchCountWidth'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < PrefetchDepth; slot++) begin
      if (read_pending_q && (prefetch_write_q == PrefetchIndexWidth'(slot))) begin
        prefetch_q[slot] <= bx_single_t'(bank_rdata[read_bank_q]);
      end
    end
  end

  // Expose the two oldest copies
  assign head_valid_o = (prefetch_count_q != '0);
  assign next_valid_o = (prefetch_count_q >= PrefetchCountWidth'(2));
  assign head_copy_o = prefetch_q[prefetch_read_q];
  assign next_time_o = prefetch_q[prefetch_read_q+1'b1].timestamp;
  assign head_index_o = prefetch_read_q;
  assign empty_o = (occupancy_q == '0);

  if ((LineDepth < 4) || (LineDepth != (1 << PointerWidth))) begin : g_depth_check
    $error("bx_delay_line needs a power-of-two delay_depth of at least 4");
  end

`ifndef SYNTHESIS
  PopNeedsHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);
  OccupancyInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      occupancy_q <= OccupancyWidth'(LineDepth));
  StoredWithinOccupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stored_q <= occupancy_q);
  PrefetchInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prefetch_count_q <= PrefetchCountWidth'(PrefetchDepth));
  PartsAddUp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      occupancy_q == stored_q + OccupancyWidth'(stage_valid_q) + OccupancyWidth'(read_pending_q) +
      OccupancyWidth'(prefetch_count_q));
  OneAccessPerBank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read |-> !(stage_valid_q && (write_pointer_q[0] == read_pointer_q[0])));
  DropOnlyWhenFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_o |-> occupancy_q == OccupancyWidth'(LineDepth));

  // Cover points
  CoverLineFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_o);
  CoverBankConflict :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bank_conflict && (stored_q != '0));
`endif

endmodule
