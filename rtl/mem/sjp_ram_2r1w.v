// Two read ports and one write port, built from two copies of a 1R1W RAM
module sjp_ram_2r1w #(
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
    rd0_en,
    rd0_addr,
    rd0_data,
    rd1_en,
    rd1_addr,
    rd1_data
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
  input rd0_en;
  input [ADDRESS_BITS-1:0] rd0_addr;
  output [WIDTH-1:0] rd0_data;
  input rd1_en;
  input [ADDRESS_BITS-1:0] rd1_addr;
  output [WIDTH-1:0] rd1_data;

  // every write goes to both copies
  sjp_ram_1r1w #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .ADDRESS_BITS(ADDRESS_BITS)
  ) u_copy0 (
      .clk(clk),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en(rd0_en),
      .rd_addr(rd0_addr),
      .rd_data(rd0_data)
  );

  sjp_ram_1r1w #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .ADDRESS_BITS(ADDRESS_BITS)
  ) u_copy1 (
      .clk(clk),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en(rd1_en),
      .rd_addr(rd1_addr),
      .rd_data(rd1_data)
  );

endmodule
