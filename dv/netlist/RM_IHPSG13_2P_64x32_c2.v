// Netlist simulation model of RM_IHPSG13_2P_64x32_c2
module RM_IHPSG13_2P_64x32_c2 (
    A_CLK,
    A_MEN,
    A_WEN,
    A_REN,
    A_ADDR,
    A_DIN,
    A_DLY,
    A_DOUT,
    B_CLK,
    B_MEN,
    B_WEN,
    B_REN,
    B_ADDR,
    B_DIN,
    B_DLY,
    B_DOUT
);

  input A_CLK;
  input A_MEN;
  input A_WEN;
  input A_REN;
  input [5:0] A_ADDR;
  input [31:0] A_DIN;
  output [31:0] A_DOUT;
  input B_CLK;
  input B_MEN;
  input B_WEN;
  input B_REN;
  input [5:0] B_ADDR;
  output [31:0] B_DOUT;
  /* verilator lint_off UNUSEDSIGNAL */
  // delay trim, port B write data, tied off in the wrappers
  input A_DLY;
  input [31:0] B_DIN;
  input B_DLY;
  /* verilator lint_on UNUSEDSIGNAL */

  sjp_sram_2p_model #(
      .ADDRESS_BITS(6),
      .WIDTH(32)
  ) u_model (
      .a_clk (A_CLK),
      .a_men (A_MEN),
      .a_wen (A_WEN),
      .a_ren (A_REN),
      .a_addr(A_ADDR),
      .a_din (A_DIN),
      .a_bm  ({32{1'b1}}),
      .a_dout(A_DOUT),
      .b_clk (B_CLK),
      .b_men (B_MEN),
      .b_wen (B_WEN),
      .b_ren (B_REN),
      .b_addr(B_ADDR),
      .b_dout(B_DOUT)
  );

endmodule
