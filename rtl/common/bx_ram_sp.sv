// Single-port RAM

module bx_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 write_i,
    input  logic [ADDRESS_W-1:0] address_i,
    input  logic [    WIDTH-1:0] wdata_i,
    output logic [    WIDTH-1:0] rdata_o
);

  // Every request, write included, returns the word as it was before the request, and rdata_o holds between requests.

`ifdef BX_FAKERAM
  // Candidate macros and their area in square micrometres with the 2 um placement halo
  localparam int unsigned KINDS = 5;
  localparam int unsigned MACRO_DEPTHS[KINDS] = '{2048, 256, 256, 128, 64};
  localparam int unsigned MACRO_WIDTHS[KINDS] = '{39, 256, 32, 64, 256};
  localparam int unsigned MACRO_AREAS[KINDS] = '{4151, 3278, 569, 530, 1892};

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

  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH) > MACRO_MIN_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Behavioural array
  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (write_i) begin
          memory_q[address_i] <= wdata_i;
        end
        rdata_q <= memory_q[address_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifdef BX_FAKERAM
  // Tiled macros
  if (USE_MACRO) begin : g_macro
    localparam int unsigned KIND = pick_kind();
    localparam int unsigned MACRO_DEPTH = MACRO_DEPTHS[KIND];
    localparam int unsigned MACRO_WIDTH = MACRO_WIDTHS[KIND];
    localparam int unsigned MACRO_ADDRESS_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDRESS_W-1:0] macro_address;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_q;
    logic [PADDED_W-1:0] wdata_padded;
    logic [ROWS-1:0][PADDED_W-1:0] row_rdata;

    // Split the address
    assign macro_address = MACRO_ADDRESS_W'(address_i);
    assign row = (ROWS > 1) ? ROW_W'(address_i >> MACRO_ADDRESS_W) : '0;
    assign wdata_padded = PADDED_W'(wdata_i);

    // Remember the row of the last request
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic enable;
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign enable = req_i && (row == ROW_W'(r));
        assign tile_wdata = wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (KIND)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk_i),
                .ce_in(enable),
                .we_in(write_i),
                .addr_in(macro_address),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk(clk_i),
                .ce_in(enable),
                .we_in(write_i),
                .addr_in(macro_address),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          2: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(clk_i),
                .ce_in(enable),
                .we_in(write_i),
                .addr_in(macro_address),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          3: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(clk_i),
                .ce_in(enable),
                .we_in(write_i),
                .addr_in(macro_address),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          default:
          begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk(clk_i),
                .ce_in(enable),
                .we_in(write_i),
                .addr_in(macro_address),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
        endcase
      end
    end

    assign rdata_o = row_rdata[row_q][WIDTH-1:0];
  end
`endif

`ifndef SYNTHESIS
  if (DEPTH < 2 ** ADDRESS_W) begin : g_range_check
    AddressInRange :
    assert property (@(posedge clk_i) req_i |-> address_i <= ADDRESS_W'(DEPTH - 1));
  end
`endif

endmodule
