// One read port, one write port RAM built from SG13G2 two-port SRAM macros.
// The array is cut into tiles of 1,024, 512, 256 or 64 words by 32 bits, each
// written on port A and read on port B. The row of tiles that was last read
// steers the output mux, and the output keeps the last word read until the
// next read.
module sjp_sram_1r1w_macro #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096,
    parameter DEPTH = 1024,
    parameter WIDTH = 32,
    parameter ADDRESS_BITS = $clog2(DEPTH)
) (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input wr_en;
  input [ADDRESS_BITS-1:0] wr_addr;
  input [WIDTH-1:0] wr_data;
  input rd_en;
  input [ADDRESS_BITS-1:0] rd_addr;
  output [WIDTH-1:0] rd_data;

  localparam TILE_WIDTH = 32;
  localparam SMALLEST_TILE = 64;
  `include "sjp_sram_tiling.vh"

  wire [TILE_ADDRESS_BITS-1:0] tile_wr_addr;
  wire [TILE_ADDRESS_BITS-1:0] tile_rd_addr;
  wire [PADDED_WIDTH-1:0] padded_wr_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // pad bits of the last column are never read
  wire [PADDED_WIDTH-1:0] padded_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TILES-1:0] tile_wr_en;
  wire [TILES-1:0] tile_rd_en;
  wire [TILES*PADDED_WIDTH-1:0] tile_rd_data;

  genvar tile;
  genvar column;

  // addresses and data fitted to the tiles
  generate
    if (ADDRESS_BITS >= TILE_ADDRESS_BITS) begin : g_address
      assign tile_wr_addr = wr_addr[TILE_ADDRESS_BITS-1:0];
      assign tile_rd_addr = rd_addr[TILE_ADDRESS_BITS-1:0];
    end else begin : g_short_address
      assign tile_wr_addr = {{(TILE_ADDRESS_BITS - ADDRESS_BITS) {1'b0}}, wr_addr};
      assign tile_rd_addr = {{(TILE_ADDRESS_BITS - ADDRESS_BITS) {1'b0}}, rd_addr};
    end

    assign padded_wr_data[WIDTH-1:0] = wr_data;
    if (PADDED_WIDTH > WIDTH) begin : g_pad
      assign padded_wr_data[PADDED_WIDTH-1:WIDTH] = {(PADDED_WIDTH - WIDTH) {1'b0}};
    end
  endgenerate

  assign rd_data = padded_rd_data[WIDTH-1:0];

  // tile row select
  generate
    if (TILES > 1) begin : g_rows
      wire [SELECT_BITS-1:0] wr_select = wr_addr[ADDRESS_BITS-1:TILE_ADDRESS_BITS];
      wire [SELECT_BITS-1:0] rd_select = rd_addr[ADDRESS_BITS-1:TILE_ADDRESS_BITS];
      reg  [SELECT_BITS-1:0] read_select;

      always @(posedge clk) if (rd_en) read_select <= rd_select;

      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_enable
        localparam [SELECT_BITS-1:0] TILE_SELECT = tile;
        assign tile_wr_en[tile] = wr_en && (wr_select == TILE_SELECT);
        assign tile_rd_en[tile] = rd_en && (rd_select == TILE_SELECT);
      end

      assign padded_rd_data = tile_rd_data[read_select*PADDED_WIDTH+:PADDED_WIDTH];
    end else begin : g_one_row
      assign tile_wr_en = wr_en;
      assign tile_rd_en = rd_en;
      assign padded_rd_data = tile_rd_data;
    end
  endgenerate

  // macro tiles
  generate
    for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        sjp_sram_2p_tile #(
            .LANES(LANES),
            .CONTEXTS(CONTEXTS),
            .MAX_BITS(MAX_BITS),
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .clk(clk),
            .wr_en(tile_wr_en[tile]),
            .wr_addr(tile_wr_addr),
            .wr_data(padded_wr_data[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_en(tile_rd_en[tile]),
            .rd_addr(tile_rd_addr),
            .rd_data(tile_rd_data[tile*PADDED_WIDTH+column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  endgenerate

endmodule
