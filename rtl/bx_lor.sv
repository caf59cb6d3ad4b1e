// LOR and sinogram binner

module bx_lor
  import bx_pkg::*;
#(
    parameter bx_cfg_t CFG = BX_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic          prompt_valid_i,
    output logic          prompt_ready_o,
    input  bx_pair_item_t prompt_item_i,

    input  logic          delayed_valid_i,
    output logic          delayed_ready_o,
    input  bx_pair_item_t delayed_item_i,

    input bx_settings_t settings_i,

    input  logic          map_valid_i,
    output logic          map_ready_o,
    input  bx_table_req_t map_req_i,
    output logic          map_rsp_valid_o,
    output bx_table_rsp_t map_rsp_o,

    input  logic          ring_valid_i,
    output logic          ring_ready_o,
    input  bx_table_req_t ring_req_i,
    output logic          ring_rsp_valid_o,
    output bx_table_rsp_t ring_rsp_o,

    output logic         bin_valid_o,
    input  logic         bin_ready_i,
    output bx_bin_item_t bin_item_o,

    output logic            record_valid_o,
    input  logic            record_ready_i,
    output bx_record_item_t record_item_o,

    output bx_counter_t [1:0] counters_o,
    input  logic              counter_clear_i
);

  localparam int unsigned LOCAL_W = local_crystal_bits(CFG);
  localparam int unsigned MAP_W = $bits(bx_crystal_map_t);
  localparam int unsigned RING_ADDRESS_W = 9;
  localparam int unsigned PLANE_W = 18;
  localparam int unsigned RECIPROCAL_W = 17;
  localparam int unsigned PLANE_VIEW_W = 31;
  localparam int unsigned RADIAL_W = 12;
  localparam int unsigned BRANCH_DEPTH = 8;
  localparam int unsigned BRANCH_COUNT_W = $clog2(BRANCH_DEPTH + 1);

  typedef enum int unsigned {
    COUNTER_RING_DROPS   = 0,
    COUNTER_RADIAL_DROPS = 1
  } counter_e;

  // Register the binning settings
  // The copy is sampled in reset too and has no reset. The settings are locked during a frame,
  // and a change of TOF width holds the pairs until the new reciprocal is ready.
  // Only the binning fields are used, and the rest of the copy is removed in synthesis.
  /* verilator lint_off UNUSEDSIGNAL */
  bx_settings_t settings_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    settings_q <= settings_i;
  end

  // Register the inputs
  logic          prompt_valid;
  logic          prompt_ready;
  bx_pair_item_t prompt_item;
  logic          delayed_valid;
  logic          delayed_ready;
  bx_pair_item_t delayed_item;

  bx_reg_slice #(
      .item_t(bx_pair_item_t)
  ) u_prompt_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(prompt_valid_i),
      .in_ready_o(prompt_ready_o),
      .in_item_i(prompt_item_i),
      .out_valid_o(prompt_valid),
      .out_ready_i(prompt_ready),
      .out_item_o(prompt_item)
  );

  bx_reg_slice #(
      .item_t(bx_pair_item_t)
  ) u_delayed_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(delayed_valid_i),
      .in_ready_o(delayed_ready_o),
      .in_item_i(delayed_item_i),
      .out_valid_o(delayed_valid),
      .out_ready_i(delayed_ready),
      .out_item_o(delayed_item)
  );

  // Divide for the TOF reciprocal
  logic                    reciprocal_ready;
  logic [RECIPROCAL_W-1:0] reciprocal;

  bx_lor_recip #(
      .WIDTH_W(10),
      .FRACTION_BITS(RECIPROCAL_W - 1)
  ) u_recip (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .width_i(settings_q.tof_width),
      .ready_o(reciprocal_ready),
      .reciprocal_o(reciprocal)
  );

  // Merge by event time
  logic          merged_valid;
  logic          advance;
  bx_pair_item_t merged_item;

  bx_lor_merge u_merge (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .prompt_valid_i(prompt_valid),
      .prompt_ready_o(prompt_ready),
      .prompt_item_i(prompt_item),
      .delayed_valid_i(delayed_valid),
      .delayed_ready_o(delayed_ready),
      .delayed_item_i(delayed_item),
      .hold_pairs_i(!reciprocal_ready),
      .out_valid_o(merged_valid),
      .out_ready_i(advance),
      .out_item_o(merged_item)
  );

  // Look up the tables
  logic                               map_lookup;
  logic          [       LOCAL_W-1:0] map_first_address;
  logic          [       LOCAL_W-1:0] map_second_address;
  logic          [         MAP_W-1:0] map_first;
  logic          [         MAP_W-1:0] map_second;
  logic                               ring_lookup;
  logic          [RING_ADDRESS_W-1:0] ring_address;
  logic                               ring_valid;
  logic          [       PLANE_W-1:0] ring_plane_offset;

  // Register the host table requests
  // A host access waits for a cycle without a lookup, and the lookup follows the output readies,
  // so the slices keep those readies away from the host ports.
  logic                               map_host_valid;
  logic                               map_host_ready;
  bx_table_req_t                      map_host_req;
  logic                               ring_host_valid;
  logic                               ring_host_ready;
  bx_table_req_t                      ring_host_req;

  bx_reg_slice #(
      .item_t(bx_table_req_t)
  ) u_map_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(map_valid_i),
      .in_ready_o(map_ready_o),
      .in_item_i(map_req_i),
      .out_valid_o(map_host_valid),
      .out_ready_i(map_host_ready),
      .out_item_o(map_host_req)
  );

  bx_reg_slice #(
      .item_t(bx_table_req_t)
  ) u_ring_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(ring_valid_i),
      .in_ready_o(ring_ready_o),
      .in_item_i(ring_req_i),
      .out_valid_o(ring_host_valid),
      .out_ready_i(ring_host_ready),
      .out_item_o(ring_host_req)
  );

  bx_lor_tables #(
      .CFG(CFG)
  ) u_tables (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .map_lookup_i(map_lookup),
      .map_first_address_i(map_first_address),
      .map_second_address_i(map_second_address),
      .map_first_o(map_first),
      .map_second_o(map_second),
      .ring_lookup_i(ring_lookup),
      .ring_address_i(ring_address),
      .ring_valid_o(ring_valid),
      .ring_plane_offset_o(ring_plane_offset),
      .map_valid_i(map_host_valid),
      .map_ready_o(map_host_ready),
      .map_req_i(map_host_req),
      .map_rsp_valid_o(map_rsp_valid_o),
      .map_rsp_o(map_rsp_o),
      .ring_valid_i(ring_host_valid),
      .ring_ready_o(ring_host_ready),
      .ring_req_i(ring_host_req),
      .ring_rsp_valid_o(ring_rsp_valid_o),
      .ring_rsp_o(ring_rsp_o)
  );

  // Bin the geometry and TOF
  logic                               geometry_valid;
  bx_record_item_t                    geometry_record;
  logic            [PLANE_VIEW_W-1:0] geometry_plane_view;
  logic            [    RADIAL_W-1:0] geometry_radial;
  logic                               ring_drop;
  logic                               radial_drop;

  bx_lor_geometry #(
      .CFG(CFG)
  ) u_geometry (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance),
      .in_valid_i(merged_valid),
      .in_item_i(merged_item),
      .transaxial_count_i(settings_q.transaxial_count),
      .radial_bins_i(settings_q.radial_bins),
      .module_base_i(settings_q.module_base),
      .tof_width_i(settings_q.tof_width),
      .tof_bins_i(settings_q.tof_bins),
      .reciprocal_i(reciprocal),
      .map_lookup_o(map_lookup),
      .map_first_address_o(map_first_address),
      .map_second_address_o(map_second_address),
      .map_first_i(map_first),
      .map_second_i(map_second),
      .ring_lookup_o(ring_lookup),
      .ring_address_o(ring_address),
      .ring_valid_i(ring_valid),
      .ring_plane_offset_i(ring_plane_offset),
      .out_valid_o(geometry_valid),
      .out_record_o(geometry_record),
      .out_plane_view_o(geometry_plane_view),
      .out_radial_o(geometry_radial),
      .ring_drop_o(ring_drop),
      .radial_drop_o(radial_drop)
  );

  // Compute the counter address
  logic            indexed_valid;
  bx_record_item_t indexed_record;
  bx_addr_t        indexed_address;

  bx_lor_index u_index (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance),
      .in_valid_i(geometry_valid),
      .in_record_i(geometry_record),
      .in_plane_view_i(geometry_plane_view),
      .in_radial_i(geometry_radial),
      .radial_bins_i(settings_q.radial_bins),
      .tof_bins_i(settings_q.tof_bins),
      .hist_base_prompt_i(settings_q.hist_base_prompt),
      .hist_base_delayed_i(settings_q.hist_base_delayed),
      .out_valid_o(indexed_valid),
      .out_record_o(indexed_record),
      .out_address_o(indexed_address)
  );

  // Fork to the bin and record branches
  // Pairs and CLOSE go to both branches, markers and OPEN to the record branch only. The whole pipeline advances
  // when the last stage is empty or every branch it needs has room.
  logic         to_bin;
  logic         bin_room;
  logic         record_room;
  logic         bin_push;
  logic         record_push;
  bx_bin_item_t bin_entry;

  assign to_bin = (indexed_record.kind == ITEM_SINGLE) || (indexed_record.kind == ITEM_CLOSE);
  assign advance = !indexed_valid || ((!to_bin || bin_room) && record_room);
  assign bin_push = indexed_valid && advance && to_bin;
  assign record_push = indexed_valid && advance;

  assign bin_entry.close = (indexed_record.kind == ITEM_CLOSE);
  assign bin_entry.bin_class = indexed_record.pair_class;
  assign bin_entry.address = indexed_address;

  // The fill counts are read only by the assertions, which synthesis drops.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BRANCH_COUNT_W-1:0] bin_count;
  logic [BRANCH_COUNT_W-1:0] record_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bx_fifo #(
      .item_t(bx_bin_item_t),
      .DEPTH (BRANCH_DEPTH)
  ) u_bin_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(bin_push),
      .in_ready_o(bin_room),
      .in_item_i(bin_entry),
      .out_valid_o(bin_valid_o),
      .out_ready_i(bin_ready_i),
      .out_item_o(bin_item_o),
      .count_o(bin_count)
  );

  bx_fifo #(
      .item_t(bx_record_item_t),
      .DEPTH (BRANCH_DEPTH)
  ) u_record_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(record_push),
      .in_ready_o(record_room),
      .in_item_i(indexed_record),
      .out_valid_o(record_valid_o),
      .out_ready_i(record_ready_i),
      .out_item_o(record_item_o),
      .count_o(record_count)
  );

  // Count the drops
  // The drops are counted a cycle late, because they settle behind the output readies. The clear
  // leaves the late register alone, so a drop already in it is counted after the clear.
  bx_counter_t [1:0] counters_q;
  logic              ring_drop_q;
  logic              radial_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_drop_q   <= 1'b0;
      radial_drop_q <= 1'b0;
    end else begin
      ring_drop_q   <= ring_drop;
      radial_drop_q <= radial_drop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_q <= '0;
    end else if (counter_clear_i) begin
      counters_q <= '0;
    end else begin
      counters_q[COUNTER_RING_DROPS] <= counters_q[COUNTER_RING_DROPS] + COUNTER_W'(ring_drop_q);
      counters_q[COUNTER_RADIAL_DROPS] <= counters_q[COUNTER_RADIAL_DROPS] + COUNTER_W'(radial_drop_q);
    end
  end

  assign counters_o = counters_q;

`ifndef SYNTHESIS
  // Count the entries each branch holds from its own handshakes
  int unsigned bin_held_q;
  int unsigned record_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_held_q <= 0;
      record_held_q <= 0;
    end else begin
      bin_held_q <= bin_held_q + 32'(bin_push) - 32'(bin_valid_o && bin_ready_i);
      record_held_q <= record_held_q + 32'(record_push) - 32'(record_valid_o && record_ready_i);
    end
  end

  BinPushHasRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bin_push |-> bin_held_q < BRANCH_DEPTH);
  RecordPushHasRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_push |-> record_held_q < BRANCH_DEPTH);
  BranchCounts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (bin_count <= BRANCH_COUNT_W'(BRANCH_DEPTH)) && (record_count <= BRANCH_COUNT_W'(BRANCH_DEPTH)));
  ForkTogether :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (bin_push && bin_room) == (record_push && record_room &&
      ((indexed_record.kind == ITEM_SINGLE) || (indexed_record.kind == ITEM_CLOSE))));
  BinItemHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bin_valid_o && !bin_ready_i |=> bin_valid_o && $stable(
      bin_item_o
  ));
  RecordItemHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_o && !record_ready_i |=> record_valid_o && $stable(
      record_item_o
  ));
  PromptInputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prompt_valid_i && !prompt_ready_o |=> prompt_valid_i && $stable(
      prompt_item_i
  ));
  DelayedInputHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      delayed_valid_i && !delayed_ready_o |=> delayed_valid_i && $stable(
      delayed_item_i
  ));

  // Cover points
  CoverRingDrop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ring_drop);
  CoverRadialDrop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) radial_drop);
  CoverOutputStall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) indexed_valid && !advance);
  CoverResetMidTraffic :
  cover property (@(posedge clk_i) rst_ni && prompt_valid_i ##1 !rst_ni);
`endif

endmodule
