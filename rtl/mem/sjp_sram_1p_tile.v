// One IHP SG13G2 one-port SRAM macro with its test port tied off
module sjp_sram_1p_tile #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096,
    parameter DEPTH = 1024,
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

  localparam [WIDTH-1:0] ALL_BITS = {WIDTH{1'b1}};
  localparam [WIDTH-1:0] NO_BITS = {WIDTH{1'b0}};
  localparam [ADDRESS_BITS-1:0] NO_ADDRESS = {ADDRESS_BITS{1'b0}};

  // A_DLY must be tied high, as the macro datasheet requires
  generate
    if (DEPTH == 1024 && WIDTH == 64) begin : g_1024x64
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BM(ALL_BITS),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR(NO_ADDRESS),
          .A_BIST_DIN(NO_BITS),
          .A_BIST_BM(NO_BITS)
      );
    end else if (DEPTH == 512 && WIDTH == 64) begin : g_512x64
      RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BM(ALL_BITS),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR(NO_ADDRESS),
          .A_BIST_DIN(NO_BITS),
          .A_BIST_BM(NO_BITS)
      );
    end else if (DEPTH == 512) begin : g_512x32
      RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BM(ALL_BITS),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR(NO_ADDRESS),
          .A_BIST_DIN(NO_BITS),
          .A_BIST_BM(NO_BITS)
      );
    end else if (DEPTH == 256 && WIDTH == 64) begin : g_256x64
      RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BM(ALL_BITS),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR(NO_ADDRESS),
          .A_BIST_DIN(NO_BITS),
          .A_BIST_BM(NO_BITS)
      );
    end else if (DEPTH == 256) begin : g_256x32
      RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BM(ALL_BITS),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR(NO_ADDRESS),
          .A_BIST_DIN(NO_BITS),
          .A_BIST_BM(NO_BITS)
      );
    end else begin : g_1024x32
      RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(wdata),
          .A_DLY(1'b1),
          .A_DOUT(rdata),
          .A_BM(ALL_BITS),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR(NO_ADDRESS),
          .A_BIST_DIN(NO_BITS),
          .A_BIST_BM(NO_BITS)
      );
    end
  endgenerate

endmodule
