// One-port RAM built from SG13G2 SRAM macros. The array is cut into tiles of
// 1,024, 512 or 256 words and 32 or 64 bits. The upper address bits enable
// one row of tiles, and the row that was last read steers the output mux.
// Like the macro, the output keeps the last word read until the next read.
module sjp_sram_sp_macro #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096,
    parameter DEPTH = 4096,
    parameter WIDTH = 32,
    parameter ADDRESS_BITS = $clog2(DEPTH)
) (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input en;
  input we;
  input [ADDRESS_BITS-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

  localparam TILE_WIDTH = (WIDTH > 32) ? 64 : 32;
  localparam SMALLEST_TILE = 256;
  `include "sjp_sram_tiling.vh"

  wire [TILE_ADDRESS_BITS-1:0] tile_addr;
  wire [PADDED_WIDTH-1:0] padded_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // pad bits of the last column are never read
  wire [PADDED_WIDTH-1:0] padded_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TILES-1:0] tile_en;
  wire [TILES*PADDED_WIDTH-1:0] tile_rdata;

  genvar tile;
  genvar column;

  // address and data fitted to the tiles
  generate
    if (ADDRESS_BITS >= TILE_ADDRESS_BITS) begin : g_address
      assign tile_addr = addr[TILE_ADDRESS_BITS-1:0];
    end else begin : g_short_address
      assign tile_addr = {{(TILE_ADDRESS_BITS - ADDRESS_BITS) {1'b0}}, addr};
    end

    assign padded_wdata[WIDTH-1:0] = wdata;
    if (PADDED_WIDTH > WIDTH) begin : g_pad
      assign padded_wdata[PADDED_WIDTH-1:WIDTH] = {(PADDED_WIDTH - WIDTH) {1'b0}};
    end
  endgenerate

  assign rdata = padded_rdata[WIDTH-1:0];

  // tile row select
  generate
    if (TILES > 1) begin : g_rows
      wire [SELECT_BITS-1:0] select = addr[ADDRESS_BITS-1:TILE_ADDRESS_BITS];
      reg  [SELECT_BITS-1:0] read_select;

      always @(posedge clk) if (en && !we) read_select <= select;

      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_enable
        localparam [SELECT_BITS-1:0] TILE_SELECT = tile;
        assign tile_en[tile] = en && (select == TILE_SELECT);
      end

      assign padded_rdata = tile_rdata[read_select*PADDED_WIDTH+:PADDED_WIDTH];
    end else begin : g_one_row
      assign tile_en = en;
      assign padded_rdata = tile_rdata;
    end
  endgenerate

  // macro tiles
  generate
    for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        sjp_sram_1p_tile #(
            .LANES(LANES),
            .CONTEXTS(CONTEXTS),
            .MAX_BITS(MAX_BITS),
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .clk(clk),
            .en(tile_en[tile]),
            .we(we),
            .addr(tile_addr),
            .wdata(padded_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
            .rdata(tile_rdata[tile*PADDED_WIDTH+column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  endgenerate

endmodule
