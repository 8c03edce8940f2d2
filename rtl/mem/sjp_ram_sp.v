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

  wire [WIDTH-1:0] ram_macro_data;

  // Synthesis maps an array over 4,096 bits to SRAM macros. Simulation keeps
  // the model below, which reads like the macro.
`ifdef SYNTHESIS
  localparam USE_MACRO = (DEPTH * WIDTH > 4096) ? 1 : 0;
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
      sjp_sram_sp_macro #(
          .LANES(LANES),
          .CONTEXTS(CONTEXTS),
          .MAX_BITS(MAX_BITS),
          .DEPTH(DEPTH),
          .WIDTH(WIDTH),
          .ADDRESS_BITS(ADDRESS_BITS)
      ) u_macro (
          .clk(clk),
          .en(en),
          .we(we),
          .addr(addr),
          .wdata(wdata),
          .rdata(ram_macro_data)
      );
    end else begin : g_model
      reg [WIDTH-1:0] ram_array  [0:DEPTH-1];
      reg [WIDTH-1:0] model_data;

      // macro model
      always @(posedge clk) begin
        if (en && we) ram_array[addr] <= wdata;
        if (en && !we) model_data <= ram_array[addr];
      end

      assign ram_macro_data = model_data;
    end
  endgenerate

  // output register next to the macro
  always @(posedge clk) rdata <= ram_macro_data;

endmodule
