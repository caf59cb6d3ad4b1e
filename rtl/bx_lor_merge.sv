// Prompt and delayed pair merge

module bx_lor_merge
  import bx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic          prompt_valid_i,
    output logic          prompt_ready_o,
    input  bx_pair_item_t prompt_item_i,

    input  logic          delayed_valid_i,
    output logic          delayed_ready_o,
    input  bx_pair_item_t delayed_item_i,

    input logic hold_pairs_i,

    output logic          out_valid_o,
    input  logic          out_ready_i,
    output bx_pair_item_t out_item_o
);

  // Decode the heads
  logic prompt_pair;
  logic prompt_marker;
  logic prompt_open;
  logic prompt_close;
  logic delayed_pair;
  logic delayed_marker;
  logic delayed_open;
  logic delayed_close;

  assign prompt_pair = prompt_valid_i && (prompt_item_i.kind == ITEM_SINGLE);
  assign prompt_marker = prompt_valid_i && (prompt_item_i.kind == ITEM_MARKER);
  assign prompt_open = prompt_valid_i && (prompt_item_i.kind == ITEM_OPEN);
  assign prompt_close = prompt_valid_i && (prompt_item_i.kind == ITEM_CLOSE);
  assign delayed_pair = delayed_valid_i && (delayed_item_i.kind == ITEM_SINGLE);
  assign delayed_marker = delayed_valid_i && (delayed_item_i.kind == ITEM_MARKER);
  assign delayed_open = delayed_valid_i && (delayed_item_i.kind == ITEM_OPEN);
  assign delayed_close = delayed_valid_i && (delayed_item_i.kind == ITEM_CLOSE);

  // Keep the floors
  logic          in_frame_q;
  bx_time_t      open_time_q;
  logic          prompt_known_q;
  logic          delayed_known_q;
  bx_time_t      prompt_floor_q;
  bx_time_t      delayed_floor_q;
  logic          candidate_valid_q;
  bx_time_t      candidate_q;
  logic          last_valid_q;
  logic          moved_q;
  logic          out_valid_q;
  bx_pair_item_t out_item_q;

  // Bound each side
  // A side whose head is OPEN or CLOSE waits for the other side, so it can emit nothing before it.
  logic          prompt_infinite;
  logic          delayed_infinite;
  logic          prompt_known;
  logic          delayed_known;
  bx_time_t      prompt_bound;
  bx_time_t      delayed_bound;
  logic          delayed_first;

  assign prompt_infinite = prompt_open || prompt_close;
  assign delayed_infinite = delayed_open || delayed_close;
  assign prompt_known = prompt_pair || prompt_marker || prompt_known_q;
  assign delayed_known = delayed_pair || delayed_marker || delayed_known_q;
  assign prompt_bound = (prompt_pair || prompt_marker) ? prompt_item_i.event_time : prompt_floor_q;
  assign delayed_bound = (delayed_pair || delayed_marker) ? delayed_item_i.event_time : delayed_floor_q;

  // Order the bounds
  // Every time of a frame lies less than 2^48 after the frame open, so the bounds are ordered by their elapsed times
  // since the open, which can be 2^47 or more apart. A time below the open has wrapped, and three compares of the raw
  // times stand in for the two subtractions, to keep the order path short.
  logic prompt_wrapped;
  logic delayed_wrapped;
  logic delayed_below;

  assign prompt_wrapped = prompt_bound < open_time_q;
  assign delayed_wrapped = delayed_bound < open_time_q;
  assign delayed_below = delayed_bound < prompt_bound;
  assign delayed_first = (prompt_wrapped == delayed_wrapped) ? delayed_below : prompt_wrapped;

  // Choose the output
  logic emit_free;
  logic open_go;
  logic close_go;
  logic prompt_go;
  logic delayed_go;
  logic marker_go;
  logic marker_moved;

  assign emit_free = !out_valid_q || out_ready_i;
  assign open_go = emit_free && prompt_open && delayed_open;
  assign close_go = emit_free && prompt_close && delayed_close;
  assign prompt_go = emit_free && !hold_pairs_i && prompt_pair &&
      (delayed_infinite || (delayed_known && !delayed_first));
  assign delayed_go = emit_free && !hold_pairs_i && delayed_pair && !prompt_go &&
      (prompt_infinite || (prompt_known && delayed_first));
  assign marker_moved = !last_valid_q || moved_q;
  assign marker_go = emit_free && in_frame_q && candidate_valid_q && marker_moved &&
      !open_go && !close_go && !prompt_go && !delayed_go;

  // Pop the inputs
  assign prompt_ready_o = prompt_go || open_go || close_go || prompt_marker;
  assign delayed_ready_o = delayed_go || open_go || close_go || delayed_marker;

  // Choose the merged floor
  // In a frame the elapsed time of the merged floor only rises and stays below 2^48, so any change is a move. The move
  // is flagged in its own cycle, because the floor can run 2^47 or more past the last marker while the output is held.
  logic     candidate_delayed;
  bx_time_t candidate_next;
  logic     candidate_changes;

  assign candidate_delayed = prompt_infinite || (!delayed_infinite && delayed_first);
  assign candidate_next = candidate_delayed ? delayed_bound : prompt_bound;

  // Compare both bounds ahead of the choice, off the order path
  assign candidate_changes = candidate_delayed ? (delayed_bound != candidate_q) : (prompt_bound != candidate_q);

  // Build the output item
  bx_pair_item_t next_item;

  always_comb begin
    next_item = '0;
    next_item.pair_class = CLASS_PROMPT;
    if (prompt_go) begin
      next_item = prompt_item_i;
      next_item.pair_class = CLASS_PROMPT;
    end else if (delayed_go) begin
      next_item = delayed_item_i;
      next_item.pair_class = CLASS_DELAYED;
    end else if (open_go || close_go) begin
      next_item.kind = prompt_item_i.kind;
      next_item.event_time = prompt_item_i.event_time;
    end else begin
      next_item.kind = ITEM_MARKER;
      next_item.event_time = candidate_q;
    end
  end

  // Update the frame and floor state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      open_time_q <= '0;
      prompt_known_q <= 1'b0;
      delayed_known_q <= 1'b0;
      prompt_floor_q <= '0;
      delayed_floor_q <= '0;
      candidate_valid_q <= 1'b0;
      candidate_q <= '0;
      last_valid_q <= 1'b0;
      moved_q <= 1'b0;
    end else begin
      if (open_go) begin
        in_frame_q <= 1'b1;
        open_time_q <= prompt_item_i.event_time;
      end else if (close_go) begin
        in_frame_q <= 1'b0;
      end

      // Start both floors at the frame open
      // Every item of the frame is at or after the open, so the floors can be ordered before either input has one.
      if (open_go) begin
        prompt_known_q <= 1'b0;
        prompt_floor_q <= prompt_item_i.event_time;
      end else if (prompt_go || prompt_marker) begin
        prompt_known_q <= 1'b1;
        prompt_floor_q <= prompt_item_i.event_time;
      end

      if (open_go) begin
        delayed_known_q <= 1'b0;
        delayed_floor_q <= prompt_item_i.event_time;
      end else if (delayed_go || delayed_marker) begin
        delayed_known_q <= 1'b1;
        delayed_floor_q <= delayed_item_i.event_time;
      end

      // Register the merged floor
      candidate_valid_q <= in_frame_q && !open_go && !close_go &&
          (prompt_known || prompt_infinite) && (delayed_known || delayed_infinite) &&
          !(prompt_infinite && delayed_infinite);
      candidate_q <= candidate_next;

      if (open_go) begin
        last_valid_q <= 1'b0;
      end else if (marker_go) begin
        last_valid_q <= 1'b1;
      end

      // Flag a move since the last marker
      if (marker_go) begin
        moved_q <= candidate_changes;
      end else begin
        moved_q <= moved_q || candidate_changes;
      end
    end
  end

  // Register the output
  logic any_go;

  assign any_go = open_go || close_go || prompt_go || delayed_go || marker_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (emit_free) begin
      out_valid_q <= any_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_go) begin
      out_item_q <= next_item;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_item_o  = out_item_q;

`ifndef SYNTHESIS
  OutputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_item_o
  ));

  // Track the frames and markers seen on the output
  logic     frame_open_q;
  logic     marker_seen_q;
  logic     output_taken;
  bx_time_t out_open_q;
  bx_time_t marker_elapsed_q;
  bx_time_t out_elapsed;

  assign output_taken = out_valid_o && out_ready_i;
  assign out_elapsed  = out_item_o.event_time - out_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q <= 1'b0;
      marker_seen_q <= 1'b0;
      out_open_q <= '0;
      marker_elapsed_q <= '0;
    end else if (output_taken) begin
      if (out_item_o.kind == ITEM_OPEN) begin
        frame_open_q <= 1'b1;
        marker_seen_q <= 1'b0;
        out_open_q <= out_item_o.event_time;
      end else if (out_item_o.kind == ITEM_CLOSE) begin
        frame_open_q <= 1'b0;
      end else if (out_item_o.kind == ITEM_MARKER) begin
        marker_seen_q <= 1'b1;
        marker_elapsed_q <= out_elapsed;
      end
    end
  end

  // Place the times of the frame
  // The checks subtract the frame open from every time and compare the differences, which the order logic does not.
  function automatic bx_time_t elapsed(bx_time_t stamp);
    return stamp - open_time_q;
  endfunction

  bx_time_t prompt_reach;
  bx_time_t delayed_reach;
  bx_time_t merged_floor;
  bx_time_t merged_floor_q;

  assign prompt_reach = elapsed(prompt_bound);
  assign delayed_reach = elapsed(delayed_bound);
  assign merged_floor = (prompt_infinite || (!delayed_infinite && (delayed_reach < prompt_reach))) ? delayed_bound :
      prompt_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merged_floor_q <= '0;
    end else begin
      merged_floor_q <= merged_floor;
    end
  end

  OnePairPerCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(prompt_valid_i && prompt_ready_o && (prompt_item_i.kind == ITEM_SINGLE) &&
        delayed_valid_i && delayed_ready_o && (delayed_item_i.kind == ITEM_SINGLE)));
  PairsHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_pairs_i |-> !(prompt_valid_i && prompt_ready_o && (prompt_item_i.kind == ITEM_SINGLE)) &&
      !(delayed_valid_i && delayed_ready_o && (delayed_item_i.kind == ITEM_SINGLE)));
  InputsInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_frame_q |-> !((prompt_go || prompt_marker) &&
                       (elapsed(prompt_item_i.event_time) < elapsed(prompt_floor_q))) &&
      !((delayed_go || delayed_marker) && (elapsed(delayed_item_i.event_time) < elapsed(delayed_floor_q))));
  // Flag an input time before the open, which reads as nearly 2^48 past it
  // The limit leaves room for the delay of the delayed pairs past the longest frame.
  localparam bx_time_t FRAME_REACH = 48'hffff_ff80_0000;

  InputsInFrame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_frame_q |-> !((prompt_pair || prompt_marker) && (elapsed(prompt_item_i.event_time) >= FRAME_REACH)) &&
      !((delayed_pair || delayed_marker) && (elapsed(delayed_item_i.event_time) >= FRAME_REACH)));
  PairsInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prompt_go && !delayed_infinite |-> prompt_reach <= delayed_reach) and
      (delayed_go && !prompt_infinite |-> delayed_reach < prompt_reach));
  MarkerCarriesFloor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      marker_go |-> candidate_q == merged_floor_q);
  MarkersInFrame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && (out_item_o.kind == ITEM_MARKER) |-> frame_open_q);
  MarkersRise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      output_taken && (out_item_o.kind == ITEM_MARKER) && marker_seen_q |-> marker_elapsed_q < out_elapsed);

  // Cover points
  CoverDelayedFirst :
  cover property (@(posedge clk_i) disable iff (!rst_ni) delayed_go);
  CoverPairsHeld :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold_pairs_i && prompt_pair);
  CoverFrameClose :
  cover property (@(posedge clk_i) disable iff (!rst_ni) close_go);
`endif

endmodule
