// Window engine output tail

module bx_engine_tail #(
    parameter bx_pkg::bx_cfg_t CFG = bx_pkg::BX_CFG_DEFAULT,
    parameter bx_pkg::bx_class_e PAIR_CLASS = bx_pkg::CLASS_PROMPT,
    parameter int unsigned SETTLE_CYCLES = 0,
    parameter int unsigned COUNTERS = 6,
    parameter bit MARKER_CHECK = 1'b1,
    localparam int unsigned DEPTH = CFG.window_depth,
    localparam int unsigned INDEX_WIDTH = bx_pkg::window_bits(CFG),
    localparam int unsigned COUNT_WIDTH = $clog2(CFG.window_depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                    staged_valid_i,
    input  bx_pkg::bx_single_item_t staged_item_i,
    output logic                    frame_take_o,
    output logic                    inside_o,

    input  logic                                 req_valid_i,
    output logic                                 req_ready_o,
    input  bx_pkg::bx_single_t                   req_opener_i,
    input  logic               [INDEX_WIDTH-1:0] req_base_i,
    input  logic               [COUNT_WIDTH-1:0] req_first_i,
    input  logic               [COUNT_WIDTH-1:0] req_limit_i,
    input  logic                                 req_overflow_i,
    output logic                                 retire_o,

    input bx_pkg::bx_single_t [DEPTH-1:0] entries_i,
    input logic held_empty_i,
    input bx_pkg::bx_time_t floor_i,
    input logic floor_valid_i,
    input logic drop_event_i,

    input logic               [                  9:0]                        window_i,
    input bx_pkg::bx_policy_e                                                policy_i,
    input logic               [bx_pkg::MAX_LINKS-1:0][bx_pkg::MAX_LINKS-1:0] sector_accept_i,

    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output bx_pkg::bx_pair_item_t out_item_o,

    output bx_pkg::bx_counter_t [COUNTERS-1:0] counters_o,
    input  logic                               counter_clear_i
);

  import bx_pkg::*;

  localparam int unsigned COUNTER_GROUPS = 0;
  localparam int unsigned COUNTER_PAIRS = 1;
  localparam int unsigned COUNTER_MULTIPLES = 2;
  localparam int unsigned COUNTER_REJECTS = 3;
  localparam int unsigned COUNTER_OVERFLOWS = 4;
  localparam int unsigned GROUP_COUNTERS = 5;

  // Group pipeline and expander
  logic group_valid;
  logic group_ready;
  bx_single_t group_opener;
  logic [INDEX_WIDTH-1:0] group_base;
  logic [COUNT_WIDTH-1:0] group_partners;
  logic [COUNT_WIDTH-1:0] group_accepted;
  logic group_overflow;
  logic [DEPTH-1:0] group_accept_mask;
  logic [INDEX_WIDTH-1:0] group_winner;
  logic pair_valid;
  logic pair_ready;
  bx_pair_item_t pair_item;
  logic group_found;
  logic multiple_found;
  logic overflow_found;
  logic [COUNT_WIDTH-1:0] rejects_found;

  // Frame items and markers
  logic staged_frame;
  logic inside_q;
  logic drained;
  logic settled;
  logic marker_due;
  logic marker_write;
  logic frame_write;
  logic marker_sent_q;
  bx_time_t marker_floor_q;

  // Output queue and counters
  logic queue_valid;
  logic queue_ready;
  bx_pair_item_t queue_item;
  logic [1:0] queue_count;
  logic pair_sent;
  logic group_event;
  logic multiple_event;
  logic overflow_event;
  logic [COUNT_WIDTH-1:0] reject_count;
  logic pair_out;
  bx_counter_t [GROUP_COUNTERS-1:0] counters_q;

  // Compare the opener against the buffer
  bx_row_compare #(
      .CFG(CFG)
  ) u_row_compare (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (req_valid_i),
      .req_ready_o        (req_ready_o),
      .req_opener_i       (req_opener_i),
      .req_base_i         (req_base_i),
      .req_first_i        (req_first_i),
      .req_limit_i        (req_limit_i),
      .req_overflow_i     (req_overflow_i),
      .entries_i          (entries_i),
      .window_i           (window_i),
      .sector_accept_i    (sector_accept_i),
      .group_valid_o      (group_valid),
      .group_ready_i      (group_ready),
      .group_opener_o     (group_opener),
      .group_base_o       (group_base),
      .group_partners_o   (group_partners),
      .group_accepted_o   (group_accepted),
      .group_overflow_o   (group_overflow),
      .group_accept_mask_o(group_accept_mask),
      .group_winner_o     (group_winner)
  );

  // Expand the group into pairs
  bx_expander #(
      .CFG       (CFG),
      .PAIR_CLASS(PAIR_CLASS)
  ) u_expander (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .policy_i           (policy_i),
      .group_valid_i      (group_valid),
      .group_ready_o      (group_ready),
      .group_opener_i     (group_opener),
      .group_base_i       (group_base),
      .group_partners_i   (group_partners),
      .group_accepted_i   (group_accepted),
      .group_overflow_i   (group_overflow),
      .group_accept_mask_i(group_accept_mask),
      .group_winner_i     (group_winner),
      .entries_i          (entries_i),
      .pair_valid_o       (pair_valid),
      .pair_ready_i       (pair_ready),
      .pair_item_o        (pair_item),
      .retire_o           (retire_o),
      .group_event_o      (group_found),
      .multiple_event_o   (multiple_found),
      .overflow_event_o   (overflow_found),
      .reject_count_o     (rejects_found)
  );

  assign staged_frame = staged_valid_i && ((staged_item_i.kind == ITEM_OPEN) ||
      (staged_item_i.kind == ITEM_CLOSE));

  // Track the frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= 1'b0;
    end else if (frame_write) begin
      inside_q <= (staged_item_i.kind == ITEM_OPEN);
    end
  end

  assign inside_o = inside_q;

  // Hold frame items until the engine has drained
  assign drained  = held_empty_i && !pair_valid;

  if (SETTLE_CYCLES == 0) begin : g_no_settle
    assign settled = drained;
  end else begin : g_settle
    localparam int unsigned SETTLE_WIDTH = $clog2(SETTLE_CYCLES + 1);

    logic [SETTLE_WIDTH-1:0] settle_q;

    // Count idle cycles after the last pair, so the final floor marker leaves first
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        settle_q <= SETTLE_WIDTH'(SETTLE_CYCLES);
      end else if (!drained || (staged_valid_i && !staged_frame)) begin
        settle_q <= '0;
      end else if (settle_q != SETTLE_WIDTH'(SETTLE_CYCLES)) begin
        settle_q <= settle_q + 1'b1;
      end
    end

    assign settled = drained && (settle_q == SETTLE_WIDTH'(SETTLE_CYCLES));
  end

  // Merge pairs, markers and frame items into the output queue
  assign marker_due = inside_q && floor_valid_i && (!marker_sent_q || (floor_i != marker_floor_q));
  assign pair_ready = queue_ready;
  assign marker_write = queue_ready && !pair_valid && marker_due;
  assign frame_write = queue_ready && staged_frame && settled && !marker_due;
  assign frame_take_o = frame_write;

  always_comb begin
    queue_item = '0;
    queue_item.pair_class = PAIR_CLASS;
    if (pair_valid) begin
      queue_item = pair_item;
    end else if (marker_due) begin
      queue_item.kind = ITEM_MARKER;
      queue_item.event_time = floor_i;
    end else begin
      queue_item.kind = staged_item_i.kind;
      queue_item.event_time = staged_item_i.single.timestamp;
      queue_item.first = staged_item_i.single;
    end
  end

  assign queue_valid = pair_valid || marker_write || frame_write;

  // Start every frame with a fresh marker
  // The first marker of a frame goes out even when it repeats the last one of the frame before.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_sent_q  <= 1'b0;
      marker_floor_q <= '0;
    end else if (frame_write) begin
      marker_sent_q <= 1'b0;
    end else if (marker_write) begin
      marker_sent_q  <= 1'b1;
      marker_floor_q <= floor_i;
    end
  end

  bx_fifo #(
      .item_t(bx_pair_item_t),
      .DEPTH (2)
  ) u_output_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (queue_valid),
      .in_ready_o (queue_ready),
      .in_item_i  (queue_item),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_item_o (out_item_o),
      .count_o    (queue_count)
  );

  // Register the counted events
  // The events settle late behind the output queue ready and out_ready_i, so they are counted a
  // cycle later. The clear leaves these registers alone, so an event already in them is counted
  // after the clear.
  assign pair_sent = out_valid_o && out_ready_i && (out_item_o.kind == ITEM_SINGLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_event <= 1'b0;
      pair_out <= 1'b0;
      multiple_event <= 1'b0;
      reject_count <= '0;
      overflow_event <= 1'b0;
    end else begin
      group_event <= group_found;
      pair_out <= pair_sent;
      multiple_event <= multiple_found;
      reject_count <= rejects_found;
      overflow_event <= overflow_found;
    end
  end

  // Count group outcomes and pairs sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_q <= '0;
    end else if (counter_clear_i) begin
      counters_q <= '0;
    end else begin
      counters_q[COUNTER_GROUPS] <= counters_q[COUNTER_GROUPS] + COUNTER_W'(group_event);
      counters_q[COUNTER_PAIRS] <= counters_q[COUNTER_PAIRS] + COUNTER_W'(pair_out);
      counters_q[COUNTER_MULTIPLES] <= counters_q[COUNTER_MULTIPLES] + COUNTER_W'(multiple_event);
      counters_q[COUNTER_REJECTS] <= counters_q[COUNTER_REJECTS] + COUNTER_W'(reject_count);
      counters_q[COUNTER_OVERFLOWS] <= counters_q[COUNTER_OVERFLOWS] + COUNTER_W'(overflow_event);
    end
  end

  // Count dropped copies after the group counters
  if (COUNTERS > GROUP_COUNTERS) begin : g_drops
    bx_counter_t drops_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drops_q <= '0;
      end else if (counter_clear_i) begin
        drops_q <= '0;
      end else begin
        drops_q <= drops_q + COUNTER_W'(drop_event_i);
      end
    end

    assign counters_o = {drops_q, counters_q};
  end else begin : g_no_drops
    assign counters_o = counters_q;

`ifndef SYNTHESIS
    DropsCounted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !drop_event_i);
`endif
  end

`ifndef SYNTHESIS
  // Count the requests taken and not yet retired
  int unsigned requests_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requests_open_q <= 0;
    end else begin
      requests_open_q <= requests_open_q + 32'(req_valid_i && req_ready_o) - 32'(retire_o);
    end
  end

  // Check the marker order in serial order
  // An engine whose output floor can jump 2^47 LSB or more in one cycle clears MARKER_CHECK and
  // checks the order on its own unbounded line.
  if (MARKER_CHECK) begin : g_marker_check
    // Track the floor movement since the last marker was written
    // The marker check skips the last marker once the floor has moved 2^46 LSB past it, because pairs or a held output
    // can keep markers back while the floor moves 2^47 LSB or more, and the next marker then reads as earlier.
    localparam bx_time_t CHECK_AGE_LIMIT = bx_time_t'(1) << (TIME_W - 2);

    logic     check_floor_valid_q;
    bx_time_t check_floor_before_q;
    bx_time_t check_floor_step;
    bx_time_t check_marker_age_q;
    bx_time_t check_marker_age;
    logic     check_marker_recent;

    // Add a forward step and saturate at the limit
    function automatic bx_time_t check_grown(bx_time_t age, bx_time_t step);
      if (step[TIME_W-1] || (age >= CHECK_AGE_LIMIT)) begin
        return age;
      end
      return (age + step >= CHECK_AGE_LIMIT) ? CHECK_AGE_LIMIT : age + step;
    endfunction

    assign check_floor_step = (check_floor_valid_q && floor_valid_i) ? floor_i - check_floor_before_q : '0;
    assign check_marker_age = check_grown(check_marker_age_q, check_floor_step);
    assign check_marker_recent = check_marker_age < CHECK_AGE_LIMIT;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        check_floor_valid_q  <= 1'b0;
        check_floor_before_q <= '0;
        check_marker_age_q   <= '0;
      end else begin
        check_floor_valid_q  <= floor_valid_i;
        check_floor_before_q <= floor_i;
        check_marker_age_q   <= marker_write ? '0 : check_marker_age;
      end
    end

    MarkerFloorRises :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        marker_write && marker_sent_q && check_marker_recent |-> !time_before(
        floor_i, marker_floor_q
    ));
  end

  OutputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_item_o
  ));
  QueueBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count <= 2'd2);
  FrameItemsDrained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_write |-> (requests_open_q == 0) && !(req_valid_i && req_ready_o));
  PairsInsideFrame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_valid |-> inside_q);
  PairAtFloor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_valid |-> floor_valid_i && !time_before(
      pair_item.event_time, floor_i
  ));
  FloorRestartsAtOpen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_write && (staged_item_i.kind == ITEM_OPEN) |=> !floor_valid_i);

  // Cover points
  CoverOutputStall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o && !out_ready_i && (queue_count == 2'd2));
  CoverRepeatedFirstMarker :
  cover property (@(posedge clk_i) disable iff (!rst_ni) marker_write && !marker_sent_q && (floor_i == marker_floor_q));
  CoverFirstMarkerBehind :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      marker_write && !marker_sent_q && time_before(
      floor_i, marker_floor_q
  ));
`endif

endmodule
