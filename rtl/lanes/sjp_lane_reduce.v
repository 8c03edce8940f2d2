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

  // Each fold replaces high * 2^32 by high * c. The bounds below follow the
  // largest input through the first two folds. When the third fold can still
  // carry out of 32 bits, a conditional fourth fold is built after it. For the
  // sums of the lanes and the tree (72 bits at most, c below 2^12) it cannot.
  localparam FOLD1_HIGH = INPUT_BITS - WORD;
  localparam FOLD1_BITS = ((FOLD1_HIGH + C_BITS > WORD) ? FOLD1_HIGH + C_BITS : WORD) + 1;
  localparam FOLD2_HIGH = FOLD1_BITS - WORD;
  localparam FOLD2_BITS = ((FOLD2_HIGH + C_BITS > WORD) ? FOLD2_HIGH + C_BITS : WORD) + 1;
  localparam FOLD3_HIGH = FOLD2_BITS - WORD;
  localparam FOLD3_BITS = WORD + 1;

  localparam BOUND_BITS = 128;
  localparam [BOUND_BITS-1:0] WORD_MAX = {{(BOUND_BITS - WORD) {1'b0}}, {WORD{1'b1}}};
  localparam [BOUND_BITS-1:0] C_MAX = {{(BOUND_BITS - C_BITS) {1'b0}}, {C_BITS{1'b1}}};
  localparam [BOUND_BITS-1:0] INPUT_MAX = {{(BOUND_BITS - INPUT_BITS) {1'b0}}, {INPUT_BITS{1'b1}}};
  localparam [BOUND_BITS-1:0] FOLD1_MAX = WORD_MAX + (INPUT_MAX >> WORD) * C_MAX;
  localparam [BOUND_BITS-1:0] FOLD2_MAX = WORD_MAX + (FOLD1_MAX >> WORD) * C_MAX;
  localparam [BOUND_BITS-1:0] FOLD3_LIMIT = (WORD_MAX + 1'b1) << 1;
  localparam FINAL_FOLD = (FOLD2_MAX + C_MAX >= FOLD3_LIMIT) ? 1 : 0;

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

  // third fold
  wire [FOLD3_BITS-1:0] reduce_low2 = {1'b0, reduce_fold2_s2[WORD-1:0]};
  wire [FOLD3_BITS-1:0] reduce_high2 = {
    {(FOLD3_BITS - FOLD3_HIGH) {1'b0}}, reduce_fold2_s2[FOLD2_BITS-1:WORD]
  };
  wire [FOLD3_BITS-1:0] reduce_c2 = {{(FOLD3_BITS - C_BITS) {1'b0}}, reduce_c_s2};
  // Without a fourth fold the carry of the third is only watched by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FOLD3_BITS-1:0] reduce_fold3 = reduce_low2 + reduce_high2 * reduce_c2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD-1:0] reduce_final;

  generate
    if (FINAL_FOLD) begin : g_final_fold
      assign reduce_final = reduce_fold3[WORD] ? reduce_fold3[WORD-1:0] + reduce_c2[WORD-1:0] :
          reduce_fold3[WORD-1:0];
    end else begin : g_no_final_fold
      assign reduce_final = reduce_fold3[WORD-1:0];
    end
  endgenerate

  always @(posedge clk) reduce_out_value <= reduce_final;

endmodule
