// Request words of a key load. The step machine in sjp_keysetup_load selects
// the step, and we form its lane op, program descriptor, conversion target or
// redundant word from the step registers. We also own the setup vector map and
// run the Fermat inversion of N, whose ops go out on the same port.
module sjp_keysetup_load_ops (
    clk,
    rst_n,
    lo_fermat,
    lo_fermat_start,
    lo_fermat_done,
    lo_stop,
    lo_const_word,
    lo_const_write,
    lo_check_inv,
    lo_test_vec,
    lo_trip_sub,
    lo_trip,
    lo_drain_fence,
    lo_leave,
    lo_convert_r2,
    lo_bank,
    lo_class,
    lo_row,
    lo_row_last,
    lo_const_kind,
    lo_const_r2_next,
    lo_const_last,
    lo_test_base,
    lo_cram_class_base,
    lo_cram_bank_base,
    lo_fermat_valid,
    lo_op,
    lo_op_ready,
    lo_fence,
    lo_prg_desc,
    lo_convert_vec,
    lo_rs_addr,
    lo_rs_data
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  input lo_fermat;
  input lo_fermat_start;
  output lo_fermat_done;
  input lo_stop;

  input lo_const_word;
  input lo_const_write;
  input lo_check_inv;
  input lo_test_vec;
  input lo_trip_sub;
  input lo_trip;
  input lo_drain_fence;
  input lo_leave;
  input lo_convert_r2;

  input [BANK_W-1:0] lo_bank;
  input [CLASS_W-1:0] lo_class;
  input [ROW_W-1:0] lo_row;
  input lo_row_last;
  input [2:0] lo_const_kind;
  output lo_const_r2_next;
  output lo_const_last;
  input lo_test_base;
  input [CADDR_W-1:0] lo_cram_class_base;
  input [CADDR_W-1:0] lo_cram_bank_base;

  output lo_fermat_valid;
  output reg [LOP_W-1:0] lo_op;
  input lo_op_ready;
  input lo_fence;
  output reg [PRG_W-1:0] lo_prg_desc;
  output [VEC_W-1:0] lo_convert_vec;
  output [RS_W-1:0] lo_rs_addr;
  output [31:0] lo_rs_data;

  // setup vectors
  localparam integer VEC_N_ID = VEC_SETUP_BASE;
  localparam integer VEC_R2_ID = VEC_SETUP_BASE + 1;
  localparam integer VEC_NINV_ID = VEC_SETUP_BASE + 2;
  localparam integer VEC_TEST_ID = VEC_SETUP_BASE + 3;
  localparam integer VEC_ENTER_ID = VEC_SETUP_BASE + 4;
  localparam integer VEC_LEAVE_ID = VEC_SETUP_BASE + 5;
  localparam [VEC_W-1:0] VEC_N = VEC_N_ID[VEC_W-1:0];
  localparam [VEC_W-1:0] VEC_R2 = VEC_R2_ID[VEC_W-1:0];
  localparam [VEC_W-1:0] VEC_NINV = VEC_NINV_ID[VEC_W-1:0];
  localparam [VEC_W-1:0] VEC_TEST = VEC_TEST_ID[VEC_W-1:0];
  localparam [VEC_W-1:0] VEC_ENTER = VEC_ENTER_ID[VEC_W-1:0];
  localparam [VEC_W-1:0] VEC_LEAVE = VEC_LEAVE_ID[VEC_W-1:0];
  localparam [31:0] TEST_VALUE = 32'd3;

  // constant kinds in write order, the R2 pair last
  localparam [2:0] CONST_C = 3'd0;
  localparam [2:0] CONST_B = 3'd1;
  localparam [2:0] CONST_NINV = 3'd2;
  localparam [2:0] CONST_R2_LEFT = 3'd3;
  localparam [2:0] CONST_R2_RIGHT = 3'd4;

  wire [ROW_W-1:0] last_row = lo_class[ROW_W-1:0];
  wire [31:0] class_k_plus_one = LANES[31:0] * {{(32 - CLASS_W) {1'b0}}, lo_class} + 32'd2;

  // the step machine waits for the R2 conversion ahead of the R2 pair
  assign lo_const_r2_next = (lo_const_kind == CONST_NINV);
  assign lo_const_last = (lo_const_kind == CONST_R2_RIGHT);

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

  // Fermat engine
  wire [3:0] fm_row;
  wire [LOP_W-1:0] fm_op;

  sjp_keysetup_fermat #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) fermat (
      .clk(clk),
      .rst_n(rst_n),
      .fm_start(lo_fermat_start),
      .fm_groups(5'd1),
      .fm_rows(last_row + 4'd1),
      .fm_abort(lo_stop),
      /* verilator lint_off PINCONNECTEMPTY */
      // one group, addressed by row alone
      .fm_busy(),
      .fm_done(lo_fermat_done),
      .fm_chain(),
      .fm_group(),
      /* verilator lint_on PINCONNECTEMPTY */
      .fm_row(fm_row),
      .fm_base(1'b0),
      .fm_mod_bcast(1'b0),
      .fm_mod_c(12'd0),
      .fm_cond_bcast(1'b0),
      .fm_exponent(32'd0),
      .fm_x_addr(vector_word(VEC_N, 1'b0, fm_row[ROW_W-1:0])),
      .fm_r_addr(vector_word(VEC_NINV, 1'b0, fm_row[ROW_W-1:0])),
      .fm_op_valid(lo_fermat_valid),
      .fm_op(fm_op),
      .fm_op_ready(lo_op_ready && lo_fermat),
      .fm_fence(lo_fence && lo_fermat)
  );

  // conversion targets and the redundant word of the test vector
  assign lo_convert_vec = lo_convert_r2 ? VEC_R2 : VEC_N;
  assign lo_rs_addr = {{(RS_W - VEC_W) {1'b0}}, VEC_TEST};
  assign lo_rs_data = TEST_VALUE;

  // programs
  always @(*) begin
    lo_prg_desc = {PRG_W{1'b0}};
    lo_prg_desc[PRG_KIND+:2] = PRG_PRODUCT;
    lo_prg_desc[PRG_CLASS+:CLASS_W] = lo_class;
    lo_prg_desc[PRG_BANK+:BANK_W] = lo_bank;
    if (lo_leave) begin
      lo_prg_desc[PRG_X_SRC+:2] = SRC_WRAM;
      lo_prg_desc[PRG_Y_SRC+:2] = SRC_ONE;
      lo_prg_desc[PRG_X+:VEC_W] = VEC_ENTER;
      lo_prg_desc[PRG_Z+:VEC_W] = VEC_LEAVE;
    end else begin
      lo_prg_desc[PRG_X_SRC+:2] = SRC_WRAM;
      lo_prg_desc[PRG_Y_SRC+:2] = SRC_BANK;
      lo_prg_desc[PRG_Y_KIND+:KIND_W] = BK_R2[KIND_W-1:0];
      lo_prg_desc[PRG_X+:VEC_W] = VEC_TEST;
      lo_prg_desc[PRG_Z+:VEC_W] = VEC_ENTER;
    end
  end

  // constant sources
  reg [VEC_W-1:0] const_source;
  reg const_base;
  reg [2:0] const_class_kind;
  reg const_from_cram;
  reg [2:0] const_bank_kind;

  always @(*) begin
    const_source = VEC_NINV;
    const_base = 1'b0;
    const_class_kind = CK_NEG_D[2:0];
    const_from_cram = 1'b0;
    const_bank_kind = BK_C[2:0];
    case (lo_const_kind)
      CONST_C: begin
        const_from_cram = 1'b1;
      end
      CONST_B: begin
        const_source = VEC_N;
        const_base = 1'b1;
        const_class_kind = CK_DP[2:0];
        const_from_cram = 1'b1;
        const_bank_kind = BK_B[2:0];
      end
      CONST_NINV: const_bank_kind = BK_NINV[2:0];
      CONST_R2_LEFT: begin
        const_source = VEC_R2;
        const_bank_kind = BK_R2[2:0];
      end
      default: begin
        const_source = VEC_R2;
        const_base = 1'b1;
        const_bank_kind = BK_R2[2:0] + 3'd1;
      end
    endcase
  end

  // lane ops, one step selected at a time
  always @(*) begin
    lo_op = {LOP_W{1'b0}};
    lo_op[LOP_SLOT+:2] = SERVICE_SLOT[1:0];
    lo_op[LOP_KIND+:2] = LOP_KIND_MAC;
    lo_op[LOP_CLEAR] = 1'b1;
    lo_op[LOP_LAST] = 1'b1;
    lo_op[LOP_ROW+:ROW_W] = lo_row;
    // the tail row of a class lives in lane 0 only
    lo_op[LOP_ALL_LANES] = !lo_row_last;
    if (lo_fermat) begin
      lo_op = fm_op;
    end else if (lo_const_word) begin
      lo_op[LOP_FENCE] = 1'b1;
      lo_op[LOP_BASE] = const_base;
      lo_op[LOP_SEL_A+:2] = SEL_A_WRAM;
      lo_op[LOP_WA0+:WADDR_W] = vector_word(const_source, const_base, lo_row);
      lo_op[LOP_SEL_B+:2] = const_from_cram ? SEL_B_CRAM : SEL_B_ONE;
      lo_op[LOP_CA+:CADDR_W] = lo_cram_class_base + const_class_kind * ROWS[CADDR_W-1:0] +
          {{(CADDR_W - ROW_W) {1'b0}}, lo_row};
      lo_op[LOP_DST_CWREG] = 1'b1;
    end else if (lo_const_write) begin
      lo_op[LOP_KIND+:2] = LOP_KIND_CWRITE;
      lo_op[LOP_CLEAR] = 1'b0;
      lo_op[LOP_LAST] = 1'b0;
      lo_op[LOP_CWRITE_DATA] = 1'b1;
      lo_op[LOP_CA+:CADDR_W] = lo_cram_bank_base + const_bank_kind * ROWS[CADDR_W-1:0] +
          {{(CADDR_W - ROW_W) {1'b0}}, lo_row};
    end else if (lo_check_inv) begin
      lo_op[LOP_FENCE] = lo_row_last;
      lo_op[LOP_SEL_A+:2] = SEL_A_WRAM;
      lo_op[LOP_WA0+:WADDR_W] = vector_word(VEC_N, 1'b0, lo_row);
      lo_op[LOP_SEL_B+:2] = SEL_B_WRAM;
      lo_op[LOP_WA1+:WADDR_W] = vector_word(VEC_NINV, 1'b0, lo_row);
      lo_op[LOP_DST_CHECK] = 1'b1;
      lo_op[LOP_CHECK_CLEAR] = (lo_row == {ROW_W{1'b0}});
      lo_op[LOP_BUS+:32] = 32'd1;
    end else if (lo_test_vec) begin
      lo_op[LOP_ALL_LANES] = 1'b1;
      lo_op[LOP_FENCE] = lo_row_last && lo_test_base;
      lo_op[LOP_BASE] = lo_test_base;
      lo_op[LOP_SEL_A+:2] = SEL_A_BUS;
      lo_op[LOP_BUS+:32] = TEST_VALUE;
      lo_op[LOP_SEL_B+:2] = SEL_B_ONE;
      lo_op[LOP_DST_WRAM] = 1'b1;
      lo_op[LOP_WD+:WADDR_W] = vector_word(VEC_TEST, lo_test_base, lo_row);
    end else if (lo_trip_sub) begin
      lo_op[LOP_LAST] = 1'b0;
      lo_op[LOP_SEL_A+:2] = SEL_A_MSUB;
      lo_op[LOP_BUS+:32] = TEST_VALUE;
      lo_op[LOP_SEL_B+:2] = SEL_B_WRAM;
      lo_op[LOP_WA1+:WADDR_W] = vector_word(VEC_NINV, 1'b0, lo_row);
    end else if (lo_trip) begin
      lo_op[LOP_CLEAR] = 1'b0;
      lo_op[LOP_FENCE] = lo_row_last;
      lo_op[LOP_SEL_A+:2] = SEL_A_WRAM;
      lo_op[LOP_WA0+:WADDR_W] = vector_word(VEC_LEAVE, 1'b0, lo_row);
      lo_op[LOP_SEL_B+:2] = SEL_B_WRAM;
      lo_op[LOP_WA1+:WADDR_W] = vector_word(VEC_NINV, 1'b0, lo_row);
      lo_op[LOP_DST_CHECK] = 1'b1;
      lo_op[LOP_CHECK_SAME] = 1'b1;
      lo_op[LOP_CHECK_CLEAR] = (lo_row == {ROW_W{1'b0}});
      lo_op[LOP_BUS+:32] = class_k_plus_one;
    end else if (lo_drain_fence) begin
      lo_op[LOP_KIND+:2] = LOP_KIND_NOP;
      lo_op[LOP_CLEAR] = 1'b0;
      lo_op[LOP_LAST] = 1'b0;
      lo_op[LOP_FENCE] = 1'b1;
    end
  end

endmodule
