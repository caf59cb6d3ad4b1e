// One-read one-write RAM

module bx_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    // Tile arrays of up to 4,096 bits onto macros as well, where the tiles take less area than flops. Only the
    // BX_FAKERAM build reads it.
    // verilator lint_off UNUSEDPARAM
    parameter bit PREFER_MACRO = 1'b0,
    // verilator lint_on UNUSEDPARAM
    // Leave out the write stage and the read data copy of the macro build. A caller may set it only if it never reads
    // the word written in the same cycle and takes rdata_o only in the cycle after a read.
    parameter bit BARE_MACRO = 1'b0,
    localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 write_i,
    input  logic [ADDRESS_W-1:0] write_address_i,
    input  logic [    WIDTH-1:0] wdata_i,
    input  logic                 read_i,
    input  logic [ADDRESS_W-1:0] read_address_i,
    output logic [    WIDTH-1:0] rdata_o
);

  // Unless BARE_MACRO is set, a read of the address written in the same cycle returns the old word, and rdata_o holds
  // between reads.

`ifdef BX_FAKERAM
  // Candidate macros and their area in square micrometres with the 2 um placement halo
  localparam int unsigned KINDS = 3;
  localparam int unsigned MACRO_DEPTHS[KINDS] = '{32, 64, 128};
  localparam int unsigned MACRO_WIDTHS[KINDS] = '{46, 64, 64};
  localparam int unsigned MACRO_AREAS[KINDS] = '{210, 396, 465};

  // Pick the macro with the least total area
  function automatic int unsigned pick_kind();
    int unsigned best_area = '1;
    int unsigned best_kind = 0;
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      int unsigned rows = (DEPTH + MACRO_DEPTHS[kind] - 1) / MACRO_DEPTHS[kind];
      int unsigned columns = (WIDTH + MACRO_WIDTHS[kind] - 1) / MACRO_WIDTHS[kind];
      if (rows * columns * MACRO_AREAS[kind] < best_area) begin
        best_area = rows * columns * MACRO_AREAS[kind];
        best_kind = kind;
      end
    end
    return best_kind;
  endfunction

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = PREFER_MACRO || ((WIDTH * DEPTH) > FLOP_MAX_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Behavioural array
  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        memory_q[write_address_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        rdata_q <= memory_q[read_address_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifdef BX_FAKERAM
  // Tiled register file macros
  // The macros define neither a read of the word written at the same edge nor the output after an edge without a
  // read. Unless BARE_MACRO is set, every write is therefore staged for one cycle, a read of the staged word takes it
  // from the stage, and the wrapper keeps its own copy of the read data. The stage and the output select follow the
  // inputs of the previous cycle, so they need no reset, and rdata_o is undefined only before the first read, as with
  // a plain array.
  if (USE_MACRO) begin : g_macro
    localparam int unsigned KIND = pick_kind();
    localparam int unsigned MACRO_DEPTH = MACRO_DEPTHS[KIND];
    localparam int unsigned MACRO_WIDTH = MACRO_WIDTHS[KIND];
    localparam int unsigned MACRO_ADDRESS_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic                                     port_write;
    logic [      ADDRESS_W-1:0]               port_write_address;
    logic [          WIDTH-1:0]               port_wdata;
    logic [MACRO_ADDRESS_W-1:0]               macro_read_address;
    logic [MACRO_ADDRESS_W-1:0]               macro_write_address;
    logic [          ROW_W-1:0]               read_row;
    logic [          ROW_W-1:0]               write_row;
    logic [          ROW_W-1:0]               read_row_q;
    logic [       PADDED_W-1:0]               wdata_padded;
    logic [           ROWS-1:0][PADDED_W-1:0] row_rdata;
    logic [          WIDTH-1:0]               macro_rdata;

    // Write straight through
    if (BARE_MACRO) begin : g_bare
      assign port_write = write_i;
      assign port_write_address = write_address_i;
      assign port_wdata = wdata_i;
      assign rdata_o = macro_rdata;
    end

    // Stage the write, forward it and hold the read data
    if (!BARE_MACRO) begin : g_staged
      logic                 staged_q;
      logic [ADDRESS_W-1:0] staged_address_q;
      logic [    WIDTH-1:0] staged_data_q;
      logic                 forward;
      logic                 from_macro_q;
      logic [    WIDTH-1:0] held_q;

      always_ff @(posedge clk_i) begin
        staged_q <= write_i;
        if (write_i) begin
          staged_address_q <= write_address_i;
          staged_data_q <= wdata_i;
        end
      end

      assign port_write = staged_q;
      assign port_write_address = staged_address_q;
      assign port_wdata = staged_data_q;
      assign forward = staged_q && (staged_address_q == read_address_i);

      always_ff @(posedge clk_i) begin
        from_macro_q <= read_i && !forward;
        if (read_i && forward) begin
          held_q <= staged_data_q;
        end else if (from_macro_q) begin
          held_q <= macro_rdata;
        end
      end

      assign rdata_o = from_macro_q ? macro_rdata : held_q;
    end

    // Split the addresses
    assign macro_read_address = MACRO_ADDRESS_W'(read_address_i);
    assign macro_write_address = MACRO_ADDRESS_W'(port_write_address);
    assign read_row = (ROWS > 1) ? ROW_W'(read_address_i >> MACRO_ADDRESS_W) : '0;
    assign write_row = (ROWS > 1) ? ROW_W'(port_write_address >> MACRO_ADDRESS_W) : '0;
    assign wdata_padded = PADDED_W'(port_wdata);

    // Remember the row of the last read
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_row_q <= read_row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic read_enable;
        logic write_enable;
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign read_enable = read_i && (read_row == ROW_W'(r));
        assign write_enable = port_write && (write_row == ROW_W'(r));
        assign tile_wdata = wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (KIND)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk_i),
                .ren_in(read_enable),
                .raddr_in(macro_read_address),
                .rdata_out(tile_rdata),
                .wclk(clk_i),
                .wen_in(write_enable),
                .waddr_in(macro_write_address),
                .wdata_in(tile_wdata),
                .wmask_in('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk_i),
                .ren_in(read_enable),
                .raddr_in(macro_read_address),
                .rdata_out(tile_rdata),
                .wclk(clk_i),
                .wen_in(write_enable),
                .waddr_in(macro_write_address),
                .wdata_in(tile_wdata),
                .wmask_in('1)
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk_i),
                .ren_in(read_enable),
                .raddr_in(macro_read_address),
                .rdata_out(tile_rdata),
                .wclk(clk_i),
                .wen_in(write_enable),
                .waddr_in(macro_write_address),
                .wdata_in(tile_wdata),
                .wmask_in('1)
            );
          end
        endcase
      end
    end

    assign macro_rdata = row_rdata[read_row_q][WIDTH-1:0];
  end
`endif

`ifndef SYNTHESIS
  if (DEPTH < 2 ** ADDRESS_W) begin : g_range_check
    WriteInRange :
    assert property (@(posedge clk_i) write_i |-> write_address_i <= ADDRESS_W'(DEPTH - 1));
    ReadInRange :
    assert property (@(posedge clk_i) read_i |-> read_address_i <= ADDRESS_W'(DEPTH - 1));
  end
  if (BARE_MACRO) begin : g_bare_check
    BareWriteApart :
    assert property (@(posedge clk_i) write_i && read_i |-> write_address_i != read_address_i);
  end
`endif

endmodule
