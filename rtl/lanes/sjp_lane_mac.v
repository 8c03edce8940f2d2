// Lane multiply-accumulate. Operands are registered, multiplied in two stages
// (two 32x16 partial products, then their sum), and added into one of the
// accumulators of the operation's slot. The accumulate stage reads and writes
// the accumulator in the same cycle, so back-to-back operations into one
// accumulator need no bypass. A finished sum goes through the fold reducer.
module sjp_lane_mac #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096,
    parameter TAG_BITS = 1
) (
    clk,
    rst_n,
    mac_valid_s4,
    mac_a_s4,
    mac_b_s4,
    mac_index_s4,
    mac_clear_s4,
    mac_last_s4,
    mac_c_s4,
    mac_tag_s4,
    mac_valid_s11,
    mac_value_s11,
    mac_c_s11,
    mac_tag_s11
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD = 32;
  localparam HALF = 16;
  localparam PRODUCT_BITS = 2 * WORD;
  localparam PARTIAL_BITS = WORD + HALF;
  localparam ACC_BITS = 72;
  localparam C_BITS = LOP_BUS - LOP_MOD_C;
  localparam INDEX_BITS = $clog2(SLOTS * ACCS);

  input clk;
  input rst_n;
  input mac_valid_s4;
  input [WORD-1:0] mac_a_s4;
  input [WORD-1:0] mac_b_s4;
  input [INDEX_BITS-1:0] mac_index_s4;
  input mac_clear_s4;
  input mac_last_s4;
  input [C_BITS-1:0] mac_c_s4;
  input [TAG_BITS-1:0] mac_tag_s4;
  output reg mac_valid_s11;
  output [WORD-1:0] mac_value_s11;
  output reg [C_BITS-1:0] mac_c_s11;
  output reg [TAG_BITS-1:0] mac_tag_s11;

  // control pipeline
  reg mac_valid_s5;
  reg mac_valid_s6;
  reg mac_valid_s7;
  reg mac_valid_s8;
  reg mac_valid_s9;
  reg mac_valid_s10;
  reg mac_last_s5;
  reg mac_last_s6;
  reg mac_last_s7;
  reg mac_clear_s5;
  reg mac_clear_s6;
  reg mac_clear_s7;
  reg [INDEX_BITS-1:0] mac_index_s5;
  reg [INDEX_BITS-1:0] mac_index_s6;
  reg [INDEX_BITS-1:0] mac_index_s7;
  reg [C_BITS-1:0] mac_c_s5;
  reg [C_BITS-1:0] mac_c_s6;
  reg [C_BITS-1:0] mac_c_s7;
  reg [C_BITS-1:0] mac_c_s8;
  reg [C_BITS-1:0] mac_c_s9;
  reg [C_BITS-1:0] mac_c_s10;
  reg [TAG_BITS-1:0] mac_tag_s5;
  reg [TAG_BITS-1:0] mac_tag_s6;
  reg [TAG_BITS-1:0] mac_tag_s7;
  reg [TAG_BITS-1:0] mac_tag_s8;
  reg [TAG_BITS-1:0] mac_tag_s9;
  reg [TAG_BITS-1:0] mac_tag_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_valid_s5 <= 1'b0;
      mac_valid_s6 <= 1'b0;
      mac_valid_s7 <= 1'b0;
      mac_valid_s8 <= 1'b0;
      mac_valid_s9 <= 1'b0;
      mac_valid_s10 <= 1'b0;
      mac_valid_s11 <= 1'b0;
      mac_last_s5 <= 1'b0;
      mac_last_s6 <= 1'b0;
      mac_last_s7 <= 1'b0;
      mac_clear_s5 <= 1'b0;
      mac_clear_s6 <= 1'b0;
      mac_clear_s7 <= 1'b0;
      mac_index_s5 <= {INDEX_BITS{1'b0}};
      mac_index_s6 <= {INDEX_BITS{1'b0}};
      mac_index_s7 <= {INDEX_BITS{1'b0}};
      mac_c_s5 <= {C_BITS{1'b0}};
      mac_c_s6 <= {C_BITS{1'b0}};
      mac_c_s7 <= {C_BITS{1'b0}};
      mac_c_s8 <= {C_BITS{1'b0}};
      mac_c_s9 <= {C_BITS{1'b0}};
      mac_c_s10 <= {C_BITS{1'b0}};
      mac_c_s11 <= {C_BITS{1'b0}};
      mac_tag_s5 <= {TAG_BITS{1'b0}};
      mac_tag_s6 <= {TAG_BITS{1'b0}};
      mac_tag_s7 <= {TAG_BITS{1'b0}};
      mac_tag_s8 <= {TAG_BITS{1'b0}};
      mac_tag_s9 <= {TAG_BITS{1'b0}};
      mac_tag_s10 <= {TAG_BITS{1'b0}};
      mac_tag_s11 <= {TAG_BITS{1'b0}};
    end else begin
      mac_valid_s5 <= mac_valid_s4;
      mac_valid_s6 <= mac_valid_s5;
      mac_valid_s7 <= mac_valid_s6;
      mac_valid_s8 <= mac_valid_s7 && mac_last_s7;
      mac_valid_s9 <= mac_valid_s8;
      mac_valid_s10 <= mac_valid_s9;
      mac_valid_s11 <= mac_valid_s10;
      mac_last_s5 <= mac_last_s4;
      mac_last_s6 <= mac_last_s5;
      mac_last_s7 <= mac_last_s6;
      mac_clear_s5 <= mac_clear_s4;
      mac_clear_s6 <= mac_clear_s5;
      mac_clear_s7 <= mac_clear_s6;
      mac_index_s5 <= mac_index_s4;
      mac_index_s6 <= mac_index_s5;
      mac_index_s7 <= mac_index_s6;
      mac_c_s5 <= mac_c_s4;
      mac_c_s6 <= mac_c_s5;
      mac_c_s7 <= mac_c_s6;
      mac_c_s8 <= mac_c_s7;
      mac_c_s9 <= mac_c_s8;
      mac_c_s10 <= mac_c_s9;
      mac_c_s11 <= mac_c_s10;
      mac_tag_s5 <= mac_tag_s4;
      mac_tag_s6 <= mac_tag_s5;
      mac_tag_s7 <= mac_tag_s6;
      mac_tag_s8 <= mac_tag_s7;
      mac_tag_s9 <= mac_tag_s8;
      mac_tag_s10 <= mac_tag_s9;
      mac_tag_s11 <= mac_tag_s10;
    end
  end

  // operand registers
  reg [WORD-1:0] mac_a_s5;
  reg [WORD-1:0] mac_b_s5;

  always @(posedge clk) begin
    if (mac_valid_s4) begin
      mac_a_s5 <= mac_a_s4;
      mac_b_s5 <= mac_b_s4;
    end
  end

  // multiplier, partial products
  reg  [PARTIAL_BITS-1:0] mac_partial_low_s6;
  reg  [PARTIAL_BITS-1:0] mac_partial_high_s6;
  wire [PARTIAL_BITS-1:0] mac_a_wide = {{HALF{1'b0}}, mac_a_s5};
  wire [PARTIAL_BITS-1:0] mac_b_low = {{WORD{1'b0}}, mac_b_s5[HALF-1:0]};
  wire [PARTIAL_BITS-1:0] mac_b_high = {{WORD{1'b0}}, mac_b_s5[WORD-1:HALF]};

  always @(posedge clk) begin
    if (mac_valid_s5) begin
      mac_partial_low_s6  <= mac_a_wide * mac_b_low;
      mac_partial_high_s6 <= mac_a_wide * mac_b_high;
    end
  end

  // multiplier, product
  reg [PRODUCT_BITS-1:0] mac_product_s7;

  always @(posedge clk) begin
    if (mac_valid_s6) begin
      mac_product_s7 <= {{HALF{1'b0}}, mac_partial_low_s6} + {mac_partial_high_s6, {HALF{1'b0}}};
    end
  end

  // accumulate
  reg [ACC_BITS-1:0] mac_acc[0:SLOTS*ACCS-1];
  reg [ACC_BITS-1:0] mac_sum_s8;
  wire [ACC_BITS-1:0] mac_base_s7 = mac_clear_s7 ? {ACC_BITS{1'b0}} : mac_acc[mac_index_s7];
  wire [ACC_BITS-1:0] mac_sum_s7 = mac_base_s7 +
      {{(ACC_BITS - PRODUCT_BITS) {1'b0}}, mac_product_s7};

  always @(posedge clk) begin
    if (mac_valid_s7) mac_acc[mac_index_s7] <= mac_sum_s7;
    if (mac_valid_s7 && mac_last_s7) mac_sum_s8 <= mac_sum_s7;
  end

  // reduce
  sjp_lane_reduce #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .INPUT_BITS(ACC_BITS)
  ) u_reduce (
      .clk(clk),
      .reduce_in_value(mac_sum_s8),
      .reduce_in_c(mac_c_s8),
      .reduce_out_value(mac_value_s11)
  );

endmodule
