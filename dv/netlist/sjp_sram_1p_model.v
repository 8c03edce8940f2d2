// Behavioural model of an SG13G2 one-port SRAM macro for netlist simulation
module sjp_sram_1p_model #(
    parameter ADDRESS_BITS = 10,
    parameter WIDTH = 32
) (
    clk,
    men,
    wen,
    ren,
    addr,
    din,
    bm,
    dout
);

  input clk;
  input men;
  input wen;
  input ren;
  input [ADDRESS_BITS-1:0] addr;
  input [WIDTH-1:0] din;
  input [WIDTH-1:0] bm;
  output reg [WIDTH-1:0] dout;

  reg [WIDTH-1:0] model_array[0:(1<<ADDRESS_BITS)-1];
  wire [WIDTH-1:0] model_merged = (model_array[addr] & ~bm) | (din & bm);

  // An unknown enable or address spoils the output word, so unknowns from the
  // netlist show at the macro outputs instead of reading as a clean word.
  always @(posedge clk) begin
    if (men === 1'b1 && wen === 1'b1 && ^addr !== 1'bx) begin
      model_array[addr] <= model_merged;
      if (ren === 1'b1) dout <= model_merged;
    end else if (men === 1'b1 && ren === 1'b1 && wen === 1'b0) begin
      dout <= model_array[addr];
    end else if (men !== 1'b0 && (wen !== 1'b0 || ren !== 1'b0)) begin
      dout <= {WIDTH{1'bx}};
    end
  end

endmodule
