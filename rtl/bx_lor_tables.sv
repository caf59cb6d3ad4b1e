// Crystal map and ring-difference tables

module bx_lor_tables
  import bx_pkg::*;
#(
    parameter bx_cfg_t CFG = BX_CFG_DEFAULT,
    localparam int unsigned LOCAL_W = local_crystal_bits(CFG),
    localparam int unsigned MAP_W = $bits(bx_crystal_map_t),
    localparam int unsigned RING_ENTRIES = 512,
    localparam int unsigned RING_ADDRESS_W = $clog2(RING_ENTRIES),
    localparam int unsigned RING_W = 32,
    localparam int unsigned PLANE_W = 18
) (
    input logic clk_i,
    input logic rst_ni,

    // Pipeline lookups
    input  logic                      map_lookup_i,
    input  logic [       LOCAL_W-1:0] map_first_address_i,
    input  logic [       LOCAL_W-1:0] map_second_address_i,
    output logic [         MAP_W-1:0] map_first_o,
    output logic [         MAP_W-1:0] map_second_o,
    input  logic                      ring_lookup_i,
    input  logic [RING_ADDRESS_W-1:0] ring_address_i,
    output logic                      ring_valid_o,
    output logic [       PLANE_W-1:0] ring_plane_offset_o,

    // Host ports
    input  logic          map_valid_i,
    output logic          map_ready_o,
    input  bx_table_req_t map_req_i,
    output logic          map_rsp_valid_o,
    output bx_table_rsp_t map_rsp_o,
    input  logic          ring_valid_i,
    output logic          ring_ready_o,
    input  bx_table_req_t ring_req_i,
    output logic          ring_rsp_valid_o,
    output bx_table_rsp_t ring_rsp_o
);

  // Give idle cycles to the host
  logic map_host;
  logic ring_host;

  assign map_ready_o = rst_ni && !map_lookup_i;
  assign ring_ready_o = rst_ni && !ring_lookup_i;
  assign map_host = map_valid_i && map_ready_o;
  assign ring_host = ring_valid_i && ring_ready_o;

  // Keep two crystal map copies
  // Both copies take every host write. A host read uses the first copy only.
  logic               map_first_req;
  logic               map_second_req;
  logic               map_write;
  logic [LOCAL_W-1:0] map_first_address;
  logic [LOCAL_W-1:0] map_second_address;
  logic [  MAP_W-1:0] map_first_rdata;
  logic [  MAP_W-1:0] map_second_rdata;

  assign map_write = map_host && map_req_i.write;
  assign map_first_req = map_lookup_i || map_host;
  assign map_second_req = map_lookup_i || map_write;
  assign map_first_address = map_lookup_i ? map_first_address_i : LOCAL_W'(map_req_i.address);
  assign map_second_address = map_lookup_i ? map_second_address_i : LOCAL_W'(map_req_i.address);

  bx_ram_sp #(
      .WIDTH(MAP_W),
      .DEPTH(CFG.crystals_per_link)
  ) u_map_first (
      .clk_i(clk_i),
      .req_i(map_first_req),
      .write_i(map_write),
      .address_i(map_first_address),
      .wdata_i(map_req_i.data[MAP_W-1:0]),
      .rdata_o(map_first_rdata)
  );

  bx_ram_sp #(
      .WIDTH(MAP_W),
      .DEPTH(CFG.crystals_per_link)
  ) u_map_second (
      .clk_i(clk_i),
      .req_i(map_second_req),
      .write_i(map_write),
      .address_i(map_second_address),
      .wdata_i(map_req_i.data[MAP_W-1:0]),
      .rdata_o(map_second_rdata)
  );

  // Keep the ring-difference table
  logic                               ring_req;
  logic                               ring_write;
  logic          [RING_ADDRESS_W-1:0] ring_address;
  bx_ring_diff_t                      ring_rdata;

  assign ring_write = ring_host && ring_req_i.write;
  assign ring_req = ring_lookup_i || ring_host;
  assign ring_address = ring_lookup_i ? ring_address_i : RING_ADDRESS_W'(ring_req_i.address);

  bx_ram_sp #(
      .WIDTH(RING_W),
      .DEPTH(RING_ENTRIES)
  ) u_ring (
      .clk_i(clk_i),
      .req_i(ring_req),
      .write_i(ring_write),
      .address_i(ring_address),
      .wdata_i(ring_req_i.data[RING_W-1:0]),
      .rdata_o(ring_rdata)
  );

  // Hold the lookup data
  // Read data is on the RAM output only in the cycle after the lookup, because a host access may follow. A stalled
  // pipeline takes it from the hold registers afterwards.
  logic               map_fresh_q;
  logic               ring_fresh_q;
  logic [  MAP_W-1:0] map_first_hold_q;
  logic [  MAP_W-1:0] map_second_hold_q;
  logic               ring_valid_hold_q;
  logic [PLANE_W-1:0] ring_offset_hold_q;



  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_fresh_q  <= 1'b0;
      ring_fresh_q <= 1'b0;
    end else begin
      map_fresh_q  <= map_lookup_i;
      ring_fresh_q <= ring_lookup_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (map_fresh_q) begin
      map_first_hold_q  <= map_first_rdata;
      map_second_hold_q <= map_second_rdata;
    end
    if (ring_fresh_q) begin
      ring_valid_hold_q  <= ring_rdata.valid;
      ring_offset_hold_q <= ring_rdata.plane_offset;
    end
  end

  assign map_first_o = map_fresh_q ? map_first_rdata : map_first_hold_q;
  assign map_second_o = map_fresh_q ? map_second_rdata : map_second_hold_q;
  assign ring_valid_o = ring_fresh_q ? ring_rdata.valid : ring_valid_hold_q;
  assign ring_plane_offset_o = ring_fresh_q ? ring_rdata.plane_offset : ring_offset_hold_q;

  // Answer the host
  logic map_rsp_q;
  logic map_read_q;
  logic ring_rsp_q;
  logic ring_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_rsp_q   <= 1'b0;
      map_read_q  <= 1'b0;
      ring_rsp_q  <= 1'b0;
      ring_read_q <= 1'b0;
    end else begin
      map_rsp_q   <= map_host;
      map_read_q  <= map_host && !map_req_i.write;
      ring_rsp_q  <= ring_host;
      ring_read_q <= ring_host && !ring_req_i.write;
    end
  end

  assign map_rsp_valid_o  = map_rsp_q;
  assign map_rsp_o.data   = map_read_q ? 64'(map_first_rdata) : '0;
  assign ring_rsp_valid_o = ring_rsp_q;
  assign ring_rsp_o.data  = ring_read_q ? 64'(ring_rdata) : '0;

`ifndef SYNTHESIS
  // Model both tables from the host writes
  localparam int unsigned MAP_ENTRIES = CFG.crystals_per_link;

  logic [       MAP_W-1:0] map_model              [ MAP_ENTRIES];
  logic [      RING_W-1:0] ring_model             [RING_ENTRIES];
  logic [ MAP_ENTRIES-1:0] map_known_q;
  logic [RING_ENTRIES-1:0] ring_known_q;
  logic                    map_expect_q;
  logic                    map_first_known_q;
  logic                    map_second_known_q;
  logic [       MAP_W-1:0] map_first_expected_q;
  logic [       MAP_W-1:0] map_second_expected_q;
  logic                    map_host_known_q;
  logic [       MAP_W-1:0] map_host_expected_q;
  logic                    ring_expect_q;
  logic                    ring_lookup_known_q;
  logic [      RING_W-1:0] ring_lookup_expected_q;
  logic                    ring_host_known_q;
  logic [      RING_W-1:0] ring_host_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_expect_q  <= 1'b0;
      ring_expect_q <= 1'b0;
    end else begin
      if (map_lookup_i) begin
        map_expect_q <= 1'b1;
      end
      if (ring_lookup_i) begin
        ring_expect_q <= 1'b1;
      end
    end
  end

  // Remember the entries the RAMs must return
  always_ff @(posedge clk_i) begin
    if (map_lookup_i) begin
      map_first_known_q <= map_known_q[map_first_address_i];
      map_second_known_q <= map_known_q[map_second_address_i];
      map_first_expected_q <= map_model[map_first_address_i];
      map_second_expected_q <= map_model[map_second_address_i];
    end
    map_host_known_q <= map_known_q[LOCAL_W'(map_req_i.address)];
    map_host_expected_q <= map_model[LOCAL_W'(map_req_i.address)];
    if (ring_lookup_i) begin
      ring_lookup_known_q <= ring_known_q[ring_address_i];
      ring_lookup_expected_q <= ring_model[ring_address_i];
    end
    ring_host_known_q <= ring_known_q[RING_ADDRESS_W'(ring_req_i.address)];
    ring_host_expected_q <= ring_model[RING_ADDRESS_W'(ring_req_i.address)];

    if (map_write) begin
      map_model[LOCAL_W'(map_req_i.address)] <= map_req_i.data[MAP_W-1:0];
    end
    if (ring_write) begin
      ring_model[RING_ADDRESS_W'(ring_req_i.address)] <= ring_req_i.data[RING_W-1:0];
    end
  end

  // Mark the entries written since reset, because the RAMs start unknown
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_known_q  <= '0;
      ring_known_q <= '0;
    end else begin
      if (map_write) begin
        map_known_q[LOCAL_W'(map_req_i.address)] <= 1'b1;
      end
      if (ring_write) begin
        ring_known_q[RING_ADDRESS_W'(ring_req_i.address)] <= 1'b1;
      end
    end
  end

  MapSlotShared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      map_expect_q |-> (!map_first_known_q || (map_first_o == map_first_expected_q)) &&
      (!map_second_known_q || (map_second_o == map_second_expected_q)));
  MapHostReads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      map_read_q && map_host_known_q |-> map_rsp_o.data == 64'(map_host_expected_q));
  RingSlotShared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_expect_q && ring_lookup_known_q |-> (ring_valid_o == ring_lookup_expected_q[RING_W-1]) &&
      (ring_plane_offset_o == ring_lookup_expected_q[PLANE_W-1:0]));
  RingHostReads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_read_q && ring_host_known_q |-> ring_rsp_o.data == 64'(ring_host_expected_q));
  MapOneResponse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) map_host |=> map_rsp_valid_o);
  RingOneResponse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_host |=> ring_rsp_valid_o);

  // Cover points
  CoverHostBehindLookup :
  cover property (@(posedge clk_i) disable iff (!rst_ni) map_valid_i && map_lookup_i);
`endif

endmodule
