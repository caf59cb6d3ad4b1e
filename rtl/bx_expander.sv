// Coincidence pair expander

module bx_expander #(
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT,
    parameter bx_pkg::bx_class_e PAIR_CLASS = bx_pkg::CLASS_PROMPT,
    localparam int unsigned DEPTH = CFG.window_depth,
    localparam int unsigned INDEX_WIDTH = bx_pkg::window_bits(CFG),
    localparam int unsigned COUNT_WIDTH = $clog2(CFG.window_depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input bx_pkg::bx_policy_e policy_i,

    input  logic                                 group_valid_i,
    output logic                                 group_ready_o,
    input  bx_pkg::bx_single_t                   group_opener_i,
    input  logic               [INDEX_WIDTH-1:0] group_base_i,
    input  logic               [COUNT_WIDTH-1:0] group_partners_i,
    input  logic               [COUNT_WIDTH-1:0] group_accepted_i,
    input  logic                                 group_overflow_i,
    input  logic               [      DEPTH-1:0] group_accept_mask_i,
    input  logic               [INDEX_WIDTH-1:0] group_winner_i,

    input bx_pkg::bx_single_t [DEPTH-1:0] entries_i,

    output logic                  pair_valid_o,
    input  logic                  pair_ready_i,
    output bx_pkg::bx_pair_item_t pair_item_o,

    output logic                   retire_o,
    output logic                   group_event_o,
    output logic                   multiple_event_o,
    output logic                   overflow_event_o,
    output logic [COUNT_WIDTH-1:0] reject_count_o
);

  import bx_pkg::*;

  logic load;
  logic overflow;
  logic multiple;
  logic single_partner;
  logic [DEPTH-1:0] emit_mask;

  logic current_valid_q;
  bx_single_t current_opener_q;
  logic [INDEX_WIDTH-1:0] current_base_q;
  logic [DEPTH-1:0] current_mask_q;

  logic [DEPTH-1:0] lowest;
  logic [INDEX_WIDTH-1:0] position;
  logic [INDEX_WIDTH:0] slot_sum;
  logic [INDEX_WIDTH-1:0] slot;
  logic last_pair;
  logic pair_taken;
  logic done;

  // Classify the incoming group
  assign overflow = group_overflow_i || (group_partners_i >= COUNT_WIDTH'(DEPTH));
  assign multiple = !overflow && (group_partners_i >= COUNT_WIDTH'(2));
  assign single_partner = (group_partners_i == COUNT_WIDTH'(1));

  // Choose the pairs to emit
  always_comb begin
    emit_mask = '0;
    if (overflow || (multiple && (policy_i == POLICY_DISCARD))) begin
      emit_mask = '0;
    end else if (multiple && (policy_i == POLICY_HIGHEST)) begin
      if (group_accepted_i != '0) begin
        emit_mask[group_winner_i] = 1'b1;
      end
    end else begin
      emit_mask = group_accept_mask_i;
    end
  end

  // Pick the earliest partner left
  always_comb begin
    lowest   = current_mask_q & (~current_mask_q + 1'b1);
    position = '0;
    for (int unsigned bit_index = 0; bit_index < DEPTH; bit_index++) begin
      if (lowest[bit_index]) begin
        position = INDEX_WIDTH'(bit_index);
      end
    end
    slot_sum = {1'b0, current_base_q} + {1'b0, position};
    if (slot_sum >= (INDEX_WIDTH + 1)'(DEPTH)) begin
      slot_sum = slot_sum - (INDEX_WIDTH + 1)'(DEPTH);
    end
    slot = slot_sum[INDEX_WIDTH-1:0];
  end

  // Form the pair
  always_comb begin
    pair_item_o = '0;
    pair_item_o.kind = ITEM_SINGLE;
    pair_item_o.pair_class = PAIR_CLASS;
    pair_item_o.event_time = current_opener_q.timestamp;
    pair_item_o.first = current_opener_q;
    pair_item_o.second = entries_i[slot];
  end

  assign pair_valid_o = current_valid_q && (current_mask_q != '0);
  assign pair_taken = pair_valid_o && pair_ready_i;
  assign last_pair = (current_mask_q & (current_mask_q - 1'b1)) == '0;
  assign done = current_valid_q && ((current_mask_q == '0) || (last_pair && pair_ready_i));
  assign group_ready_o = !current_valid_q || done;
  assign load = group_valid_i && group_ready_o;
  assign retire_o = done;

  // Count group outcomes on load
  assign group_event_o = load && (overflow || (group_partners_i != '0));
  assign multiple_event_o = load && multiple;
  assign overflow_event_o = load && overflow;
  assign reject_count_o = (load && !overflow && (single_partner ||
      (multiple && (policy_i != POLICY_DISCARD)))) ? group_partners_i - group_accepted_i : '0;

  // Hold the group being expanded
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      current_mask_q  <= '0;
    end else if (load) begin
      current_valid_q <= 1'b1;
      current_mask_q  <= emit_mask;
    end else begin
      if (done) begin
        current_valid_q <= 1'b0;
      end
      if (pair_taken) begin
        current_mask_q <= current_mask_q & ~lowest;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      current_opener_q <= group_opener_i;
      current_base_q   <= group_base_i;
    end
  end

`ifndef SYNTHESIS
  // Count the groups taken and the pairs the current one still owes
  int unsigned groups_held_q;
  int unsigned pairs_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      groups_held_q <= 0;
      pairs_owed_q  <= 0;
    end else begin
      groups_held_q <= groups_held_q + 32'(load) - 32'(retire_o);
      if (load) begin
        pairs_owed_q <= $countones(emit_mask);
      end else if (pair_taken) begin
        pairs_owed_q <= pairs_owed_q - 1;
      end
    end
  end

  PairHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_valid_o && !pair_ready_i |=> pair_valid_o && $stable(
      pair_item_o
  ));
  RetireOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_o |-> (groups_held_q == 1) && (pairs_owed_q == 32'(pair_taken)));
  RejectsBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reject_count_o <= group_partners_i);

  // Cover points
  CoverTakeAllMultiple :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load && multiple && (policy_i == bx_pkg::POLICY_TAKE_ALL));
  CoverDiscardMultiple :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load && multiple && (policy_i == bx_pkg::POLICY_DISCARD));
  CoverHighestMultiple :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load && multiple && (policy_i == bx_pkg::POLICY_HIGHEST));
  CoverGroupOverflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load && overflow);
  CoverSectorReject :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load && single_partner && (group_accepted_i == '0));
`endif

endmodule
