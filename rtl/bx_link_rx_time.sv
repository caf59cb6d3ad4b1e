// Link time extension and checks

module bx_link_rx_time
  import bx_pkg::*;
  import bx_link_rx_pkg::*;
#(
    parameter bx_cfg_t CFG = BX_CFG_DEFAULT,
    parameter int unsigned LINK_INDEX = 0,
    localparam int unsigned LIMIT_W = 20
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic advance_i,

    // Time base and settings, registered
    input bx_time_t               timebase_i,
    input bx_era_t                timebase_era_i,
    input logic     [LIMIT_W-1:0] limit_i,
    input logic     [  LIMIT_W:0] negative_limit_i,
    input logic                   load_i,
    input logic                   stalled_i,

    input logic         in_valid_i,
    input bx_rx_entry_t in_entry_i,

    // Stage 3 word and its verdict
    output bx_rx_kind_e out_kind_o,
    output bx_time_t    out_time_o,
    output bx_era_t     out_era_o,
    output bx_crystal_t out_crystal_o,
    output bx_energy_t  out_energy_o,
    output logic        accept_o,
    output logic        range_error_o,
    output logic        time_error_o,
    output bx_long_t    newest_o
);

  localparam int unsigned LOCAL_W = local_crystal_bits(CFG);
  localparam int unsigned FIELD_W = CRYSTAL_W - LOCAL_W;
  localparam int unsigned TOP_W = TIME_W - STAMP_W;
  localparam int unsigned LONG_TOP_W = LONG_W - STAMP_W;
  localparam logic [FIELD_W-1:0] OWN_FIELD = FIELD_W'(LINK_INDEX);

  // Stage 1: subtract the time base
  logic     [STAMP_W:0] base_difference;
  logic     [ TIME_W:0] heartbeat_difference;
  bx_time_t             time_difference;

  assign base_difference = {1'b0, in_entry_i.word[STAMP_W-1:0]} - {1'b0, timebase_i[STAMP_W-1:0]};
  assign heartbeat_difference = {1'b0, in_entry_i.word[TIME_W-1:0]} - {1'b0, timebase_i};

  always_comb begin
    if (in_entry_i.kind == KIND_HEARTBEAT) begin
      time_difference = heartbeat_difference[TIME_W-1:0];
    end else begin
      time_difference = {{TOP_W{base_difference[STAMP_W-1]}}, base_difference[STAMP_W-1:0]};
    end
  end

  // Stage 2: check and extend against the time base
  logic                        stage2_valid_q;
  bx_rx_kind_e                 stage2_kind_q;
  logic            [     63:0] stage2_word_q;
  bx_time_t                    stage2_difference_q;
  logic            [TOP_W-1:0] stage2_base_top_q;
  bx_era_t                     stage2_base_era_q;
  logic                        stage2_wrap_up_q;
  logic                        stage2_wrap_down_q;
  logic                        stage2_below_q;
  logic                        time_ok;
  logic            [TOP_W-1:0] base_top;
  bx_link_single_t             stage2_single;
  logic                        range_ok;
  bx_time_t                    stage2_time;
  logic                        era_up;
  logic                        era_down;
  bx_era_t                     stage2_era;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= 1'b0;
    end else if (!enable_i) begin
      stage2_valid_q <= 1'b0;
    end else if (advance_i) begin
      stage2_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && in_valid_i) begin
      stage2_kind_q <= in_entry_i.kind;
      stage2_word_q <= in_entry_i.word;
      stage2_difference_q <= time_difference;
      stage2_base_top_q <= timebase_i[TIME_W-1:STAMP_W];
      stage2_base_era_q <= timebase_era_i;
      stage2_wrap_up_q <= base_difference[STAMP_W] && !base_difference[STAMP_W-1];
      stage2_wrap_down_q <= !base_difference[STAMP_W] && base_difference[STAMP_W-1];
      stage2_below_q <= heartbeat_difference[TIME_W];
    end
  end

  assign stage2_single = bx_link_single_t'(stage2_word_q);
  assign range_ok = (stage2_single.crystal[CRYSTAL_W-1:LOCAL_W] == OWN_FIELD);

  // Compare the distance with the limit
  always_comb begin
    if (stage2_difference_q[TIME_W-1]) begin
      time_ok = (&stage2_difference_q[TIME_W-2:LIMIT_W]) &&
          ({1'b0, stage2_difference_q[LIMIT_W-1:0]} >= negative_limit_i);
    end else begin
      time_ok = (stage2_difference_q[TIME_W-2:LIMIT_W] == '0) &&
          (stage2_difference_q[LIMIT_W-1:0] <= limit_i);
    end
  end

  // Pick the candidate nearest the time base
  always_comb begin
    base_top = stage2_base_top_q;
    if (stage2_wrap_up_q) begin
      base_top = stage2_base_top_q + TOP_W'(1);
    end else if (stage2_wrap_down_q) begin
      base_top = stage2_base_top_q - TOP_W'(1);
    end
    unique case (stage2_kind_q)
      KIND_EPOCH: stage2_time = {stage2_word_q[TOP_W-1:0], STAMP_W'(0)};
      KIND_HEARTBEAT: stage2_time = stage2_word_q[TIME_W-1:0];
      default: stage2_time = {base_top, stage2_single.stamp};
    endcase
  end

  // Give the item the era that puts it within 2^47 of the time base sample
  always_comb begin
    if (stage2_kind_q == KIND_HEARTBEAT) begin
      era_up   = !stage2_difference_q[TIME_W-1] && stage2_below_q;
      era_down = stage2_difference_q[TIME_W-1] && !stage2_below_q;
    end else begin
      era_up   = stage2_wrap_up_q && (&stage2_base_top_q);
      era_down = stage2_wrap_down_q && (stage2_base_top_q == '0);
    end
    if (era_up) begin
      stage2_era = stage2_base_era_q + ERA_W'(1);
    end else if (era_down) begin
      stage2_era = stage2_base_era_q - ERA_W'(1);
    end else begin
      stage2_era = stage2_base_era_q;
    end
  end

  // Stage 3: check the extension against the reference
  logic                         stage3_valid_q;
  bx_rx_kind_e                  stage3_kind_q;
  bx_long_t                     stage3_time_q;
  bx_crystal_t                  stage3_crystal_q;
  bx_energy_t                   stage3_energy_q;
  logic                         stage3_range_ok_q;
  logic                         stage3_time_ok_q;
  bx_long_t                     reference_q;
  bx_long_t                     newest_q;
  logic        [     STAMP_W:0] reference_difference;
  logic        [LONG_TOP_W-1:0] epoch_difference;
  logic        [     TOP_W-1:0] top_difference;
  logic                         epoch_below;
  logic                         reference_match;
  logic                         leave;
  logic                         accept;
  logic                         range_error;
  logic                         time_error;
  logic                         epoch_seen;
  bx_long_t                     epoch_reference;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage3_valid_q <= 1'b0;
    end else if (!enable_i) begin
      stage3_valid_q <= 1'b0;
    end else if (advance_i) begin
      stage3_valid_q <= stage2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && stage2_valid_q) begin
      stage3_kind_q <= stage2_kind_q;
      stage3_time_q <= {stage2_era, stage2_time};
      stage3_crystal_q <= stage2_single.crystal;
      stage3_energy_q <= stage2_single.energy;
      stage3_range_ok_q <= range_ok;
      stage3_time_ok_q <= time_ok;
    end
  end

  // Only the era and top bits depend on the reference, so compare them with the time base candidate
  assign reference_difference = {1'b0, stage3_time_q[STAMP_W-1:0]} -
      {1'b0, reference_q[STAMP_W-1:0]};
  assign epoch_difference = stage3_time_q[LONG_W-1:STAMP_W] - reference_q[LONG_W-1:STAMP_W];
  assign top_difference = epoch_difference[TOP_W-1:0];

  always_comb begin
    if (reference_difference[STAMP_W] && !reference_difference[STAMP_W-1]) begin
      reference_match = (epoch_difference == LONG_TOP_W'(1));
    end else if (!reference_difference[STAMP_W] && reference_difference[STAMP_W-1]) begin
      reference_match = (epoch_difference == '1);
    end else begin
      reference_match = (epoch_difference == '0);
    end
  end

  // Move the reference into the epoch only as far as its nearest edge
  // An epoch packet can come late in its epoch, and its start would put later stamps one epoch low. The era steps
  // when the move crosses a wrap. A move back to the end of an epoch can be exactly 2^47 LSB, so the direction comes
  // from the epoch difference and never from the distance.
  assign epoch_below = stage3_time_q[TIME_W-1:STAMP_W] < reference_q[TIME_W-1:STAMP_W];

  always_comb begin
    if (top_difference == '0) begin
      epoch_reference = reference_q;
    end else if (!top_difference[TOP_W-1]) begin
      epoch_reference = {
        reference_q[LONG_W-1:TIME_W] + ERA_W'(epoch_below),
        stage3_time_q[TIME_W-1:STAMP_W],
        STAMP_W'(0)
      };
    end else begin
      epoch_reference = {
        reference_q[LONG_W-1:TIME_W] - ERA_W'(!epoch_below),
        stage3_time_q[TIME_W-1:STAMP_W],
        {STAMP_W{1'b1}}
      };
    end
  end

  assign leave = advance_i && stage3_valid_q;
  assign epoch_seen = leave && (stage3_kind_q == KIND_EPOCH);
  assign range_error = leave && (stage3_kind_q == KIND_SINGLE) && !stage3_range_ok_q;

  always_comb begin
    accept = 1'b0;
    time_error = 1'b0;
    if (leave) begin
      unique case (stage3_kind_q)
        KIND_SINGLE: begin
          accept = stage3_range_ok_q && stage3_time_ok_q && reference_match;
          time_error = stage3_range_ok_q && !(stage3_time_ok_q && reference_match);
        end
        KIND_HEARTBEAT: begin
          accept = stage3_time_ok_q;
          time_error = !stage3_time_ok_q;
        end
        default: ;
      endcase
    end
  end

  // Update the reference and newest time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_q <= '0;
      newest_q <= '0;
    end else if (load_i) begin
      reference_q <= {timebase_era_i, timebase_i};
      newest_q <= {timebase_era_i, timebase_i};
    end else begin
      if (accept) begin
        reference_q <= stage3_time_q;
      end else if (epoch_seen) begin
        reference_q <= epoch_reference;
      end else if (stalled_i) begin
        reference_q <= {timebase_era_i, timebase_i};
      end
      if (accept) begin
        newest_q <= stage3_time_q;
      end
    end
  end

  assign out_kind_o = stage3_kind_q;
  assign out_time_o = stage3_time_q[TIME_W-1:0];
  assign out_era_o = stage3_time_q[LONG_W-1:TIME_W];
  assign out_crystal_o = stage3_crystal_q;
  assign out_energy_o = stage3_energy_q;
  assign accept_o = accept;
  assign range_error_o = range_error;
  assign time_error_o = time_error;
  assign newest_o = newest_q;

`ifndef SYNTHESIS
  // Check that R lands in the epoch of the packet, in the era nearest the R before
  EpochReferenceInEpoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_seen && !load_i |=>
      reference_q[TIME_W-1:STAMP_W] == $past(
      stage3_time_q[TIME_W-1:STAMP_W]
  ));
  EpochReferenceEra :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_seen && !load_i |=>
      reference_q[LONG_W-1:TIME_W] == era_near(
      reference_q[TIME_W-1:0], $past(reference_q[TIME_W-1:0]), $past(reference_q[LONG_W-1:TIME_W])
  ));

  // Check the era of an accepted item against its time check sample
  bx_time_t sample_time_q;
  bx_era_t  sample_era_q;
  bx_time_t stage3_sample_q;
  bx_era_t  stage3_sample_era_q;

  always_ff @(posedge clk_i) begin
    if (advance_i && in_valid_i) begin
      sample_time_q <= timebase_i;
      sample_era_q  <= timebase_era_i;
    end
    if (advance_i && stage2_valid_q) begin
      stage3_sample_q <= sample_time_q;
      stage3_sample_era_q <= sample_era_q;
    end
  end

  // Find singles whose extension from R misses the candidate by whole eras only
  logic stale_era;

  always_comb begin
    stale_era = 1'b0;
    if (stage3_kind_q == KIND_SINGLE) begin
      stale_era = (stage3_time_q[TIME_W-1:0] == bx_time_t'(reference_q[TIME_W-1:0] +
          {{(TIME_W-STAMP_W){reference_difference[STAMP_W-1]}}, reference_difference[STAMP_W-1:0]})) &&
          !reference_match;
    end
  end

  AcceptedEraNear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |->
      stage3_time_q[LONG_W-1:TIME_W] == era_near(
      stage3_time_q[TIME_W-1:0], stage3_sample_q, stage3_sample_era_q
  ));

  // Cover points
  CoverEpochMarker :
  cover property (@(posedge clk_i) disable iff (!rst_ni) epoch_seen);
  CoverEpochKeep :
  cover property (@(posedge clk_i) disable iff (!rst_ni) epoch_seen && (top_difference == '0));
  CoverEpochStart :
  cover property (@(posedge clk_i) disable iff (!rst_ni) epoch_seen && (top_difference != '0) && !top_difference[TOP_W-1]);
  CoverEpochEnd :
  cover property (@(posedge clk_i) disable iff (!rst_ni) epoch_seen && top_difference[TOP_W-1]);
  CoverEpochEraUp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) epoch_seen && (top_difference != '0) && !top_difference[TOP_W-1] && epoch_below);
  CoverEpochEraDown :
  cover property (@(posedge clk_i) disable iff (!rst_ni) epoch_seen && top_difference[TOP_W-1] && !epoch_below);
  CoverEraMismatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) time_error && stage3_time_ok_q && stale_era);
  CoverEpochNextInWindow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && (stage3_kind_q == KIND_SINGLE) && reference_difference[STAMP_W] && !reference_difference[STAMP_W-1]);
  CoverEpochPreviousInWindow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && (stage3_kind_q == KIND_SINGLE) && !reference_difference[STAMP_W] && reference_difference[STAMP_W-1]);
  CoverRangeError :
  cover property (@(posedge clk_i) disable iff (!rst_ni) range_error);
  CoverTimeError :
  cover property (@(posedge clk_i) disable iff (!rst_ni) time_error);
`endif

endmodule
