// One residue lane: its constant RAM, its working RAM, the operand select and
// the multiply-accumulate pipeline. The lane decodes the operation word in
// stage 1, where it also drives both RAMs, picks the operands in stage 4 once
// the broadcast bus has arrived, and delivers a finished result in stage 11.
// The own-channel moduli and inversion exponents are constants of the lane.
module sjp_lane #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096,
    parameter LANE_INDEX = 0
) (
    clk,
    rst_n,
    op_valid_s1,
    op_s1,
    rc_valid_s1,
    rc_addr_s1,
    bus_s4,
    fc_wr_valid,
    fc_wr_addr,
    fc_wr_data,
    fc_wr_ready,
    lane_port0_s3,
    lane_port1_s4,
    lane_result_s11,
    lane_canonical_s12,
    lane_check_s12,
    lane_pipe_write
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  `include "sjp_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD = 32;
  localparam C_BITS = LOP_BUS - LOP_MOD_C;
  localparam EXP_INDEX_W = LOP_MOD_C - LOP_EXP_INDEX;
  localparam CHANNEL_W = $clog2(2 * ROWS);
  localparam INDEX_BITS = $clog2(SLOTS * ACCS);
  localparam [LANE_W-1:0] LANE_ID = LANE_INDEX[LANE_W-1:0];

  // stage 1 to 4 control word
  localparam CONTROL_SLOT = 0;
  localparam CONTROL_ACC = CONTROL_SLOT + 2;
  localparam CONTROL_CLEAR = CONTROL_ACC + ACC_W;
  localparam CONTROL_LAST = CONTROL_CLEAR + 1;
  localparam CONTROL_SEL_A = CONTROL_LAST + 1;
  localparam CONTROL_SEL_B = CONTROL_SEL_A + 2;
  localparam CONTROL_COND = CONTROL_SEL_B + 2;
  localparam CONTROL_OWN = CONTROL_COND + 1;
  localparam CONTROL_DST_WRAM = CONTROL_OWN + 1;
  localparam CONTROL_DST_CWREG = CONTROL_DST_WRAM + 1;
  localparam CONTROL_DST_CHECK = CONTROL_DST_CWREG + 1;
  localparam CONTROL_C_OWN = CONTROL_DST_CHECK + 1;
  localparam CONTROL_C_REDUCE = CONTROL_C_OWN + C_BITS;
  localparam CONTROL_WD = CONTROL_C_REDUCE + C_BITS;
  localparam CONTROL_BITS = CONTROL_WD + WADDR_W;

  // result tag carried through the multiply-accumulate
  localparam TAG_OWN = 0;
  localparam TAG_DST_WRAM = 1;
  localparam TAG_DST_CWREG = 2;
  localparam TAG_DST_CHECK = 3;
  localparam TAG_SLOT = 4;
  localparam TAG_WD = 6;
  localparam TAG_BITS = TAG_WD + WADDR_W;

  input clk;
  input rst_n;
  input op_valid_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  // the fence, tree, check and bus fields are used by the array, not the lane
  input [LOP_W-1:0] op_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  input rc_valid_s1;
  input [WADDR_W-1:0] rc_addr_s1;
  input [WORD-1:0] bus_s4;
  input fc_wr_valid;
  input [WADDR_W-1:0] fc_wr_addr;
  input [WORD-1:0] fc_wr_data;
  output fc_wr_ready;
  output [WORD-1:0] lane_port0_s3;
  output reg [WORD-1:0] lane_port1_s4;
  output [WORD-1:0] lane_result_s11;
  output reg [WORD-1:0] lane_canonical_s12;
  output reg lane_check_s12;
  output lane_pipe_write;

  // own channel constants
  wire [C_BITS-1:0] lane_own_c[0:2*ROWS-1];
  wire [WORD-1:0] lane_own_exponent[0:2*ROWS-1];

  genvar row;
  genvar base;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (base = 0; base < 2; base = base + 1) begin : g_base
        if (LANE_INDEX + LANES * row < K_MAX) begin : g_channel
          localparam integer CHANNEL = 2 * (LANE_INDEX + LANES * row) + base;
          localparam [8:0] CHANNEL_INDEX = CHANNEL[8:0];
          assign lane_own_c[2*row+base] = sjp_modulus_c(CHANNEL_INDEX);
          assign lane_own_exponent[2*row+base] = sjp_inverse_exponent(CHANNEL_INDEX);
        end else begin : g_empty
          assign lane_own_c[2*row+base] = {C_BITS{1'b0}};
          assign lane_own_exponent[2*row+base] = {WORD{1'b0}};
        end
      end
    end
  endgenerate

  // stage 1 decode
  wire [1:0] lane_kind_s1 = op_s1[LOP_KIND+:2];
  wire [1:0] lane_sel_b_s1 = op_s1[LOP_SEL_B+:2];
  wire lane_mac_s1 = op_valid_s1 && (lane_kind_s1 == LOP_KIND_MAC);
  wire lane_own_s1 = op_s1[LOP_ALL_LANES] || (op_s1[LOP_LANE+:LANE_W] == LANE_ID);
  wire lane_cwrite_s1 = op_valid_s1 && (lane_kind_s1 == LOP_KIND_CWRITE) && lane_own_s1;
  wire lane_cram_read_s1 = lane_mac_s1 && (lane_sel_b_s1 == SEL_B_CRAM);
  wire lane_port0_read_s1 = lane_mac_s1 &&
      ((op_s1[LOP_SEL_A+:2] == SEL_A_WRAM) || op_s1[LOP_BUS_FROM_LANE]);
  wire lane_port1_read_s1 = lane_mac_s1 &&
      ((lane_sel_b_s1 == SEL_B_WRAM) || (lane_sel_b_s1 == SEL_B_COND));
  wire [CHANNEL_W-1:0] lane_channel_s1 = {op_s1[LOP_ROW+:CHANNEL_W-1], op_s1[LOP_BASE]};
  wire [C_BITS-1:0] lane_c_own_s1 = lane_own_c[lane_channel_s1];
  wire [WORD-1:0] lane_exponent_s1 = lane_own_exponent[lane_channel_s1];
  wire lane_exponent_bit_s1 = lane_exponent_s1[op_s1[LOP_EXP_INDEX+:EXP_INDEX_W]];
  wire lane_cond_s1 = op_s1[LOP_COND_BCAST] ? op_s1[LOP_COND_BIT] : lane_exponent_bit_s1;
  wire [C_BITS-1:0] lane_c_reduce_s1 = op_s1[LOP_MOD_BCAST] ? op_s1[LOP_MOD_C+:C_BITS] :
      lane_c_own_s1;

  wire [CONTROL_BITS-1:0] lane_control_s1;
  assign lane_control_s1[CONTROL_SLOT+:2] = op_s1[LOP_SLOT+:2];
  assign lane_control_s1[CONTROL_ACC+:ACC_W] = op_s1[LOP_ACC+:ACC_W];
  assign lane_control_s1[CONTROL_CLEAR] = op_s1[LOP_CLEAR];
  assign lane_control_s1[CONTROL_LAST] = op_s1[LOP_LAST];
  assign lane_control_s1[CONTROL_SEL_A+:2] = op_s1[LOP_SEL_A+:2];
  assign lane_control_s1[CONTROL_SEL_B+:2] = lane_sel_b_s1;
  assign lane_control_s1[CONTROL_COND] = lane_cond_s1;
  assign lane_control_s1[CONTROL_OWN] = lane_own_s1;
  assign lane_control_s1[CONTROL_DST_WRAM] = op_s1[LOP_DST_WRAM];
  assign lane_control_s1[CONTROL_DST_CWREG] = op_s1[LOP_DST_CWREG];
  assign lane_control_s1[CONTROL_DST_CHECK] = op_s1[LOP_DST_CHECK];
  assign lane_control_s1[CONTROL_C_OWN+:C_BITS] = lane_c_own_s1;
  assign lane_control_s1[CONTROL_C_REDUCE+:C_BITS] = lane_c_reduce_s1;
  assign lane_control_s1[CONTROL_WD+:WADDR_W] = op_s1[LOP_WD+:WADDR_W];

  // control pipeline to the operand stage
  reg lane_mac_s2;
  reg lane_mac_s3;
  reg lane_mac_s4;
  reg [CONTROL_BITS-1:0] lane_control_s2;
  reg [CONTROL_BITS-1:0] lane_control_s3;
  reg [CONTROL_BITS-1:0] lane_control_s4;
  reg lane_running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_mac_s2 <= 1'b0;
      lane_mac_s3 <= 1'b0;
      lane_mac_s4 <= 1'b0;
      lane_control_s2 <= {CONTROL_BITS{1'b0}};
      lane_control_s3 <= {CONTROL_BITS{1'b0}};
      lane_control_s4 <= {CONTROL_BITS{1'b0}};
      lane_running <= 1'b0;
    end else begin
      lane_mac_s2 <= lane_mac_s1;
      lane_mac_s3 <= lane_mac_s2;
      lane_mac_s4 <= lane_mac_s3;
      lane_control_s2 <= lane_control_s1;
      lane_control_s3 <= lane_control_s2;
      lane_control_s4 <= lane_control_s3;
      lane_running <= 1'b1;
    end
  end

  // constant register per slot
  reg [WORD-1:0] lane_cwreg[0:SLOTS-1];

  // constant RAM
  wire [WORD-1:0] lane_cram_data_s3;
  wire [WORD-1:0] lane_cwrite_data_s1 = op_s1[LOP_CWRITE_DATA] ? lane_cwreg[op_s1[LOP_SLOT+:2]] :
      {WORD{1'b0}};

  sjp_ram_sp #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .DEPTH(CRAM_DEPTH),
      .WIDTH(WORD),
      .ADDRESS_BITS(CADDR_W)
  ) u_cram (
      .clk(clk),
      .en(lane_cram_read_s1 || lane_cwrite_s1),
      .we(lane_cwrite_s1),
      .addr(op_s1[LOP_CA+:CADDR_W]),
      .wdata(lane_cwrite_data_s1),
      .rdata(lane_cram_data_s3)
  );

  // working RAM, pipeline writes ahead of converter writes
  wire [WORD-1:0] lane_port1_s3;
  wire [WORD-1:0] lane_result_value_s11;
  wire [TAG_BITS-1:0] lane_tag_s11;
  wire lane_valid_s11;
  wire [C_BITS-1:0] lane_result_c_s11;
  wire lane_fc_write = fc_wr_valid && fc_wr_ready;

  assign lane_pipe_write = lane_valid_s11 && lane_tag_s11[TAG_OWN] && lane_tag_s11[TAG_DST_WRAM];
  assign fc_wr_ready = lane_running && !lane_pipe_write;

  sjp_ram_2r1w #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .DEPTH(WRAM_DEPTH),
      .WIDTH(WORD),
      .ADDRESS_BITS(WADDR_W)
  ) u_wram (
      .clk(clk),
      .wr_en(lane_pipe_write || lane_fc_write),
      .wr_addr(lane_pipe_write ? lane_tag_s11[TAG_WD+:WADDR_W] : fc_wr_addr),
      .wr_data(lane_pipe_write ? lane_result_value_s11 : fc_wr_data),
      .rd0_en(lane_port0_read_s1),
      .rd0_addr(op_s1[LOP_WA0+:WADDR_W]),
      .rd0_data(lane_port0_s3),
      .rd1_en(lane_port1_read_s1 || rc_valid_s1),
      .rd1_addr(rc_valid_s1 ? rc_addr_s1 : op_s1[LOP_WA1+:WADDR_W]),
      .rd1_data(lane_port1_s3)
  );

  // align local operands with the bus
  reg [WORD-1:0] lane_port0_s4;
  reg [WORD-1:0] lane_cram_s4;

  always @(posedge clk) begin
    lane_port0_s4 <= lane_port0_s3;
    lane_port1_s4 <= lane_port1_s3;
    lane_cram_s4  <= lane_cram_data_s3;
  end

  // operand select
  wire [1:0] lane_sel_a_s4 = lane_control_s4[CONTROL_SEL_A+:2];
  wire [1:0] lane_sel_b_s4 = lane_control_s4[CONTROL_SEL_B+:2];
  wire [WORD-1:0] lane_c_own_s4 = {
    {(WORD - C_BITS) {1'b0}}, lane_control_s4[CONTROL_C_OWN+:C_BITS]
  };
  wire [WORD-1:0] lane_msub_s4 = {WORD{1'b0}} - lane_c_own_s4 - bus_s4;
  reg [WORD-1:0] lane_a_s4;
  reg [WORD-1:0] lane_b_s4;

  always @(*) begin
    case (lane_sel_a_s4)
      SEL_A_WRAM: lane_a_s4 = lane_port0_s4;
      SEL_A_BUS: lane_a_s4 = bus_s4;
      SEL_A_MSUB: lane_a_s4 = lane_msub_s4;
      default: lane_a_s4 = {WORD{1'b0}};
    endcase
    if (!lane_control_s4[CONTROL_OWN]) lane_a_s4 = {WORD{1'b0}};
  end

  always @(*) begin
    case (lane_sel_b_s4)
      SEL_B_WRAM: lane_b_s4 = lane_port1_s4;
      SEL_B_CRAM: lane_b_s4 = lane_cram_s4;
      SEL_B_ONE: lane_b_s4 = {{(WORD - 1) {1'b0}}, 1'b1};
      default:
      lane_b_s4 = lane_control_s4[CONTROL_COND] ? lane_port1_s4 : {{(WORD - 1) {1'b0}}, 1'b1};
    endcase
  end

  // multiply-accumulate
  wire [INDEX_BITS-1:0] lane_slot_index_s4 = lane_control_s4[CONTROL_SLOT+:2] * ACCS[INDEX_BITS-1:0];
  wire [INDEX_BITS-1:0] lane_index_s4 = lane_slot_index_s4 +
      {{(INDEX_BITS - ACC_W) {1'b0}}, lane_control_s4[CONTROL_ACC+:ACC_W]};
  wire [TAG_BITS-1:0] lane_tag_s4;
  assign lane_tag_s4[TAG_OWN] = lane_control_s4[CONTROL_OWN];
  assign lane_tag_s4[TAG_DST_WRAM] = lane_control_s4[CONTROL_DST_WRAM];
  assign lane_tag_s4[TAG_DST_CWREG] = lane_control_s4[CONTROL_DST_CWREG];
  assign lane_tag_s4[TAG_DST_CHECK] = lane_control_s4[CONTROL_DST_CHECK];
  assign lane_tag_s4[TAG_SLOT+:2] = lane_control_s4[CONTROL_SLOT+:2];
  assign lane_tag_s4[TAG_WD+:WADDR_W] = lane_control_s4[CONTROL_WD+:WADDR_W];

  sjp_lane_mac #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .TAG_BITS(TAG_BITS)
  ) u_mac (
      .clk(clk),
      .rst_n(rst_n),
      .mac_valid_s4(lane_mac_s4),
      .mac_a_s4(lane_a_s4),
      .mac_b_s4(lane_b_s4),
      .mac_index_s4(lane_index_s4),
      .mac_clear_s4(lane_control_s4[CONTROL_CLEAR]),
      .mac_last_s4(lane_control_s4[CONTROL_LAST]),
      .mac_c_s4(lane_control_s4[CONTROL_C_REDUCE+:C_BITS]),
      .mac_tag_s4(lane_tag_s4),
      .mac_valid_s11(lane_valid_s11),
      .mac_value_s11(lane_result_value_s11),
      .mac_c_s11(lane_result_c_s11),
      .mac_tag_s11(lane_tag_s11)
  );

  assign lane_result_s11 = lane_result_value_s11;

  // constant register load
  always @(posedge clk) begin
    if (lane_valid_s11 && lane_tag_s11[TAG_OWN] && lane_tag_s11[TAG_DST_CWREG])
      lane_cwreg[lane_tag_s11[TAG_SLOT+:2]] <= lane_result_value_s11;
  end

  // canonical value for the check unit
  wire [WORD:0] lane_canonical_sum = {1'b0, lane_result_value_s11} +
      {{(WORD + 1 - C_BITS) {1'b0}}, lane_result_c_s11};

  always @(posedge clk) begin
    lane_canonical_s12 <= lane_canonical_sum[WORD] ? lane_canonical_sum[WORD-1:0] :
        lane_result_value_s11;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lane_check_s12 <= 1'b0;
    else lane_check_s12 <= lane_valid_s11 && lane_tag_s11[TAG_OWN] && lane_tag_s11[TAG_DST_CHECK];
  end

endmodule
