// Delay line of copies

module bx_delay_line #(
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      write_i,
    input  bx_pkg::bx_single_t        write_single_i,
    input  logic               [16:0] delay_i,
    output logic                      drop_o,

    input bx_pkg::bx_time_t       floor_i,
    input logic                   floor_valid_i,
    input logic             [9:0] window_i,

    output logic               head_valid_o,
    output logic               head_decided_o,
    output logic               head_open_o,
    output bx_pkg::bx_single_t head_copy_o,
    input  logic               pop_i,

    output logic empty_o
);

  import bx_pkg::*;

  localparam int unsigned LINE_DEPTH = CFG.delay_depth;
  localparam int unsigned BANK_DEPTH = LINE_DEPTH / 2;
  localparam int unsigned POINTER_WIDTH = delay_bits(CFG);
  localparam int unsigned BANK_ADDRESS_WIDTH = POINTER_WIDTH - 1;
  localparam int unsigned OCCUPANCY_WIDTH = POINTER_WIDTH + 1;
  localparam int unsigned PREFETCH_DEPTH = CFG.window_depth + 4;
  localparam int unsigned SLOT_WIDTH = $clog2(PREFETCH_DEPTH);
  localparam int unsigned PREFETCH_COUNT_WIDTH = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned HELD_WIDTH = $clog2(LINE_DEPTH + PREFETCH_DEPTH + 1);
  localparam logic [SLOT_WIDTH-1:0] LAST_SLOT = SLOT_WIDTH'(PREFETCH_DEPTH - 1);
  localparam int unsigned COPY_WIDTH = $bits(bx_single_t);
  localparam int unsigned WINDOW_WIDTH = 10;
  localparam int unsigned BANKS = 2;

  // Later time beyond the window of an earlier one
  function automatic logic beyond_window(bx_time_t opener, bx_time_t later, logic [9:0] window);
    bx_time_t difference;
    difference = later - opener;
    return !difference[TIME_W-1] &&
        ((difference[TIME_W-2:WINDOW_WIDTH] != '0) || (difference[WINDOW_WIDTH-1:0] > window));
  endfunction

  function automatic logic [SLOT_WIDTH-1:0] next_slot(logic [SLOT_WIDTH-1:0] slot);
    return (slot == LAST_SLOT) ? '0 : slot + 1'b1;
  endfunction

  // Occupancy
  logic accept;
  logic ram_room;
  logic [OCCUPANCY_WIDTH-1:0] waiting_q;
  logic [HELD_WIDTH-1:0] held_q;

  // Write stage
  bx_single_t delayed_copy;
  logic stage_valid_q;
  bx_single_t stage_copy_q;
  logic [POINTER_WIDTH-1:0] write_pointer_q;

  // Read side
  logic [OCCUPANCY_WIDTH-1:0] stored_q;
  logic [POINTER_WIDTH-1:0] read_pointer_q;
  logic read;
  logic read_pending_q;
  logic read_bank_q;
  logic bank_conflict;
  logic prefetch_room;

  // Banks
  logic [BANKS-1:0] bank_request;
  logic [BANKS-1:0] bank_write;
  logic [BANKS-1:0][BANK_ADDRESS_WIDTH-1:0] bank_address;
  logic [BANKS-1:0][COPY_WIDTH-1:0] bank_rdata;

  // Prefetch buffer
  bx_single_t [PREFETCH_DEPTH-1:0] prefetch_q;
  logic [SLOT_WIDTH-1:0] prefetch_read_q;
  logic [SLOT_WIDTH-1:0] prefetch_write_q;
  logic [PREFETCH_COUNT_WIDTH-1:0] prefetch_count_q;

  // Decisions
  logic [SLOT_WIDTH-1:0] decide_slot_q;
  logic [PREFETCH_COUNT_WIDTH-1:0] decided_q;
  logic candidate_valid;
  logic closing;
  logic leave;
  logic pop_decided;

  // Passed copies
  bx_time_t newest_closing_q;
  logic floor_passes_all;
  logic [OCCUPANCY_WIDTH-1:0] passed_q;

  // Accept a copy while fewer than LINE_DEPTH wait to be decided
  // A decided copy leaves the count but waits in the prefetch buffer until the engine takes it.
  // Copies held beyond LINE_DEPTH come only from originals that the engine keeps for a held copy,
  // so there are at most window_depth of them. The prefetch buffer takes them with four to spare,
  // and the RAM room test never drops a copy.
  assign ram_room = (stored_q + OCCUPANCY_WIDTH'(stage_valid_q)) < OCCUPANCY_WIDTH'(LINE_DEPTH);
  assign accept   = write_i && (waiting_q != OCCUPANCY_WIDTH'(LINE_DEPTH)) && ram_room;
  assign drop_o   = write_i && !accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      held_q <= '0;
    end else begin
      waiting_q <= waiting_q + OCCUPANCY_WIDTH'(accept) - OCCUPANCY_WIDTH'(leave);
      held_q <= held_q + HELD_WIDTH'(accept) - HELD_WIDTH'(pop_i);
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
  assign prefetch_room = (prefetch_count_q + PREFETCH_COUNT_WIDTH'(read_pending_q)) <
      PREFETCH_COUNT_WIDTH'(PREFETCH_DEPTH);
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
      stored_q <= stored_q + OCCUPANCY_WIDTH'(stage_valid_q) - OCCUPANCY_WIDTH'(read);
      read_pending_q <= read;
      read_bank_q <= read_pointer_q[0];
    end
  end

  // Alternate copies between an even and an odd bank
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_write[bank] = stage_valid_q && (write_pointer_q[0] == 1'(bank));
    assign bank_request[bank] = bank_write[bank] || (read && (read_pointer_q[0] == 1'(bank)));
    assign bank_address[bank] = bank_write[bank] ? write_pointer_q[POINTER_WIDTH-1:1] :
        read_pointer_q[POINTER_WIDTH-1:1];

    bx_ram_sp #(
        .WIDTH(COPY_WIDTH),
        .DEPTH(BANK_DEPTH)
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
        prefetch_write_q <= next_slot(prefetch_write_q);
      end
      if (pop_i) begin
        prefetch_read_q <= next_slot(prefetch_read_q);
      end
      prefetch_count_q <= prefetch_count_q + PREFETCH_COUNT_WIDTH'(read_pending_q) -
          PREFETCH_COUNT_WIDTH'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < PREFETCH_DEPTH; slot++) begin
      if (read_pending_q && (prefetch_write_q == SLOT_WIDTH'(slot))) begin
        prefetch_q[slot] <= bx_single_t'(bank_rdata[read_bank_q]);
      end
    end
  end

  // Keep the closing time of the newest copy written
  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      newest_closing_q <= stage_copy_q.timestamp + TIME_W'(window_i);
    end
  end

  // Count the undecided copies whose windows the floor has passed
  // The floor is tested against the newest closing time in every cycle, so a held output cannot
  // age the compare. Each copy not counted closes within DELAY + W of the next, so the oldest one
  // stays within delay_depth + window_depth + 4 such spans of the floor.
  assign floor_passes_all = floor_valid_i && time_before(newest_closing_q, floor_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else if (floor_passes_all) begin
      passed_q <= waiting_q - OCCUPANCY_WIDTH'(stage_valid_q) - OCCUPANCY_WIDTH'(leave);
    end else if (leave && (passed_q != '0)) begin
      passed_q <= passed_q - 1'b1;
    end
  end

  // Decide the oldest undecided copy once the input floor has passed its window
  // A head taken undecided, on overflow or at a frame item, also leaves the waiting count here.
  assign candidate_valid = (decided_q != prefetch_count_q);
  assign closing = candidate_valid && ((passed_q != '0) || floor_passes_all || (floor_valid_i &&
      beyond_window(prefetch_q[decide_slot_q].timestamp, floor_i, window_i)));
  assign leave = closing || (pop_i && (decided_q == '0));
  assign pop_decided = pop_i && ((decided_q != '0) || closing);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_slot_q <= '0;
      decided_q <= '0;
    end else begin
      if (leave) begin
        decide_slot_q <= next_slot(decide_slot_q);
      end
      decided_q <= decided_q + PREFETCH_COUNT_WIDTH'(closing) - PREFETCH_COUNT_WIDTH'(pop_decided);
    end
  end

  // Expose the oldest copy
  assign head_valid_o = (prefetch_count_q != '0);
  assign head_decided_o = (decided_q != '0);
  assign head_open_o = head_valid_o && (decided_q == '0) && !closing;
  assign head_copy_o = prefetch_q[prefetch_read_q];
  assign empty_o = (held_q == '0);

  if ((LINE_DEPTH < 4) || (LINE_DEPTH != (1 << POINTER_WIDTH))) begin : g_depth_check
    $error("bx_delay_line needs a power-of-two delay_depth of at least 4");
  end

`ifndef SYNTHESIS
  PopNeedsHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);
  WaitingInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting_q <= OCCUPANCY_WIDTH'(LINE_DEPTH));
  StoredInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stored_q + OCCUPANCY_WIDTH'(stage_valid_q) <= OCCUPANCY_WIDTH'(LINE_DEPTH));
  PrefetchInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prefetch_count_q <= PREFETCH_COUNT_WIDTH'(PREFETCH_DEPTH));
  DecidedInPrefetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decided_q <= prefetch_count_q);
  PartsAddUp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q == HELD_WIDTH'(stored_q) + HELD_WIDTH'(stage_valid_q) + HELD_WIDTH'(read_pending_q) +
      HELD_WIDTH'(prefetch_count_q));
  HeldSplits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q == HELD_WIDTH'(waiting_q) + HELD_WIDTH'(decided_q));
  DecideSlotFollows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(decide_slot_q) == (32'(prefetch_read_q) + 32'(decided_q)) % PREFETCH_DEPTH);
  OneAccessPerBank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read |-> !(stage_valid_q && (write_pointer_q[0] == read_pointer_q[0])));
  PassedWithinWaiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) passed_q <= waiting_q);
  DropOnlyWhenWaitingFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_o |-> waiting_q == OCCUPANCY_WIDTH'(LINE_DEPTH));

  // Cover points
  CoverLineFull :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_o);
  CoverBankConflict :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bank_conflict && (stored_q != '0));
  CoverFloorPassesLine :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      floor_passes_all && (waiting_q > OCCUPANCY_WIDTH'(stage_valid_q) + OCCUPANCY_WIDTH'(1)));
  CoverDecidedBehindHeld :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_i && (decided_q > PREFETCH_COUNT_WIDTH'(1)) && (held_q >= HELD_WIDTH'(LINE_DEPTH)));
`endif

endmodule
