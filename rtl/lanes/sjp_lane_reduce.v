// Fold reducer modulo 2^32 - c, three cycles from a registered input
module sjp_lane_reduce #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096,
    parameter INPUT_BITS = 72
) (
    clk,
    reduce_in_value,
    reduce_in_c,
    reduce_out_value
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD = 32;
  localparam C_BITS = LOP_BUS - LOP_MOD_C;

  // Each fold replaces high * 2^32 by high * c. For sums up to 72 bits and c
  // below 4096 the third fold already lands below 2^32, so the conditional
  // fold after it only matters for wider inputs.
  localparam FOLD1_HIGH = INPUT_BITS - WORD;
  localparam FOLD1_BITS = ((FOLD1_HIGH + C_BITS > WORD) ? FOLD1_HIGH + C_BITS : WORD) + 1;
  localparam FOLD2_HIGH = FOLD1_BITS - WORD;
  localparam FOLD2_BITS = ((FOLD2_HIGH + C_BITS > WORD) ? FOLD2_HIGH + C_BITS : WORD) + 1;
  localparam FOLD3_HIGH = FOLD2_BITS - WORD;
  localparam FOLD3_BITS = WORD + 1;

  input clk;
  input [INPUT_BITS-1:0] reduce_in_value;
  input [C_BITS-1:0] reduce_in_c;
  output reg [WORD-1:0] reduce_out_value;

  reg [FOLD1_BITS-1:0] reduce_fold1_s1;
  reg [FOLD2_BITS-1:0] reduce_fold2_s2;
  reg [C_BITS-1:0] reduce_c_s1;
  reg [C_BITS-1:0] reduce_c_s2;

  // first fold
  wire [FOLD1_BITS-1:0] reduce_low0 = {{(FOLD1_BITS - WORD) {1'b0}}, reduce_in_value[WORD-1:0]};
  wire [FOLD1_BITS-1:0] reduce_high0 = {
    {(FOLD1_BITS - FOLD1_HIGH) {1'b0}}, reduce_in_value[INPUT_BITS-1:WORD]
  };
  wire [FOLD1_BITS-1:0] reduce_c0 = {{(FOLD1_BITS - C_BITS) {1'b0}}, reduce_in_c};

  always @(posedge clk) begin
    reduce_fold1_s1 <= reduce_low0 + reduce_high0 * reduce_c0;
    reduce_c_s1 <= reduce_in_c;
  end

  // second fold
  wire [FOLD2_BITS-1:0] reduce_low1 = {{(FOLD2_BITS - WORD) {1'b0}}, reduce_fold1_s1[WORD-1:0]};
  wire [FOLD2_BITS-1:0] reduce_high1 = {
    {(FOLD2_BITS - FOLD2_HIGH) {1'b0}}, reduce_fold1_s1[FOLD1_BITS-1:WORD]
  };
  wire [FOLD2_BITS-1:0] reduce_c1 = {{(FOLD2_BITS - C_BITS) {1'b0}}, reduce_c_s1};

  always @(posedge clk) begin
    reduce_fold2_s2 <= reduce_low1 + reduce_high1 * reduce_c1;
    reduce_c_s2 <= reduce_c_s1;
  end

  // third fold and the final conditional fold
  wire [FOLD3_BITS-1:0] reduce_low2 = {1'b0, reduce_fold2_s2[WORD-1:0]};
  wire [FOLD3_BITS-1:0] reduce_high2 = {
    {(FOLD3_BITS - FOLD3_HIGH) {1'b0}}, reduce_fold2_s2[FOLD2_BITS-1:WORD]
  };
  wire [FOLD3_BITS-1:0] reduce_c2 = {{(FOLD3_BITS - C_BITS) {1'b0}}, reduce_c_s2};
  wire [FOLD3_BITS-1:0] reduce_fold3 = reduce_low2 + reduce_high2 * reduce_c2;
  wire [WORD-1:0] reduce_final = reduce_fold3[WORD] ?
      reduce_fold3[WORD-1:0] + reduce_c2[WORD-1:0] : reduce_fold3[WORD-1:0];

  always @(posedge clk) reduce_out_value <= reduce_final;

endmodule
