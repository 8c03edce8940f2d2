// Operation word of a slot's current step. It is formed combinationally from
// the step, its row, source and target counters and the program constants, so
// it is ready in the cycle the step is offered to the issue arbiter. The last
// row of a step is the tail channel, which only lane 0 holds.
module sjp_seq_slot_op (
    op_state,
    op_step_row,
    op_row_is_last,
    op_src_lane,
    op_src_row,
    op_source_is_last,
    op_src_index,
    op_target,
    op_target_is_last,
    op_mat_offset,
    op_double,
    op_class,
    op_check_bound,
    op_tail_c_left,
    op_tail_c_right,
    op_tail_value,
    op_class_base,
    op_a_addr,
    op_b_addr,
    op_a2_addr,
    op_b2_addr,
    op_z_addr,
    op_route_a,
    op_route_b,
    op_route_b2,
    op_y_left,
    op_y_right,
    op_y2_left,
    op_y2_right,
    op_const_c,
    op_const_b,
    op_q,
    op_word,
    op_fence,
    op_fence_long
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;
  parameter SLOT_INDEX = 0;

  // Each module uses only part of the shared parameter set.
  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  `include "sjp_seq_slot.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] SLOT_ID = SLOT_INDEX;

  input [STATE_W-1:0] op_state;
  input [ROW_W-1:0] op_step_row;
  input op_row_is_last;
  input [LANE_W-1:0] op_src_lane;
  input [ROW_W-1:0] op_src_row;
  input op_source_is_last;
  input [INDEX_W-1:0] op_src_index;
  input [ROW_W-1:0] op_target;
  input op_target_is_last;
  input [CADDR_W-1:0] op_mat_offset;
  input op_double;
  input [ROW_W-1:0] op_class;
  input [BOUND_W-1:0] op_check_bound;
  input [11:0] op_tail_c_left;
  input [11:0] op_tail_c_right;
  input [31:0] op_tail_value;
  input [CADDR_W-1:0] op_class_base;
  input [WADDR_W-1:0] op_a_addr;
  input [WADDR_W-1:0] op_b_addr;
  input [WADDR_W-1:0] op_a2_addr;
  input [WADDR_W-1:0] op_b2_addr;
  input [WADDR_W-1:0] op_z_addr;
  input [1:0] op_route_a;
  input [1:0] op_route_b;
  input [1:0] op_route_b2;
  input [CADDR_W-1:0] op_y_left;
  input [CADDR_W-1:0] op_y_right;
  input [CADDR_W-1:0] op_y2_left;
  input [CADDR_W-1:0] op_y2_right;
  input [CADDR_W-1:0] op_const_c;
  input [CADDR_W-1:0] op_const_b;
  input [31:0] op_q;
  output reg [LOP_W-1:0] op_word;
  output reg op_fence;
  output reg op_fence_long;

  // scratch vectors of this slot
  localparam SCRATCH_H = (VEC_SLOT_BASE + SLOT_INDEX * SLOT_VECS) * VEC_WORDS;
  localparam SCRATCH_MU = SCRATCH_H + VEC_WORDS;
  localparam SCRATCH_S = SCRATCH_MU + ROWS;
  localparam SCRATCH_T = SCRATCH_H + 2 * VEC_WORDS;
  localparam SCRATCH_XI = SCRATCH_T + ROWS;

  localparam SPLIT_RIGHT_SOURCES = CRAM_SPLIT + (CLASSES + 1) * ROWS;
  localparam SPLIT_MR_OFFSET = CLASSES * ROWS;

  // sized addresses and offsets
  localparam [31:0] W_H_FULL = SCRATCH_H;
  localparam [WADDR_W-1:0] W_H = W_H_FULL[WADDR_W-1:0];
  localparam [31:0] W_H_RIGHT_FULL = SCRATCH_H + ROWS;
  localparam [WADDR_W-1:0] W_H_RIGHT = W_H_RIGHT_FULL[WADDR_W-1:0];
  localparam [31:0] W_MU_FULL = SCRATCH_MU;
  localparam [WADDR_W-1:0] W_MU = W_MU_FULL[WADDR_W-1:0];
  localparam [31:0] W_S_FULL = SCRATCH_S;
  localparam [WADDR_W-1:0] W_S = W_S_FULL[WADDR_W-1:0];
  localparam [31:0] W_T_FULL = SCRATCH_T;
  localparam [WADDR_W-1:0] W_T = W_T_FULL[WADDR_W-1:0];
  localparam [31:0] W_XI_FULL = SCRATCH_XI;
  localparam [WADDR_W-1:0] W_XI = W_XI_FULL[WADDR_W-1:0];
  localparam [31:0] W_ROWS_FULL = ROWS;
  localparam [WADDR_W-1:0] W_ROWS = W_ROWS_FULL[WADDR_W-1:0];
  localparam [31:0] C_ROWS_FULL = ROWS;
  localparam [CADDR_W-1:0] C_ROWS = C_ROWS_FULL[CADDR_W-1:0];
  localparam [31:0] C_MAT1_FULL = CRAM_MAT1;
  localparam [CADDR_W-1:0] C_MAT1 = C_MAT1_FULL[CADDR_W-1:0];
  localparam [31:0] C_MAT2_FULL = CRAM_MAT2;
  localparam [CADDR_W-1:0] C_MAT2 = C_MAT2_FULL[CADDR_W-1:0];
  localparam [31:0] C_SPLIT_LEFT_FULL = CRAM_SPLIT;
  localparam [CADDR_W-1:0] C_SPLIT_LEFT = C_SPLIT_LEFT_FULL[CADDR_W-1:0];
  localparam [31:0] C_SPLIT_RIGHT_FULL = SPLIT_RIGHT_SOURCES;
  localparam [CADDR_W-1:0] C_SPLIT_RIGHT = C_SPLIT_RIGHT_FULL[CADDR_W-1:0];
  localparam [31:0] C_SPLIT_MR_FULL = SPLIT_MR_OFFSET;
  localparam [CADDR_W-1:0] C_SPLIT_MR = C_SPLIT_MR_FULL[CADDR_W-1:0];
  localparam [31:0] C_CLASS_A_FULL = CK_A * ROWS;
  localparam [CADDR_W-1:0] C_CLASS_A = C_CLASS_A_FULL[CADDR_W-1:0];
  localparam [31:0] C_CLASS_K1_FULL = CK_K1 * ROWS;
  localparam [CADDR_W-1:0] C_CLASS_K1 = C_CLASS_K1_FULL[CADDR_W-1:0];
  localparam [31:0] C_CLASS_E_FULL = CK_E * ROWS;
  localparam [CADDR_W-1:0] C_CLASS_E = C_CLASS_E_FULL[CADDR_W-1:0];

  // operation fields
  reg op_clear;
  reg op_last;
  reg op_all_lanes;
  reg [1:0] op_sel_a;
  reg [1:0] op_sel_b;
  reg op_mod_bcast;
  reg [11:0] op_mod_c;
  reg op_base;
  reg op_dst_wram;
  reg op_dst_tree;
  reg op_dst_check;
  reg op_check_same;
  reg op_check_clear;
  reg op_tree_tag;
  reg op_bus_from_lane;
  reg [31:0] op_bus;
  reg [ACC_W-1:0] op_acc;
  reg [ROW_W-1:0] op_row;
  reg [LANE_W-1:0] op_bus_lane;
  reg [WADDR_W-1:0] op_wa0;
  reg [WADDR_W-1:0] op_wa1;
  reg [WADDR_W-1:0] op_wd;
  reg [CADDR_W-1:0] op_ca;

  wire op_h_right = (op_state == S_HR) || (op_state == S_H2R);
  wire op_h_second = (op_state == S_H2L) || (op_state == S_H2R);
  wire op_h_closes = op_h_second || !op_double;
  wire [WADDR_W-1:0] op_row_offset = {{(WADDR_W - ROW_W) {1'b0}}, op_step_row};
  wire [CADDR_W-1:0] op_row_offset_c = {{(CADDR_W - ROW_W) {1'b0}}, op_step_row};
  wire [WADDR_W-1:0] op_src_row_offset = {{(WADDR_W - ROW_W) {1'b0}}, op_src_row};
  wire [WADDR_W-1:0] op_target_offset = {{(WADDR_W - ROW_W) {1'b0}}, op_target};
  wire [CADDR_W-1:0] op_src_index_offset = {{(CADDR_W - INDEX_W) {1'b0}}, op_src_index};
  wire [WADDR_W-1:0] op_base_offset = op_h_right ? W_ROWS : {WADDR_W{1'b0}};
  wire [ROW_W-1:0] op_split_tail = op_class - 1'b1;
  wire [CADDR_W-1:0] op_split_tail_offset = {{(CADDR_W - ROW_W) {1'b0}}, op_split_tail} * C_ROWS;

  reg [CADDR_W-1:0] op_h_bank_addr;
  always @(*) begin
    case (op_state)
      S_HR: op_h_bank_addr = op_y_right;
      S_H2L: op_h_bank_addr = op_y2_left;
      S_H2R: op_h_bank_addr = op_y2_right;
      default: op_h_bank_addr = op_y_left;
    endcase
  end

  always @(*) begin
    op_clear = 1'b1;
    op_last = 1'b1;
    op_fence = 1'b0;
    op_fence_long = 1'b0;
    op_all_lanes = !op_row_is_last;
    op_sel_a = SEL_A_WRAM;
    op_sel_b = SEL_B_CRAM;
    op_mod_bcast = 1'b0;
    op_mod_c = 12'd0;
    op_base = 1'b0;
    op_dst_wram = 1'b1;
    op_dst_tree = 1'b0;
    op_dst_check = 1'b0;
    op_check_same = 1'b0;
    op_check_clear = 1'b0;
    op_tree_tag = TREE_TAG_TAIL;
    op_bus_from_lane = 1'b0;
    op_bus = 32'd0;
    op_acc = op_step_row;
    op_row = op_step_row;
    op_bus_lane = {LANE_W{1'b0}};
    op_wa0 = W_H + op_row_offset;
    op_wa1 = W_H + op_row_offset;
    op_wd = W_H + op_row_offset;
    op_ca = op_const_c + op_row_offset_c;
    case (op_state)
      // h = x*y in both bases, and for PRODUCT2 x2*y2 added before the reduction
      S_HL, S_HR, S_H2L, S_H2R: begin
        op_base = op_h_right;
        op_clear = !op_h_second;
        op_last = op_h_closes;
        op_dst_wram = op_h_closes;
        op_fence = !op_h_right && op_h_closes && op_row_is_last;
        op_wd = W_H + op_base_offset + op_row_offset;
        op_wa0 = (op_h_second ? op_a2_addr : op_a_addr) + op_base_offset + op_row_offset;
        op_wa1 = (op_h_second ? op_b2_addr : op_b_addr) + op_base_offset + op_row_offset;
        op_ca = op_h_bank_addr + op_row_offset_c;
        if (!op_h_second && op_route_a == ROUTE_A_ONE) begin
          op_sel_a = SEL_A_BUS;
          op_bus   = 32'd1;
        end
        case (op_h_second ? op_route_b2 : op_route_b)
          ROUTE_B_WRAM: op_sel_b = SEL_B_WRAM;
          ROUTE_B_BANK: op_sel_b = SEL_B_CRAM;
          default: op_sel_b = SEL_B_ONE;
        endcase
      end

      // mu = h*C, left
      S_MU: begin
        op_fence = op_row_is_last;
        op_wa0 = W_H + op_row_offset;
        op_ca = op_const_c + op_row_offset_c;
        op_wd = W_MU + op_row_offset;
      end

      // split partials of the tail and of m_r
      S_E1T, S_E1M, S_E2T, S_E2M: begin
        op_clear = (op_step_row == {ROW_W{1'b0}});
        op_last = op_row_is_last;
        op_dst_wram = 1'b0;
        op_dst_tree = 1'b1;
        op_mod_bcast = 1'b1;
        op_base = (op_state == S_E2T) || (op_state == S_E2M);
        op_wa0 = (op_base ? W_XI : W_MU) + op_row_offset;
        if (op_state == S_E1T || op_state == S_E2T) begin
          op_acc = op_class;
          op_tree_tag = TREE_TAG_TAIL;
          op_mod_c = op_base ? op_tail_c_left : op_tail_c_right;
          op_ca = (op_base ? C_SPLIT_RIGHT : C_SPLIT_LEFT) + op_split_tail_offset + op_row_offset_c;
        end else begin
          op_acc = op_class + 1'b1;
          op_tree_tag = TREE_TAG_MR;
          op_mod_c = 12'd0;
          op_ca = (op_base ? C_SPLIT_RIGHT : C_SPLIT_LEFT) + C_SPLIT_MR + op_row_offset_c;
        end
      end

      // ordinary extension targets
      S_E1O, S_E2O: begin
        op_base = (op_state == S_E1O);
        op_all_lanes = 1'b1;
        op_clear = (op_src_index == {INDEX_W{1'b0}});
        op_last = op_source_is_last;
        op_fence = op_source_is_last && op_target_is_last;
        op_dst_wram = op_source_is_last;
        op_sel_a = SEL_A_BUS;
        op_bus_from_lane = 1'b1;
        op_bus_lane = op_src_lane;
        op_acc = op_target;
        op_row = op_target;
        if (op_state == S_E1O) begin
          op_wa0 = W_MU + op_src_row_offset;
          op_ca  = C_MAT1 + op_mat_offset + op_src_index_offset;
          op_wd  = W_S + op_target_offset;
        end else begin
          op_wa0 = W_XI + op_src_row_offset;
          op_ca  = C_MAT2 + op_mat_offset + op_src_index_offset;
          op_wd  = W_T + op_target_offset;
        end
      end

      // xi = h*A + s*B, right
      S_XA, S_XB: begin
        op_base = 1'b1;
        op_clear = (op_state == S_XA);
        op_last = (op_state == S_XB);
        op_dst_wram = (op_state == S_XB);
        op_fence = (op_state == S_XB) && op_row_is_last;
        op_wd = W_XI + op_row_offset;
        if (op_state == S_XA) begin
          op_wa0 = W_H_RIGHT + op_row_offset;
          op_ca  = op_class_base + C_CLASS_A + op_row_offset_c;
        end else begin
          op_wa0 = W_S + op_row_offset;
          op_ca  = op_const_b + op_row_offset_c;
          if (op_row_is_last) begin
            op_sel_a = SEL_A_BUS;
            op_bus   = op_tail_value;
          end
        end
      end

      // z = K1*(m - q) + K1*t, left
      S_ZQ, S_ZT: begin
        op_clear = (op_state == S_ZQ);
        op_last = (op_state == S_ZT);
        op_dst_wram = (op_state == S_ZT);
        op_fence = (op_state == S_ZT) && op_row_is_last;
        op_wd = op_z_addr + op_row_offset;
        op_wa0 = W_T + op_row_offset;
        op_ca = op_class_base + C_CLASS_K1 + op_row_offset_c;
        if (op_state == S_ZQ) begin
          op_sel_a = SEL_A_MSUB;
          op_bus   = op_q;
        end else if (op_row_is_last) begin
          op_sel_a = SEL_A_BUS;
          op_bus   = op_tail_value;
        end
      end

      // z = xi*E, right
      S_ZR: begin
        op_base = 1'b1;
        op_wa0  = W_XI + op_row_offset;
        op_ca   = op_class_base + C_CLASS_E + op_row_offset_c;
        op_wd   = op_z_addr + W_ROWS + op_row_offset;
      end

      // t = v*N^-1 + c*(-N^-1), left, into the check unit with k+1 as bound.
      // Only the last operation fences, and long, because the verdict needs
      // the check unit rather than the working RAM.
      S_VA, S_VB: begin
        op_clear = (op_state == S_VA);
        op_last = (op_state == S_VB);
        op_dst_wram = 1'b0;
        op_dst_check = (op_state == S_VB);
        op_check_same = (op_state == S_VB);
        op_check_clear = (op_state == S_VB) && (op_step_row == {ROW_W{1'b0}});
        op_fence = (op_state == S_VB) && op_row_is_last;
        op_fence_long = (op_state == S_VB) && op_row_is_last;
        op_bus = {{(32 - BOUND_W) {1'b0}}, op_check_bound};
        if (op_state == S_VA) begin
          op_wa0 = op_a_addr + op_row_offset;
          op_ca  = op_const_c + op_row_offset_c;
        end else begin
          op_wa0 = op_b_addr + op_row_offset;
          op_ca  = op_const_b + op_row_offset_c;
        end
      end

      default: begin
        op_dst_wram = 1'b0;
      end
    endcase
  end

  always @(*) begin
    op_word = {LOP_W{1'b0}};
    op_word[LOP_SLOT+:2] = SLOT_ID;
    op_word[LOP_KIND+:2] = LOP_KIND_MAC;
    op_word[LOP_CLEAR] = op_clear;
    op_word[LOP_LAST] = op_last;
    op_word[LOP_FENCE] = op_fence;
    op_word[LOP_FENCE_LONG] = op_fence_long;
    op_word[LOP_ALL_LANES] = op_all_lanes;
    op_word[LOP_SEL_A+:2] = op_sel_a;
    op_word[LOP_SEL_B+:2] = op_sel_b;
    op_word[LOP_MOD_BCAST] = op_mod_bcast;
    op_word[LOP_BASE] = op_base;
    op_word[LOP_DST_WRAM] = op_dst_wram;
    op_word[LOP_DST_TREE] = op_dst_tree;
    op_word[LOP_DST_CHECK] = op_dst_check;
    op_word[LOP_TREE_TAG] = op_tree_tag;
    op_word[LOP_CHECK_SAME] = op_check_same;
    op_word[LOP_CHECK_CLEAR] = op_check_clear;
    op_word[LOP_BUS_FROM_LANE] = op_bus_from_lane;
    op_word[LOP_MOD_C+:12] = op_mod_c;
    op_word[LOP_BUS+:32] = op_bus;
    op_word[LOP_ACC+:ACC_W] = op_acc;
    op_word[LOP_ROW+:ROW_W] = op_row;
    op_word[LOP_BUS_LANE+:LANE_W] = op_bus_lane;
    op_word[LOP_WA0+:WADDR_W] = op_wa0;
    op_word[LOP_WA1+:WADDR_W] = op_wa1;
    op_word[LOP_WD+:WADDR_W] = op_wd;
    op_word[LOP_CA+:CADDR_W] = op_ca;
  end

endmodule
