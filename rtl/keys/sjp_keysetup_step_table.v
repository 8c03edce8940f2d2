// Step table of the bank check and the private key steps of a load, and the
// request words of each step. The step machine in sjp_keysetup_steps walks the
// table and keeps the row, base, term and program counters, and we form the
// lane op, program descriptor and redundant-store request of the current
// position from them.
module sjp_keysetup_step_table (
    st_step,
    st_row,
    st_base,
    st_term,
    st_second,
    st_first_op,
    st_bank,
    st_class,
    st_half_class,
    st_cram_bank_base,
    st_rs_bank_base,
    st_p_low,
    st_q_low,
    st_qinv_low,
    st_kind,
    st_private,
    st_both_bases,
    st_right_base,
    st_two_terms,
    st_fence,
    st_test,
    st_wait,
    st_wait_entry,
    st_release,
    st_double,
    st_copy,
    st_row_last,
    st_op,
    st_prg_desc,
    st_rs_addr,
    st_rs_data,
    st_rs_copy,
    st_rs_src
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  `include "sjp_setup.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STEP_W = 6;
  localparam [STEP_W-1:0] FIRST_PRIVATE = 6'd5;

  input [STEP_W-1:0] st_step;
  input [ROW_W-1:0] st_row;
  input st_base;
  input st_term;
  input st_second;
  input st_first_op;
  input [BANK_W-1:0] st_bank;
  input [CLASS_W-1:0] st_class;
  input [CLASS_W-1:0] st_half_class;
  input [CADDR_W-1:0] st_cram_bank_base;
  input [RS_W-1:0] st_rs_bank_base;
  input [31:0] st_p_low;
  input [31:0] st_q_low;
  input [31:0] st_qinv_low;

  output reg [2:0] st_kind;
  output st_private;
  output reg st_both_bases;
  output reg st_right_base;
  output st_two_terms;
  output reg st_fence;
  output reg st_test;
  output reg st_wait;
  output reg [2:0] st_wait_entry;
  output reg st_release;
  output reg st_double;
  output reg st_copy;
  output st_row_last;
  output reg [LOP_W-1:0] st_op;
  output reg [PRG_W-1:0] st_prg_desc;
  output reg [RS_W-1:0] st_rs_addr;
  output reg [31:0] st_rs_data;
  output st_rs_copy;
  output [RS_W-1:0] st_rs_src;

  // step kinds
  localparam [2:0] KIND_CONST = 3'd0;
  localparam [2:0] KIND_ROWS = 3'd1;
  localparam [2:0] KIND_PRODUCT = 3'd2;
  localparam [2:0] KIND_SCALAR = 3'd3;
  localparam [2:0] KIND_END = 3'd4;

  // row forms
  localparam [2:0] FORM_TEST = 3'd0;
  localparam [2:0] FORM_DIFFERENCE = 3'd1;
  localparam [2:0] FORM_INVERSE = 3'd2;
  localparam [2:0] FORM_PRODUCT = 3'd3;
  localparam [2:0] FORM_TRIP = 3'd4;

  // constant multipliers
  localparam [2:0] TIMES_ONE = 3'd0;
  localparam [2:0] TIMES_NEG_D = 3'd1;
  localparam [2:0] TIMES_DP = 3'd2;

  // redundant words
  localparam [1:0] WORD_TEST = 2'd0;
  localparam [1:0] WORD_DIFFERENCE = 2'd1;
  localparam [1:0] WORD_Q = 2'd2;

  // The test value must be invertible modulo every odd modulus, so that a
  // wrong R2 cannot survive the round trip (3 would miss it when 3 divides N).
  localparam [31:0] TEST_VALUE = 32'd2;
  localparam CLASS_STRIDE = 5 * ROWS;
  localparam NEG_D_OFFSET = CK_NEG_D * ROWS;
  localparam DP_OFFSET = CK_DP * ROWS;

  // step table
  reg half;
  reg [1:0] group;
  reg [3:0] bank_kind;
  reg [2:0] form;
  reg [VEC_W-1:0] vec_x;
  reg [VEC_W-1:0] vec_y;
  reg [31:0] trip_value;
  reg check_clear;
  reg second_one;
  reg [4:0] scalar;
  reg [1:0] word;

  always @(*) begin
    st_kind = KIND_CONST;
    half = 1'b1;
    st_both_bases = 1'b1;
    st_right_base = 1'b0;
    st_fence = 1'b1;
    st_test = 1'b0;
    st_wait = 1'b0;
    st_wait_entry = ENTRY_R2P;
    st_release = 1'b0;
    st_double = 1'b1;
    st_copy = 1'b0;
    group = MOD_P[1:0];
    bank_kind = BK_R2[3:0];
    form = TIMES_ONE;
    vec_x = VEC_LEAVE;
    vec_y = VEC_PINV;
    trip_value = TEST_VALUE;
    check_clear = 1'b1;
    second_one = 1'b0;
    scalar = BS_XP[4:0];
    word = WORD_TEST;
    case (st_step)
      // N times its inverse, then the round trip of 2 through Montgomery form
      6'd0: begin
        st_kind = KIND_ROWS;
        half = 1'b0;
        st_both_bases = 1'b0;
        st_test = 1'b1;
        form = FORM_INVERSE;
        vec_x = VEC_N;
        vec_y = VEC_NINV;
      end
      6'd1: begin
        st_kind = KIND_ROWS;
        half = 1'b0;
        form = FORM_TEST;
      end
      6'd2: st_kind = KIND_SCALAR;
      6'd3: begin
        st_kind = KIND_PRODUCT;
        half = 1'b0;
        group = MOD_N[1:0];
        vec_x = VEC_TEST;
        second_one = 1'b1;
      end
      6'd4: begin
        st_kind = KIND_ROWS;
        half = 1'b0;
        st_both_bases = 1'b0;
        st_test = 1'b1;
        form = FORM_TRIP;
        vec_y = VEC_NINV;
      end

      // constants of p and q, each after its conversion has landed
      6'd5: begin
        st_both_bases = 1'b0;
        bank_kind = BK_C[3:0];
        form = TIMES_NEG_D;
        vec_x = VEC_PINV;
      end
      6'd6: begin
        st_both_bases = 1'b0;
        st_right_base = 1'b1;
        bank_kind = BK_B[3:0];
        form = TIMES_DP;
        vec_x = VEC_P;
      end
      6'd7: begin
        st_wait = 1'b1;
        vec_x   = VEC_R2P;
      end
      6'd8: begin
        st_wait = 1'b1;
        st_wait_entry = ENTRY_QINV;
        bank_kind = BK_QINV[3:0];
        vec_x = VEC_QINV;
      end
      6'd9: begin
        st_both_bases = 1'b0;
        group = MOD_Q[1:0];
        bank_kind = BK_C[3:0];
        form = TIMES_NEG_D;
        vec_x = VEC_QINVERSE;
      end
      6'd10: begin
        st_both_bases = 1'b0;
        st_right_base = 1'b1;
        group = MOD_Q[1:0];
        bank_kind = BK_B[3:0];
        form = TIMES_DP;
        vec_x = VEC_Q;
      end
      // R2q's vector takes 2^(S/2) once its constants are written
      6'd11: begin
        st_wait = 1'b1;
        st_wait_entry = ENTRY_R2Q;
        st_release = 1'b1;
        group = MOD_Q[1:0];
        vec_x = VEC_R2Q;
      end

      // p - qinv in both bases, its redundant word from the binary low words
      6'd12: begin
        st_kind = KIND_ROWS;
        form = FORM_DIFFERENCE;
      end
      6'd13: begin
        st_kind = KIND_SCALAR;
        word = WORD_DIFFERENCE;
      end
      6'd14: begin
        st_kind = KIND_SCALAR;
        word = WORD_Q;
      end

      // p and q times their inverses, and p q - N, in one check
      6'd15: begin
        st_kind = KIND_ROWS;
        st_both_bases = 1'b0;
        st_fence = 1'b0;
        form = FORM_INVERSE;
        vec_x = VEC_P;
      end
      6'd16: begin
        st_kind = KIND_ROWS;
        st_both_bases = 1'b0;
        st_fence = 1'b0;
        form = FORM_INVERSE;
        vec_x = VEC_Q;
        vec_y = VEC_QINVERSE;
        check_clear = 1'b0;
      end
      6'd17: begin
        st_kind = KIND_ROWS;
        half = 1'b0;
        st_both_bases = 1'b0;
        st_test = 1'b1;
        form = FORM_PRODUCT;
        check_clear = 1'b0;
      end

      // round trips of the test value modulo p and q
      6'd18: begin
        st_kind = KIND_PRODUCT;
        vec_x = VEC_TEST;
        second_one = 1'b1;
      end
      6'd19: begin
        st_kind = KIND_ROWS;
        st_both_bases = 1'b0;
        st_test = 1'b1;
        form = FORM_TRIP;
      end
      6'd20: begin
        st_kind = KIND_PRODUCT;
        group = MOD_Q[1:0];
        vec_x = VEC_TEST;
        second_one = 1'b1;
      end
      6'd21: begin
        st_kind = KIND_ROWS;
        st_both_bases = 1'b0;
        st_test = 1'b1;
        form = FORM_TRIP;
        vec_y = VEC_QINVERSE;
      end

      // q M^2 mod N
      6'd22: begin
        st_kind = KIND_PRODUCT;
        half = 1'b0;
        group = MOD_N[1:0];
        vec_x = VEC_Q;
      end
      6'd23: begin
        half = 1'b0;
        st_copy = 1'b1;
        group = MOD_N[1:0];
        bank_kind = BK_QR2[3:0];
        scalar = BS_QR2[4:0];
      end

      // 2^(S/2) M_p^2 modulo p and q
      6'd24: begin
        st_kind = KIND_PRODUCT;
        st_wait = 1'b1;
        st_wait_entry = ENTRY_T;
        vec_x = VEC_T;
      end
      6'd25: begin
        st_copy   = 1'b1;
        bank_kind = BK_X[3:0];
      end
      6'd26: begin
        st_kind = KIND_PRODUCT;
        group   = MOD_Q[1:0];
        vec_x   = VEC_T;
      end
      6'd27: begin
        st_copy = 1'b1;
        group = MOD_Q[1:0];
        bank_kind = BK_X[3:0];
        scalar = BS_XQ[4:0];
      end

      // (p - qinv) M_p mod p
      6'd28: begin
        st_kind = KIND_PRODUCT;
        st_double = 1'b0;
        vec_x = VEC_DIFFERENCE;
      end
      6'd29: begin
        st_copy = 1'b1;
        bank_kind = BK_QNM[3:0];
        scalar = BS_QNM[4:0];
      end

      // qinv q must come back as 1 modulo p
      6'd30: begin
        st_kind = KIND_PRODUCT;
        bank_kind = BK_QINV[3:0];
        vec_x = VEC_Q;
      end
      6'd31: begin
        st_kind = KIND_ROWS;
        st_both_bases = 1'b0;
        st_test = 1'b1;
        form = FORM_TRIP;
        trip_value = 32'd1;
      end
      default: st_kind = KIND_END;
    endcase
  end

  // class and rows of the step
  wire [CLASS_W-1:0] step_class = half ? st_half_class : st_class;
  assign st_row_last  = (st_row == step_class[ROW_W-1:0]);
  assign st_two_terms = (form != FORM_INVERSE) && (form != FORM_TEST);
  assign st_private   = (st_step >= FIRST_PRIVATE);
  wire [31:0] k_plus_one = LANES[31:0] * {{(32 - CLASS_W) {1'b0}}, step_class} + 32'd2;
  wire [CADDR_W-1:0] class_base = CRAM_CLASS[CADDR_W-1:0] +
      {{(CADDR_W - CLASS_W) {1'b0}}, step_class - 1'b1} * CLASS_STRIDE[CADDR_W-1:0];
  wire [CADDR_W-1:0] row_offset = {{(CADDR_W - ROW_W) {1'b0}}, st_row};

  // bank word of a constant: group base, then kind times the group's height
  reg [CADDR_W-1:0] group_base;

  always @(*) begin
    case (group)
      MOD_P[1:0]: group_base = GROUP_P_BASE[CADDR_W-1:0];
      MOD_Q[1:0]: group_base = GROUP_Q_BASE[CADDR_W-1:0];
      default: group_base = GROUP_N_BASE[CADDR_W-1:0];
    endcase
  end

  // A pair keeps its right part at kind + 1, but B is a right-base kind of its own.
  wire [CADDR_W-1:0] write_kind = {{(CADDR_W - 4) {1'b0}}, bank_kind} +
      {{(CADDR_W - 1) {1'b0}}, st_base && st_both_bases};
  wire [CADDR_W-1:0] kind_offset = (group == MOD_N[1:0]) ? write_kind * ROWS[CADDR_W-1:0] :
      write_kind * HALF_ROWS[CADDR_W-1:0];

  // working RAM addresses
  function [WADDR_W-1:0] vector_word;
    input [VEC_W-1:0] vector;
    input base;
    input [ROW_W-1:0] vector_row;
    begin
      vector_word = vector * VEC_WORDS[WADDR_W-1:0] + (base ? ROWS[WADDR_W-1:0] : {WADDR_W{1'b0}}) +
          {{(WADDR_W - ROW_W) {1'b0}}, vector_row};
    end
  endfunction

  // lane ops
  always @(*) begin
    st_op = {LOP_W{1'b0}};
    st_op[LOP_SLOT+:2] = SERVICE_SLOT[1:0];
    st_op[LOP_KIND+:2] = LOP_KIND_MAC;
    st_op[LOP_CLEAR] = 1'b1;
    st_op[LOP_LAST] = 1'b1;
    st_op[LOP_ROW+:ROW_W] = st_row;
    st_op[LOP_BASE] = st_base;
    // the tail row of a class lives in lane 0 only
    st_op[LOP_ALL_LANES] = !st_row_last;
    if (st_kind == KIND_CONST) begin
      if (st_term) begin
        st_op[LOP_KIND+:2] = LOP_KIND_CWRITE;
        st_op[LOP_CLEAR] = 1'b0;
        st_op[LOP_LAST] = 1'b0;
        st_op[LOP_CWRITE_DATA] = 1'b1;
        st_op[LOP_CA+:CADDR_W] = st_cram_bank_base + group_base + kind_offset + row_offset;
      end else begin
        st_op[LOP_FENCE] = 1'b1;
        st_op[LOP_SEL_A+:2] = SEL_A_WRAM;
        st_op[LOP_WA0+:WADDR_W] = vector_word(vec_x, st_base, st_row);
        st_op[LOP_SEL_B+:2] = (form == TIMES_ONE) ? SEL_B_ONE : SEL_B_CRAM;
        st_op[LOP_CA+:CADDR_W] = class_base + row_offset +
            ((form == TIMES_DP) ? DP_OFFSET[CADDR_W-1:0] : NEG_D_OFFSET[CADDR_W-1:0]);
        st_op[LOP_DST_CWREG] = 1'b1;
      end
    end else begin
      st_op[LOP_FENCE] = st_fence && st_row_last && (st_base || !st_both_bases) &&
          (st_term || !st_two_terms);
      st_op[LOP_CLEAR] = !st_term;
      st_op[LOP_LAST] = st_term || !st_two_terms;
      st_op[LOP_CHECK_CLEAR] = check_clear && st_first_op && (form >= FORM_INVERSE) &&
          (st_term || !st_two_terms);
      case (form)
        FORM_TEST: begin
          st_op[LOP_SEL_A+:2] = SEL_A_BUS;
          st_op[LOP_BUS+:32] = TEST_VALUE;
          st_op[LOP_SEL_B+:2] = SEL_B_ONE;
          st_op[LOP_DST_WRAM] = 1'b1;
          st_op[LOP_WD+:WADDR_W] = vector_word(VEC_TEST, st_base, st_row);
        end
        FORM_DIFFERENCE: begin
          // p + qinv (m - 1)
          if (st_term) begin
            st_op[LOP_SEL_A+:2] = SEL_A_MSUB;
            st_op[LOP_BUS+:32] = 32'd1;
            st_op[LOP_SEL_B+:2] = SEL_B_WRAM;
            st_op[LOP_WA1+:WADDR_W] = vector_word(VEC_QINV, st_base, st_row);
            st_op[LOP_DST_WRAM] = 1'b1;
            st_op[LOP_WD+:WADDR_W] = vector_word(VEC_DIFFERENCE, st_base, st_row);
          end else begin
            st_op[LOP_SEL_A+:2] = SEL_A_WRAM;
            st_op[LOP_WA0+:WADDR_W] = vector_word(VEC_P, st_base, st_row);
            st_op[LOP_SEL_B+:2] = SEL_B_ONE;
          end
        end
        FORM_INVERSE: begin
          st_op[LOP_SEL_A+:2] = SEL_A_WRAM;
          st_op[LOP_WA0+:WADDR_W] = vector_word(vec_x, 1'b0, st_row);
          st_op[LOP_SEL_B+:2] = SEL_B_WRAM;
          st_op[LOP_WA1+:WADDR_W] = vector_word(vec_y, 1'b0, st_row);
          st_op[LOP_DST_CHECK] = 1'b1;
          st_op[LOP_BUS+:32] = 32'd1;
        end
        FORM_PRODUCT: begin
          // N (m - 1) + p q is 0 in every left channel when p q = N. The bus
          // carries 1 for the first term and the expected 0 for the second.
          if (st_term) begin
            st_op[LOP_SEL_A+:2] = SEL_A_WRAM;
            st_op[LOP_WA0+:WADDR_W] = vector_word(VEC_P, 1'b0, st_row);
            st_op[LOP_SEL_B+:2] = SEL_B_WRAM;
            st_op[LOP_WA1+:WADDR_W] = vector_word(VEC_Q, 1'b0, st_row);
            st_op[LOP_DST_CHECK] = 1'b1;
          end else begin
            st_op[LOP_SEL_A+:2] = SEL_A_MSUB;
            st_op[LOP_BUS+:32] = 32'd1;
            st_op[LOP_SEL_B+:2] = SEL_B_WRAM;
            st_op[LOP_WA1+:WADDR_W] = vector_word(VEC_N, 1'b0, st_row);
          end
        end
        default: begin
          // (v - value) times the inverse is one small integer in every left channel
          if (st_term) begin
            st_op[LOP_SEL_A+:2] = SEL_A_WRAM;
            st_op[LOP_WA0+:WADDR_W] = vector_word(VEC_LEAVE, 1'b0, st_row);
            st_op[LOP_SEL_B+:2] = SEL_B_WRAM;
            st_op[LOP_WA1+:WADDR_W] = vector_word(vec_y, 1'b0, st_row);
            st_op[LOP_DST_CHECK] = 1'b1;
            st_op[LOP_CHECK_SAME] = 1'b1;
            st_op[LOP_BUS+:32] = k_plus_one;
          end else begin
            st_op[LOP_SEL_A+:2] = SEL_A_MSUB;
            st_op[LOP_BUS+:32] = trip_value;
            st_op[LOP_SEL_B+:2] = SEL_B_WRAM;
            st_op[LOP_WA1+:WADDR_W] = vector_word(vec_y, 1'b0, st_row);
          end
        end
      endcase
    end
  end

  // Programs. A double step runs x y into ENTER, then ENTER times the second
  // operand into LEAVE, and a single step x y straight into LEAVE.
  always @(*) begin
    st_prg_desc = {PRG_W{1'b0}};
    st_prg_desc[PRG_KIND+:2] = PRG_PRODUCT;
    st_prg_desc[PRG_CLASS+:CLASS_W] = step_class;
    st_prg_desc[PRG_BANK+:BANK_W] = st_bank;
    st_prg_desc[PRG_MOD+:2] = group;
    st_prg_desc[PRG_X_SRC+:2] = SRC_WRAM;
    st_prg_desc[PRG_Y_SRC+:2] = SRC_BANK;
    st_prg_desc[PRG_Y_KIND+:KIND_W] = bank_kind;
    st_prg_desc[PRG_X+:VEC_W] = vec_x;
    st_prg_desc[PRG_Z+:VEC_W] = (st_double && !st_second) ? VEC_ENTER : VEC_LEAVE;
    if (st_second) begin
      st_prg_desc[PRG_X+:VEC_W] = VEC_ENTER;
      st_prg_desc[PRG_Y_SRC+:2] = second_one ? SRC_ONE : SRC_BANK;
      st_prg_desc[PRG_Y_KIND+:KIND_W] = BK_R2[KIND_W-1:0];
    end
  end

  // redundant-store requests: the words of the test value, p - qinv and q,
  // and the copies of product results into the bank scalars
  assign st_rs_copy = (st_kind == KIND_CONST);
  assign st_rs_src  = {{(RS_W - VEC_W) {1'b0}}, VEC_LEAVE};

  always @(*) begin
    st_rs_addr = st_rs_bank_base + {{(RS_W - 5) {1'b0}}, scalar};
    st_rs_data = TEST_VALUE;
    if (st_kind == KIND_SCALAR) begin
      case (word)
        WORD_TEST: st_rs_addr = {{(RS_W - VEC_W) {1'b0}}, VEC_TEST};
        WORD_DIFFERENCE: begin
          st_rs_addr = {{(RS_W - VEC_W) {1'b0}}, VEC_DIFFERENCE};
          st_rs_data = st_p_low - st_qinv_low;
        end
        default: begin
          st_rs_addr = st_rs_bank_base + BS_Q[RS_W-1:0];
          st_rs_data = st_q_low;
        end
      endcase
    end
  end

endmodule
