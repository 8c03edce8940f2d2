// Netlist simulation model of RM_IHPSG13_2P_512x32_c2_bm_bist
module RM_IHPSG13_2P_512x32_c2_bm_bist (
    A_CLK,
    A_MEN,
    A_WEN,
    A_REN,
    A_ADDR,
    A_DIN,
    A_DLY,
    A_DOUT,
    A_BM,
    A_BIST_CLK,
    A_BIST_EN,
    A_BIST_MEN,
    A_BIST_WEN,
    A_BIST_REN,
    A_BIST_ADDR,
    A_BIST_DIN,
    A_BIST_BM,
    B_CLK,
    B_MEN,
    B_WEN,
    B_REN,
    B_ADDR,
    B_DIN,
    B_DLY,
    B_DOUT,
    B_BM,
    B_BIST_CLK,
    B_BIST_EN,
    B_BIST_MEN,
    B_BIST_WEN,
    B_BIST_REN,
    B_BIST_ADDR,
    B_BIST_DIN,
    B_BIST_BM
);

  input A_CLK;
  input A_MEN;
  input A_WEN;
  input A_REN;
  input [8:0] A_ADDR;
  input [31:0] A_DIN;
  output [31:0] A_DOUT;
  input [31:0] A_BM;
  input B_CLK;
  input B_MEN;
  input B_WEN;
  input B_REN;
  input [8:0] B_ADDR;
  output [31:0] B_DOUT;
  /* verilator lint_off UNUSEDSIGNAL */
  // delay trim, port B write data and mask, test ports, tied off in the wrappers
  input A_DLY;
  input A_BIST_CLK;
  input A_BIST_EN;
  input A_BIST_MEN;
  input A_BIST_WEN;
  input A_BIST_REN;
  input [8:0] A_BIST_ADDR;
  input [31:0] A_BIST_DIN;
  input [31:0] A_BIST_BM;
  input [31:0] B_DIN;
  input B_DLY;
  input [31:0] B_BM;
  input B_BIST_CLK;
  input B_BIST_EN;
  input B_BIST_MEN;
  input B_BIST_WEN;
  input B_BIST_REN;
  input [8:0] B_BIST_ADDR;
  input [31:0] B_BIST_DIN;
  input [31:0] B_BIST_BM;
  /* verilator lint_on UNUSEDSIGNAL */

  sjp_sram_2p_model #(
      .ADDRESS_BITS(9),
      .WIDTH(32)
  ) u_model (
      .a_clk (A_CLK),
      .a_men (A_MEN),
      .a_wen (A_WEN),
      .a_ren (A_REN),
      .a_addr(A_ADDR),
      .a_din (A_DIN),
      .a_bm  (A_BM),
      .a_dout(A_DOUT),
      .b_clk (B_CLK),
      .b_men (B_MEN),
      .b_wen (B_WEN),
      .b_ren (B_REN),
      .b_addr(B_ADDR),
      .b_dout(B_DOUT)
  );

endmodule
