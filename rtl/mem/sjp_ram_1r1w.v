// One read port, one write port RAM with its output register
module sjp_ram_1r1w #(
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
  output reg [WIDTH-1:0] rd_data;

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
      sjp_sram_1r1w_macro #(
          .LANES(LANES),
          .CONTEXTS(CONTEXTS),
          .MAX_BITS(MAX_BITS),
          .DEPTH(DEPTH),
          .WIDTH(WIDTH),
          .ADDRESS_BITS(ADDRESS_BITS)
      ) u_macro (
          .clk(clk),
          .wr_en(wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en(rd_en),
          .rd_addr(rd_addr),
          .rd_data(ram_macro_data)
      );
    end else begin : g_model
      reg [WIDTH-1:0] ram_array  [0:DEPTH-1];
      reg [WIDTH-1:0] model_data;

      // macro model
      // A read of the address being written returns the old word here. The
      // macro does not promise that, so no client may depend on it.
      always @(posedge clk) begin
        if (wr_en) ram_array[wr_addr] <= wr_data;
        if (rd_en) model_data <= ram_array[rd_addr];
      end

      assign ram_macro_data = model_data;
    end
  endgenerate

  // output register next to the macro
  always @(posedge clk) rd_data <= ram_macro_data;

endmodule
