// Netlist simulation model of RM_IHPSG13_1P_1024x64_c2_bm_bist
module RM_IHPSG13_1P_1024x64_c2_bm_bist (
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
    A_BIST_BM
);

  input A_CLK;
  input A_MEN;
  input A_WEN;
  input A_REN;
  input [9:0] A_ADDR;
  input [63:0] A_DIN;
  /* verilator lint_off UNUSEDSIGNAL */
  // delay trim and test port, tied off in the wrappers
  input A_DLY;
  input A_BIST_CLK;
  input A_BIST_EN;
  input A_BIST_MEN;
  input A_BIST_WEN;
  input A_BIST_REN;
  input [9:0] A_BIST_ADDR;
  input [63:0] A_BIST_DIN;
  input [63:0] A_BIST_BM;
  /* verilator lint_on UNUSEDSIGNAL */
  output [63:0] A_DOUT;
  input [63:0] A_BM;

  sjp_sram_1p_model #(
      .ADDRESS_BITS(10),
      .WIDTH(64)
  ) u_model (
      .clk (A_CLK),
      .men (A_MEN),
      .wen (A_WEN),
      .ren (A_REN),
      .addr(A_ADDR),
      .din (A_DIN),
      .bm  (A_BM),
      .dout(A_DOUT)
  );

endmodule
