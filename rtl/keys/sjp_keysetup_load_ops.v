// Request words of a key load. The step machine in sjp_keysetup_load selects
// the step, and we form its lane op or conversion request from the step
// registers. We also run the Fermat inversions of N, and of p and q for a
// private key, whose ops go out on the same port.
module sjp_keysetup_load_ops (
    clk,
    rst_n,
    lo_fermat,
    lo_fermat_start,
    lo_fermat_done,
    lo_fermat_fault,
    lo_stop,
    lo_const_word,
    lo_const_write,
    lo_drain_fence,
    lo_private,
    lo_class,
    lo_row,
    lo_row_last,
    lo_const_kind,
    lo_const_r2_next,
    lo_const_next,
    lo_const_last,
    lo_cram_class_base,
    lo_cram_bank_base,
    lo_ks_base,
    lo_rs_bank_base,
    lo_words,
    lo_half_class,
    lo_convert_entry,
    lo_fermat_valid,
    lo_op,
    lo_op_ready,
    lo_fence,
    lo_fc_src,
    lo_fc_words,
    lo_fc_class,
    lo_fc_vec,
    lo_fc_rs,
    lo_fc_cmp,
    lo_fc_cmp_addr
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

  input clk;
  input rst_n;

  input lo_fermat;
  input lo_fermat_start;
  output lo_fermat_done;
  output lo_fermat_fault;
  input lo_stop;

  input lo_const_word;
  input lo_const_write;
  input lo_drain_fence;
  input lo_private;

  input [CLASS_W-1:0] lo_class;
  input [ROW_W-1:0] lo_row;
  input lo_row_last;
  input [2:0] lo_const_kind;
  output lo_const_r2_next;
  output [2:0] lo_const_next;
  output lo_const_last;
  input [CADDR_W-1:0] lo_cram_class_base;
  input [CADDR_W-1:0] lo_cram_bank_base;
  input [KS_ADDR_W-1:0] lo_ks_base;
  input [RS_W-1:0] lo_rs_bank_base;
  input [WORDS_W-1:0] lo_words;
  input [CLASS_W-1:0] lo_half_class;
  input [2:0] lo_convert_entry;

  output lo_fermat_valid;
  output reg [LOP_W-1:0] lo_op;
  input lo_op_ready;
  input lo_fence;
  output reg [31:0] lo_fc_src;
  output reg [WORDS_W-1:0] lo_fc_words;
  output reg [CLASS_W-1:0] lo_fc_class;
  output reg [VEC_W-1:0] lo_fc_vec;
  output reg [RS_W-1:0] lo_fc_rs;
  output reg lo_fc_cmp;
  output reg [KS_ADDR_W-1:0] lo_fc_cmp_addr;

  // constant kinds in write order, the R2 pair last, -N^-1 for private keys only
  localparam [2:0] CONST_C = 3'd0;
  localparam [2:0] CONST_B = 3'd1;
  localparam [2:0] CONST_NINV = 3'd2;
  localparam [2:0] CONST_NNINV = 3'd3;
  localparam [2:0] CONST_R2_LEFT = 3'd4;
  localparam [2:0] CONST_R2_RIGHT = 3'd5;

  wire [ROW_W-1:0] last_row = lo_class[ROW_W-1:0];

  // the step machine waits for the R2 conversion ahead of the R2 pair
  assign lo_const_r2_next = (lo_const_kind == (lo_private ? CONST_NNINV : CONST_NINV));
  assign lo_const_next = lo_const_r2_next ? CONST_R2_LEFT : lo_const_kind + 3'd1;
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

  // Fermat engine, one group of chains for each of N, p and q
  wire [4:0] fm_group;
  wire [3:0] fm_row;
  wire [LOP_W-1:0] fm_op;
  reg [VEC_W-1:0] fm_x_vec;
  reg [VEC_W-1:0] fm_r_vec;

  always @(*) begin
    case (fm_group)
      5'd1: begin
        fm_x_vec = VEC_P;
        fm_r_vec = VEC_PINV;
      end
      5'd2: begin
        fm_x_vec = VEC_Q;
        fm_r_vec = VEC_QINVERSE;
      end
      default: begin
        fm_x_vec = VEC_N;
        fm_r_vec = VEC_NINV;
      end
    endcase
  end

  sjp_keysetup_fermat #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) fermat (
      .clk(clk),
      .rst_n(rst_n),
      .fm_start(lo_fermat_start),
      .fm_groups(lo_private ? 5'd3 : 5'd1),
      .fm_rows(last_row + 4'd1),
      .fm_abort(lo_stop),
      /* verilator lint_off PINCONNECTEMPTY */
      // chains are addressed by group and row
      .fm_busy(),
      .fm_done(lo_fermat_done),
      .fm_fault(lo_fermat_fault),
      .fm_chain(),
      /* verilator lint_on PINCONNECTEMPTY */
      .fm_group(fm_group),
      .fm_row(fm_row),
      .fm_base(1'b0),
      .fm_mod_bcast(1'b0),
      .fm_mod_c(12'd0),
      .fm_cond_bcast(1'b0),
      .fm_exponent(32'd0),
      .fm_x_addr(vector_word(fm_x_vec, 1'b0, fm_row[ROW_W-1:0])),
      .fm_r_addr(vector_word(fm_r_vec, 1'b0, fm_row[ROW_W-1:0])),
      .fm_op_valid(lo_fermat_valid),
      .fm_op(fm_op),
      .fm_op_ready(lo_op_ready && lo_fermat),
      .fm_fence(lo_fence && lo_fermat)
  );

  // conversion requests of the list entries
  wire [  WORDS_W-1:0] half_words = {1'b0, lo_words[WORDS_W-1:1]};
  reg  [KS_ADDR_W-1:0] fc_source;

  always @(*) begin
    fc_source = lo_ks_base + KS_N[KS_ADDR_W-1:0];
    lo_fc_words = lo_words;
    lo_fc_class = lo_class;
    lo_fc_vec = VEC_N;
    lo_fc_rs = lo_rs_bank_base + BS_N[RS_W-1:0];
    lo_fc_cmp = 1'b0;
    lo_fc_cmp_addr = lo_ks_base + KS_N[KS_ADDR_W-1:0];
    case (lo_convert_entry)
      ENTRY_N: lo_fc_vec = VEC_N;
      ENTRY_P: begin
        fc_source = lo_ks_base + KS_P[KS_ADDR_W-1:0];
        lo_fc_words = half_words;
        lo_fc_vec = VEC_P;
        lo_fc_rs = lo_rs_bank_base + BS_P[RS_W-1:0];
      end
      ENTRY_Q: begin
        fc_source = lo_ks_base + KS_Q[KS_ADDR_W-1:0];
        lo_fc_words = half_words;
        lo_fc_vec = VEC_Q;
        lo_fc_rs = {{(RS_W - VEC_W) {1'b0}}, VEC_Q};
      end
      ENTRY_R2: begin
        fc_source = lo_ks_base + KS_R2[KS_ADDR_W-1:0];
        lo_fc_vec = VEC_R2;
        lo_fc_rs  = lo_rs_bank_base + BS_R2[RS_W-1:0];
        lo_fc_cmp = 1'b1;
      end
      ENTRY_R2P: begin
        fc_source = lo_ks_base + KS_R2P[KS_ADDR_W-1:0];
        lo_fc_words = half_words;
        lo_fc_class = lo_half_class;
        lo_fc_vec = VEC_R2P;
        lo_fc_rs = lo_rs_bank_base + BS_R2P[RS_W-1:0];
        lo_fc_cmp = 1'b1;
        lo_fc_cmp_addr = lo_ks_base + KS_P[KS_ADDR_W-1:0];
      end
      ENTRY_R2Q: begin
        fc_source = lo_ks_base + KS_R2Q[KS_ADDR_W-1:0];
        lo_fc_words = half_words;
        lo_fc_class = lo_half_class;
        lo_fc_vec = VEC_R2Q;
        lo_fc_rs = lo_rs_bank_base + BS_R2Q[RS_W-1:0];
        lo_fc_cmp = 1'b1;
        lo_fc_cmp_addr = lo_ks_base + KS_Q[KS_ADDR_W-1:0];
      end
      ENTRY_QINV: begin
        fc_source = lo_ks_base + KS_QINV[KS_ADDR_W-1:0];
        lo_fc_words = half_words;
        lo_fc_class = lo_half_class;
        lo_fc_vec = VEC_QINV;
        lo_fc_rs = lo_rs_bank_base + BS_QINV[RS_W-1:0];
        lo_fc_cmp = 1'b1;
        lo_fc_cmp_addr = lo_ks_base + KS_P[KS_ADDR_W-1:0];
      end
      // 2^(S/2) has one word more than the primes
      default: begin
        fc_source = KS_T_BASE[KS_ADDR_W-1:0];
        lo_fc_words = half_words + 1'b1;
        lo_fc_class = lo_half_class;
        lo_fc_vec = VEC_T;
        lo_fc_rs = {{(RS_W - VEC_W) {1'b0}}, VEC_T};
      end
    endcase
    lo_fc_src = {{(32 - KS_ADDR_W) {1'b0}}, fc_source};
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
      CONST_NINV:  const_bank_kind = BK_NINV[2:0];
      CONST_NNINV: const_bank_kind = BK_NNINV[2:0];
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
      lo_op[LOP_BASE]  = const_base;
      if (lo_const_kind == CONST_NNINV) begin
        // m - 1 times N^-1 is -N^-1
        lo_op[LOP_SEL_A+:2] = SEL_A_MSUB;
        lo_op[LOP_BUS+:32] = 32'd1;
        lo_op[LOP_SEL_B+:2] = SEL_B_WRAM;
        lo_op[LOP_WA1+:WADDR_W] = vector_word(VEC_NINV, 1'b0, lo_row);
      end else begin
        lo_op[LOP_SEL_A+:2] = SEL_A_WRAM;
        lo_op[LOP_WA0+:WADDR_W] = vector_word(const_source, const_base, lo_row);
        lo_op[LOP_SEL_B+:2] = const_from_cram ? SEL_B_CRAM : SEL_B_ONE;
      end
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
    end else if (lo_drain_fence) begin
      lo_op[LOP_KIND+:2] = LOP_KIND_NOP;
      lo_op[LOP_CLEAR] = 1'b0;
      lo_op[LOP_LAST] = 1'b0;
      lo_op[LOP_FENCE] = 1'b1;
    end
  end

endmodule
