// Window row compare

module bx_row_compare #(
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT,
    localparam int unsigned DEPTH = CFG.window_depth,
    localparam int unsigned INDEX_WIDTH = bx_pkg::window_bits(CFG),
    localparam int unsigned COUNT_WIDTH = $clog2(CFG.window_depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                 req_valid_i,
    output logic                                 req_ready_o,
    input  bx_pkg::bx_single_t                   req_opener_i,
    input  logic               [INDEX_WIDTH-1:0] req_base_i,
    input  logic               [COUNT_WIDTH-1:0] req_first_i,
    input  logic               [COUNT_WIDTH-1:0] req_limit_i,
    input  logic                                 req_overflow_i,

    input bx_pkg::bx_single_t [DEPTH-1:0] entries_i,

    input logic [9:0] window_i,
    input logic [bx_pkg::MAX_LINKS-1:0][bx_pkg::MAX_LINKS-1:0] sector_accept_i,

    output logic                                 group_valid_o,
    input  logic                                 group_ready_i,
    output bx_pkg::bx_single_t                   group_opener_o,
    output logic               [INDEX_WIDTH-1:0] group_base_o,
    output logic               [COUNT_WIDTH-1:0] group_partners_o,
    output logic               [COUNT_WIDTH-1:0] group_accepted_o,
    output logic                                 group_overflow_o,
    output logic               [      DEPTH-1:0] group_accept_mask_o,
    output logic               [INDEX_WIDTH-1:0] group_winner_o
);

  import bx_pkg::*;

  // Energy-sum tree sizes
  localparam int unsigned TREE_WIDTH = 1 << INDEX_WIDTH;
  localparam int unsigned TREE_LEVELS = INDEX_WIDTH;
  localparam int unsigned FIRST_LEVELS = (TREE_LEVELS + 1) / 2;
  localparam int unsigned SECOND_LEVELS = TREE_LEVELS - FIRST_LEVELS;
  localparam int unsigned MID_WIDTH = TREE_WIDTH >> FIRST_LEVELS;
  localparam int unsigned SUM_WIDTH = ENERGY_W + 1;
  localparam int unsigned KEY_WIDTH = 1 + SUM_WIDTH + INDEX_WIDTH;
  localparam int unsigned WINDOW_WIDTH = 10;

  typedef logic [KEY_WIDTH-1:0] key_t;
  typedef key_t [TREE_WIDTH-1:0] key_array_t;

  // Logical position of a slot counted from base
  function automatic logic [INDEX_WIDTH-1:0] logical_index(logic [INDEX_WIDTH-1:0] slot,
                                                           logic [INDEX_WIDTH-1:0] base);
    logic [INDEX_WIDTH:0] offset;
    offset = {1'b0, slot} - {1'b0, base};
    if (offset[INDEX_WIDTH]) begin
      offset = offset + (INDEX_WIDTH + 1)'(DEPTH);
    end
    return offset[INDEX_WIDTH-1:0];
  endfunction

  // Slot of a logical position counted from base
  function automatic logic [INDEX_WIDTH-1:0] physical_index(logic [INDEX_WIDTH-1:0] position,
                                                            logic [INDEX_WIDTH-1:0] base);
    logic [INDEX_WIDTH:0] slot;
    slot = {1'b0, base} + {1'b0, position};
    if (slot >= (INDEX_WIDTH + 1)'(DEPTH)) begin
      slot = slot - (INDEX_WIDTH + 1)'(DEPTH);
    end
    return slot[INDEX_WIDTH-1:0];
  endfunction

  function automatic logic [COUNT_WIDTH-1:0] count_ones(logic [DEPTH-1:0] bits);
    logic [TREE_WIDTH-1:0][COUNT_WIDTH-1:0] sums;
    sums = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      sums[i] = COUNT_WIDTH'(bits[i]);
    end
    for (int unsigned level = 0; level < TREE_LEVELS; level++) begin
      for (int unsigned node = 0; node < (TREE_WIDTH >> (level + 1)); node++) begin
        sums[node] = sums[2*node] + sums[2*node+1];
      end
    end
    return sums[0];
  endfunction

  // Larger key wins, equal keys keep the left one
  function automatic key_array_t reduce_keys(key_array_t keys, int unsigned levels);
    key_array_t work;
    work = keys;
    for (int unsigned level = 0; level < levels; level++) begin
      for (int unsigned node = 0; node < (TREE_WIDTH >> (level + 1)); node++) begin
        work[node] = (work[2*node] >= work[2*node+1]) ? work[2*node] : work[2*node+1];
      end
    end
    return work;
  endfunction

  logic advance;

  logic s1_valid_q;
  bx_single_t s1_opener_q;
  logic [INDEX_WIDTH-1:0] s1_base_q;
  logic s1_overflow_q;
  logic [DEPTH-1:0] s1_hit_q;
  logic [MAX_LINKS-1:0] s1_accept_row_q;
  logic [DEPTH-1:0] hit;
  logic [MAX_LINKS-1:0] accept_row;

  logic s2_valid_q;
  bx_single_t s2_opener_q;
  logic [INDEX_WIDTH-1:0] s2_base_q;
  logic s2_overflow_q;
  logic [COUNT_WIDTH-1:0] s2_partners_q;
  logic [COUNT_WIDTH-1:0] s2_accepted_q;
  logic [DEPTH-1:0] s2_candidate_q;
  key_array_t s2_keys_q;
  logic [DEPTH-1:0] candidate;
  key_array_t keys;

  logic s3_valid_q;
  bx_single_t s3_opener_q;
  logic [INDEX_WIDTH-1:0] s3_base_q;
  logic s3_overflow_q;
  logic [COUNT_WIDTH-1:0] s3_partners_q;
  logic [COUNT_WIDTH-1:0] s3_accepted_q;
  logic [DEPTH-1:0] s3_mask_q;
  key_t [MID_WIDTH-1:0] s3_keys_q;
  key_array_t first_reduced;
  logic [DEPTH-1:0] logical_mask;

  key_array_t mid_keys;
  // The winner is named by its rank bits alone, so the other key bits are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  key_array_t second_reduced;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [INDEX_WIDTH-1:0] winner_rank;

  // Stall every stage together
  assign advance = !group_valid_o || group_ready_i;
  assign req_ready_o = advance;

  // Compare the opener against every slot
  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      bx_time_t difference;
      logic [INDEX_WIDTH-1:0] position;
      logic in_window;
      logic eligible;
      difference = entries_i[slot].timestamp - req_opener_i.timestamp;
      in_window = (difference[TIME_W-1:WINDOW_WIDTH] == '0) &&
          (difference[WINDOW_WIDTH-1:0] <= window_i);
      position = logical_index(INDEX_WIDTH'(slot), req_base_i);
      eligible = (COUNT_WIDTH'(position) >= req_first_i) && (COUNT_WIDTH'(position) < req_limit_i);
      hit[slot] = in_window && eligible;
    end
  end

  // Select the opener's acceptance row and column
  always_comb begin
    for (int unsigned partner = 0; partner < MAX_LINKS; partner++) begin
      accept_row[partner] = 1'b0;
      for (int unsigned opener = 0; opener < MAX_LINKS; opener++) begin
        if (req_opener_i.link == LINK_W'(opener)) begin
          accept_row[partner] = (partner >= opener) ? sector_accept_i[opener][partner] :
              sector_accept_i[partner][opener];
        end
      end
    end
  end

  // Apply acceptance and build energy keys
  always_comb begin
    keys = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      logic accepted;
      logic [SUM_WIDTH-1:0] energy_sum;
      logic [INDEX_WIDTH-1:0] rank;
      accepted = 1'b0;
      for (int unsigned link = 0; link < MAX_LINKS; link++) begin
        if (entries_i[slot].link == LINK_W'(link)) begin
          accepted = s1_accept_row_q[link];
        end
      end
      candidate[slot] = s1_hit_q[slot] && accepted;
      energy_sum = SUM_WIDTH'(s1_opener_q.energy) + SUM_WIDTH'(entries_i[slot].energy);
      rank = INDEX_WIDTH'(DEPTH - 1) - logical_index(INDEX_WIDTH'(slot), s1_base_q);
      if (candidate[slot]) begin
        keys[slot] = {1'b1, energy_sum, rank};
      end
    end
  end

  // Reduce the first tree levels and order the mask by position
  always_comb begin
    first_reduced = reduce_keys(s2_keys_q, FIRST_LEVELS);
    for (int unsigned position = 0; position < DEPTH; position++) begin
      logical_mask[position] = s2_candidate_q[physical_index(INDEX_WIDTH'(position), s2_base_q)];
    end
  end

  // Reduce the remaining levels
  always_comb begin
    mid_keys = '0;
    for (int unsigned node = 0; node < MID_WIDTH; node++) begin
      mid_keys[node] = s3_keys_q[node];
    end
    second_reduced = reduce_keys(mid_keys, SECOND_LEVELS);
    winner_rank = second_reduced[0][INDEX_WIDTH-1:0];
  end

  // Pipeline valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      group_valid_o <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= req_valid_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      group_valid_o <= s3_valid_q;
    end
  end

  // Pipeline data
  always_ff @(posedge clk_i) begin
    if (advance) begin
      s1_opener_q <= req_opener_i;
      s1_base_q <= req_base_i;
      s1_overflow_q <= req_overflow_i;
      s1_hit_q <= hit;
      s1_accept_row_q <= accept_row;

      s2_opener_q <= s1_opener_q;
      s2_base_q <= s1_base_q;
      s2_overflow_q <= s1_overflow_q;
      s2_partners_q <= count_ones(s1_hit_q);
      s2_accepted_q <= count_ones(candidate);
      s2_candidate_q <= candidate;
      s2_keys_q <= keys;

      s3_opener_q <= s2_opener_q;
      s3_base_q <= s2_base_q;
      s3_overflow_q <= s2_overflow_q;
      s3_partners_q <= s2_partners_q;
      s3_accepted_q <= s2_accepted_q;
      s3_mask_q <= logical_mask;
      for (int unsigned node = 0; node < MID_WIDTH; node++) begin
        s3_keys_q[node] <= first_reduced[node];
      end

      group_opener_o <= s3_opener_q;
      group_base_o <= s3_base_q;
      group_overflow_o <= s3_overflow_q;
      group_partners_o <= s3_partners_q;
      group_accepted_o <= s3_accepted_q;
      group_accept_mask_o <= s3_mask_q;
      group_winner_o <= INDEX_WIDTH'(DEPTH - 1) - winner_rank;
    end
  end

`ifndef SYNTHESIS
  GroupHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_valid_o && !group_ready_i |=> group_valid_o && $stable(
      group_opener_o
  ) && $stable(
      group_accept_mask_o
  ) && $stable(
      group_partners_o
  ));
  AcceptedWithinPartners :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_valid_o |-> group_accepted_o <= group_partners_o);
  MaskMatchesCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_valid_o |-> count_ones(
      group_accept_mask_o
  ) == group_accepted_o);
  WinnerAccepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_valid_o && group_accepted_o != '0 |-> group_accept_mask_o[group_winner_o]);

  // Cover points
  // Slot classes for the window covers
  logic [DEPTH-1:0] cover_edge;
  logic [DEPTH-1:0] cover_beyond;
  logic [DEPTH-1:0] cover_tie;
  logic [DEPTH-1:0] cover_epoch;
  logic [DEPTH-1:0] cover_wrap;
  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      bx_time_t distance;
      logic [INDEX_WIDTH-1:0] position;
      logic eligible;
      distance = entries_i[slot].timestamp - req_opener_i.timestamp;
      position = logical_index(INDEX_WIDTH'(slot), req_base_i);
      eligible = (COUNT_WIDTH'(position) >= req_first_i) && (COUNT_WIDTH'(position) < req_limit_i);
      cover_edge[slot] = eligible && (distance == TIME_W'(window_i));
      cover_beyond[slot] = eligible && (distance == TIME_W'(window_i) + TIME_W'(1));
      cover_tie[slot] = hit[slot] && (distance == '0) && (entries_i[slot].link != req_opener_i.link);
      cover_epoch[slot] = hit[slot] && (entries_i[slot].timestamp[TIME_W-1:STAMP_W] !=
          req_opener_i.timestamp[TIME_W-1:STAMP_W]);
      cover_wrap[slot] = hit[slot] && (entries_i[slot].timestamp < req_opener_i.timestamp);
    end
  end

  CoverWindowEdge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && req_ready_o && (|cover_edge));
  CoverJustBeyondEdge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && req_ready_o && (|cover_beyond));
  CoverIdenticalStamps :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && req_ready_o && (|cover_tie));
  CoverEpochInWindow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && req_ready_o && (|cover_epoch));
  CoverTimeWrapInWindow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && req_ready_o && (|cover_wrap));
  CoverGroupStall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) group_valid_o && !group_ready_i);
`endif

endmodule
