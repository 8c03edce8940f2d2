// Single-port RAM with its output register
module sjp_ram_sp #(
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
  output reg [WIDTH-1:0] rdata;

  reg [WIDTH-1:0] ram_array[0:DEPTH-1];
  reg [WIDTH-1:0] ram_macro_data;

  // macro model
  always @(posedge clk) begin
    if (en && we) ram_array[addr] <= wdata;
    if (en && !we) ram_macro_data <= ram_array[addr];
  end

  // output register next to the macro
  always @(posedge clk) rdata <= ram_macro_data;

endmodule
