// Behavioural model of an SG13G2 two-port SRAM macro for netlist simulation
module sjp_sram_2p_model #(
    parameter ADDRESS_BITS = 10,
    parameter WIDTH = 32
) (
    a_clk,
    a_men,
    a_wen,
    a_ren,
    a_addr,
    a_din,
    a_bm,
    a_dout,
    b_clk,
    b_men,
    b_wen,
    b_ren,
    b_addr,
    b_dout
);

  input a_clk;
  input a_men;
  input a_wen;
  input a_ren;
  input [ADDRESS_BITS-1:0] a_addr;
  input [WIDTH-1:0] a_din;
  input [WIDTH-1:0] a_bm;
  output reg [WIDTH-1:0] a_dout;
  input b_clk;
  input b_men;
  input b_wen;
  input b_ren;
  input [ADDRESS_BITS-1:0] b_addr;
  output reg [WIDTH-1:0] b_dout;

  reg [WIDTH-1:0] model_array[0:(1<<ADDRESS_BITS)-1];
  wire [WIDTH-1:0] model_merged = (model_array[a_addr] & ~a_bm) | (a_din & a_bm);
  wire model_a_write = a_men === 1'b1 && a_wen === 1'b1;

  // port A writes and reads
  always @(posedge a_clk) begin
    if (model_a_write && ^a_addr !== 1'bx) begin
      model_array[a_addr] <= model_merged;
      if (a_ren === 1'b1) a_dout <= model_merged;
    end else if (a_men === 1'b1 && a_ren === 1'b1 && a_wen === 1'b0) begin
      a_dout <= model_array[a_addr];
    end else if (a_men !== 1'b0 && (a_wen !== 1'b0 || a_ren !== 1'b0)) begin
      a_dout <= {WIDTH{1'bx}};
    end
  end

  // port B reads
  // Port B writes are not modelled, because no wrapper writes through it, so
  // one spoils the output. A read of the word that port A writes in the same
  // cycle returns unknown data, because the macro does not define it.
  always @(posedge b_clk) begin
    if (b_men === 1'b1 && b_ren === 1'b1 && b_wen === 1'b0) begin
      b_dout <= (model_a_write && a_addr == b_addr) ? {WIDTH{1'bx}} : model_array[b_addr];
    end else if (b_men !== 1'b0 && (b_wen !== 1'b0 || b_ren !== 1'b0)) begin
      b_dout <= {WIDTH{1'bx}};
    end
  end

endmodule
