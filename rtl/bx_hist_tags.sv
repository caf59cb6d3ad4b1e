// Histogram cache tags and replacement

module bx_hist_tags #(
    parameter  int unsigned SETS   = 16,
    parameter  int unsigned WAYS   = 4,
    parameter  int unsigned LINE_W = 35,
    localparam int unsigned SET_W  = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned WAY_W  = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned SLOTS  = SETS * WAYS,
    localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup of one line in its set
    input  logic [LINE_W-1:0] lookup_line_i,
    output logic              hit_o,
    output logic [SLOT_W-1:0] hit_slot_o,
    output logic [SLOT_W-1:0] victim_slot_o,
    output logic              victim_valid_o,
    output logic [LINE_W-1:0] victim_line_o,

    // Updates at the lookup stage
    input logic touch_i,
    input logic install_i,

    // Flush sweep by slot
    input  logic              flush_i,
    input  logic [SLOT_W-1:0] flush_slot_i,
    output logic              flush_valid_o,
    output logic [LINE_W-1:0] flush_line_o
);

  localparam int unsigned TREE_W = (WAYS > 1) ? WAYS : 2;

  logic [ SLOTS-1:0]             valid_q;
  logic [ SLOTS-1:0][LINE_W-1:0] line_q;
  logic [  SETS-1:0][TREE_W-1:0] tree_q;

  logic [ SET_W-1:0]             set;
  logic [  WAYS-1:0]             way_hit;
  logic [  WAYS-1:0]             way_valid;
  logic [ WAY_W-1:0]             hit_way;
  logic [ WAY_W-1:0]             victim_way;
  logic [ WAY_W-1:0]             tree_way;
  logic                          any_invalid;
  logic [ WAY_W-1:0]             invalid_way;
  logic [ WAY_W-1:0]             touch_way;
  logic [TREE_W-1:0]             tree_next;

  // Slot of a way in the looked-up set
  function automatic logic [SLOT_W-1:0] slot_of(logic [SET_W-1:0] set_index, logic [WAY_W-1:0] way);
    return SLOT_W'(set_index) * SLOT_W'(WAYS) + SLOT_W'(way);
  endfunction

  assign set = (SETS > 1) ? SET_W'(lookup_line_i) : '0;

  // Compare the ways of the set
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      way_valid[w] = valid_q[slot_of(set, WAY_W'(w))];
      way_hit[w]   = way_valid[w] && (line_q[slot_of(set, WAY_W'(w))] == lookup_line_i);
    end
  end

  always_comb begin
    hit_way = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (way_hit[w]) begin
        hit_way = hit_way | WAY_W'(w);
      end
    end
  end

  assign hit_o = |way_hit;
  assign hit_slot_o = slot_of(set, hit_way);

  // Pick an invalid way first, else the pseudo-LRU way
  always_comb begin
    any_invalid = 1'b0;
    invalid_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!way_valid[w]) begin
        any_invalid = 1'b1;
        invalid_way = WAY_W'(w);
      end
    end
  end

  // Walk the tree, whose node bits point at the colder half
  always_comb begin
    int unsigned node;
    node = 1;
    tree_way = '0;
    for (int unsigned level = 0; level < $clog2(WAYS); level++) begin
      tree_way = WAY_W'({tree_way, tree_q[set][node]});
      node = 2 * node + int'(tree_q[set][node]);
    end
  end

  assign victim_way = any_invalid ? invalid_way : tree_way;
  assign victim_slot_o = slot_of(set, victim_way);
  assign victim_valid_o = way_valid[victim_way];
  assign victim_line_o = line_q[victim_slot_o];

  // Point every node on the path away from the used way
  assign touch_way = install_i ? victim_way : hit_way;

  always_comb begin
    int unsigned node;
    logic        direction;
    node = 1;
    tree_next = tree_q[set];
    for (int unsigned level = 0; level < $clog2(WAYS); level++) begin
      direction = touch_way[$clog2(WAYS)-1-level];
      tree_next[node] = !direction;
      node = 2 * node + int'(direction);
    end
  end

  assign flush_valid_o = valid_q[flush_slot_i];
  assign flush_line_o  = line_q[flush_slot_i];

  // Valid bits and replacement state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tree_q  <= '0;
    end else begin
      if (install_i) begin
        valid_q[victim_slot_o] <= 1'b1;
      end
      if (flush_i) begin
        valid_q[flush_slot_i] <= 1'b0;
      end
      if (touch_i || install_i) begin
        tree_q[set] <= tree_next;
      end
    end
  end

  // Tags
  always_ff @(posedge clk_i) begin
    if (install_i) begin
      line_q[victim_slot_o] <= lookup_line_i;
    end
  end

`ifndef SYNTHESIS
  OneHit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(way_hit));
  InstallMiss :
  assert property (@(posedge clk_i) disable iff (!rst_ni) install_i |-> !hit_o);
  OneUpdate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(install_i && flush_i) && !(touch_i && install_i));

  // Cover points
  CoverEvictValid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) install_i && victim_valid_o);
  CoverFlushValid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush_i && flush_valid_o);
`endif

endmodule
