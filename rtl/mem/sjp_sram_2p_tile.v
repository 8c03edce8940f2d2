// One IHP SG13G2 two-port SRAM macro, written on port A and read on port B
module sjp_sram_2p_tile #(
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

  localparam [WIDTH-1:0] ALL_BITS = {WIDTH{1'b1}};
  localparam [WIDTH-1:0] NO_BITS = {WIDTH{1'b0}};
  localparam [ADDRESS_BITS-1:0] NO_ADDRESS = {ADDRESS_BITS{1'b0}};

  /* verilator lint_off UNUSEDSIGNAL */
  // port A only writes, so its data output stays open
  wire [WIDTH-1:0] write_port_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // A_DLY and B_DLY must be tied high, as the macro datasheet requires
  generate
    if (DEPTH == 512) begin : g_512x32
      RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(wr_en),
          .A_WEN(wr_en),
          .A_REN(1'b0),
          .A_ADDR(wr_addr),
          .A_DIN(wr_data),
          .A_DLY(1'b1),
          .A_DOUT(write_port_data),
          .A_BM(ALL_BITS),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR(NO_ADDRESS),
          .A_BIST_DIN(NO_BITS),
          .A_BIST_BM(NO_BITS),
          .B_CLK(clk),
          .B_MEN(rd_en),
          .B_WEN(1'b0),
          .B_REN(rd_en),
          .B_ADDR(rd_addr),
          .B_DIN(NO_BITS),
          .B_DLY(1'b1),
          .B_DOUT(rd_data),
          .B_BM(NO_BITS),
          .B_BIST_CLK(1'b0),
          .B_BIST_EN(1'b0),
          .B_BIST_MEN(1'b0),
          .B_BIST_WEN(1'b0),
          .B_BIST_REN(1'b0),
          .B_BIST_ADDR(NO_ADDRESS),
          .B_BIST_DIN(NO_BITS),
          .B_BIST_BM(NO_BITS)
      );
    end else if (DEPTH == 256) begin : g_256x32
      RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(wr_en),
          .A_WEN(wr_en),
          .A_REN(1'b0),
          .A_ADDR(wr_addr),
          .A_DIN(wr_data),
          .A_DLY(1'b1),
          .A_DOUT(write_port_data),
          .A_BM(ALL_BITS),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR(NO_ADDRESS),
          .A_BIST_DIN(NO_BITS),
          .A_BIST_BM(NO_BITS),
          .B_CLK(clk),
          .B_MEN(rd_en),
          .B_WEN(1'b0),
          .B_REN(rd_en),
          .B_ADDR(rd_addr),
          .B_DIN(NO_BITS),
          .B_DLY(1'b1),
          .B_DOUT(rd_data),
          .B_BM(NO_BITS),
          .B_BIST_CLK(1'b0),
          .B_BIST_EN(1'b0),
          .B_BIST_MEN(1'b0),
          .B_BIST_WEN(1'b0),
          .B_BIST_REN(1'b0),
          .B_BIST_ADDR(NO_ADDRESS),
          .B_BIST_DIN(NO_BITS),
          .B_BIST_BM(NO_BITS)
      );
    end else if (DEPTH == 64) begin : g_64x32
      RM_IHPSG13_2P_64x32_c2 u_macro (
          .A_CLK (clk),
          .A_MEN (wr_en),
          .A_WEN (wr_en),
          .A_REN (1'b0),
          .A_ADDR(wr_addr),
          .A_DIN (wr_data),
          .A_DLY (1'b1),
          .A_DOUT(write_port_data),
          .B_CLK (clk),
          .B_MEN (rd_en),
          .B_WEN (1'b0),
          .B_REN (rd_en),
          .B_ADDR(rd_addr),
          .B_DIN (NO_BITS),
          .B_DLY (1'b1),
          .B_DOUT(rd_data)
      );
    end else begin : g_1024x32
      RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(wr_en),
          .A_WEN(wr_en),
          .A_REN(1'b0),
          .A_ADDR(wr_addr),
          .A_DIN(wr_data),
          .A_DLY(1'b1),
          .A_DOUT(write_port_data),
          .A_BM(ALL_BITS),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR(NO_ADDRESS),
          .A_BIST_DIN(NO_BITS),
          .A_BIST_BM(NO_BITS),
          .B_CLK(clk),
          .B_MEN(rd_en),
          .B_WEN(1'b0),
          .B_REN(rd_en),
          .B_ADDR(rd_addr),
          .B_DIN(NO_BITS),
          .B_DLY(1'b1),
          .B_DOUT(rd_data),
          .B_BM(NO_BITS),
          .B_BIST_CLK(1'b0),
          .B_BIST_EN(1'b0),
          .B_BIST_MEN(1'b0),
          .B_BIST_WEN(1'b0),
          .B_BIST_REN(1'b0),
          .B_BIST_ADDR(NO_ADDRESS),
          .B_BIST_DIN(NO_BITS),
          .B_BIST_BM(NO_BITS)
      );
    end
  endgenerate

endmodule
