// Program engine of one sequencer slot.
//
// The engine takes one program descriptor and walks a product through the
// steps of a Montgomery product as a stream of lane operations, one candidate
// per cycle: h (with a second term for PRODUCT2), mu, the first extension
// (split tail, split m_r, ordinary targets), xi, the second extension, and the
// left and right results. A step that needs the results of the step before it
// waits for the slot's fences to return, and the other slots issue in the
// meantime. A VERIFY program instead sends two multiply-accumulates per left
// channel to the slot's check unit and reports its verdict after a long fence.
module sjp_seq_slot (
    clk,
    rst_n,
    prg_valid,
    prg_desc,
    prg_ready,
    prg_done,
    prg_fail,
    hazard_clear,
    slot_busy,
    slot_running,
    slot_reads_issued,
    slot_start,
    slot_desc,
    op_ready,
    op_short,
    op_word,
    op_grant,
    fence_valid,
    fence_slot,
    fence_long_valid,
    fence_long_slot,
    raw_fence_issued,
    check_fail,
    tree_valid,
    tree_slot,
    tree_tag,
    tree_value,
    rs_q_valid,
    rs_q,
    rs_z_written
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
  `include "sjp_tables.vh"

  input clk;
  input rst_n;

  input prg_valid;
  input [PRG_W-1:0] prg_desc;
  output prg_ready;
  output reg prg_done;
  output reg prg_fail;

  input hazard_clear;
  output slot_busy;
  output slot_running;
  output slot_reads_issued;
  output reg slot_start;
  output reg [PRG_W-1:0] slot_desc;

  output op_ready;
  output op_short;
  output [LOP_W-1:0] op_word;
  input op_grant;

  input fence_valid;
  input [1:0] fence_slot;
  input fence_long_valid;
  input [1:0] fence_long_slot;
  input raw_fence_issued;
  input check_fail;
  input tree_valid;
  input [1:0] tree_slot;
  input tree_tag;
  input [31:0] tree_value;

  input rs_q_valid;
  input [31:0] rs_q;
  input rs_z_written;

  localparam [1:0] SLOT_ID = SLOT_INDEX;
  localparam FENCE_W = 3;
  localparam LONG_W = 5;
  localparam TREE_W = 3;
  localparam [31:0] B_LANES_FULL = LANES;
  localparam [BOUND_W-1:0] B_LANES = B_LANES_FULL[BOUND_W-1:0];
  localparam [BOUND_W-1:0] B_TWO = 2;

  // sized addresses and offsets
  localparam [31:0] W_VEC_WORDS_FULL = VEC_WORDS;
  localparam [WADDR_W-1:0] W_VEC_WORDS = W_VEC_WORDS_FULL[WADDR_W-1:0];
  localparam [31:0] C_ROWS_FULL = ROWS;
  localparam [CADDR_W-1:0] C_ROWS = C_ROWS_FULL[CADDR_W-1:0];
  localparam [31:0] C_K_MAX_FULL = K_MAX;
  localparam [CADDR_W-1:0] C_K_MAX = C_K_MAX_FULL[CADDR_W-1:0];
  localparam [31:0] C_CRAM_BANK_FULL = CRAM_BANK;
  localparam [CADDR_W-1:0] C_CRAM_BANK = C_CRAM_BANK_FULL[CADDR_W-1:0];
  localparam [31:0] C_CRAM_CLASS_FULL = CRAM_CLASS;
  localparam [CADDR_W-1:0] C_CRAM_CLASS = C_CRAM_CLASS_FULL[CADDR_W-1:0];
  localparam [31:0] C_BANK_WORDS_FULL = BANK_WORDS;
  localparam [CADDR_W-1:0] C_BANK_WORDS = C_BANK_WORDS_FULL[CADDR_W-1:0];
  localparam [31:0] C_CLASS_WORDS_FULL = 5 * ROWS;
  localparam [CADDR_W-1:0] C_CLASS_WORDS = C_CLASS_WORDS_FULL[CADDR_W-1:0];
  localparam [31:0] C_HALF_ROWS_FULL = HALF_ROWS;
  localparam [CADDR_W-1:0] C_HALF_ROWS = C_HALF_ROWS_FULL[CADDR_W-1:0];
  localparam [31:0] C_GROUP_P_FULL = GROUP_P_BASE;
  localparam [CADDR_W-1:0] C_GROUP_P = C_GROUP_P_FULL[CADDR_W-1:0];
  localparam [31:0] C_GROUP_Q_FULL = GROUP_Q_BASE;
  localparam [CADDR_W-1:0] C_GROUP_Q = C_GROUP_Q_FULL[CADDR_W-1:0];
  localparam [KIND_W-1:0] KIND_C = BK_C[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_B = BK_B[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_NINV = BK_NINV[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_NNINV = BK_NNINV[KIND_W-1:0];
  localparam [31:0] LAST_LANE_FULL = LANES - 1;
  localparam [LANE_W-1:0] LAST_LANE = LAST_LANE_FULL[LANE_W-1:0];

  // tail moduli per class
  wire [11:0] tail_c_left [1:CLASSES];
  wire [11:0] tail_c_right[1:CLASSES];
  genvar class_g;
  generate
    for (class_g = 1; class_g <= CLASSES; class_g = class_g + 1) begin : g_tail_c
      localparam [31:0] LEFT_INDEX = 2 * LANES * class_g;
      localparam [31:0] RIGHT_INDEX = 2 * LANES * class_g + 1;
      assign tail_c_left[class_g]  = sjp_modulus_c(LEFT_INDEX[8:0]);
      assign tail_c_right[class_g] = sjp_modulus_c(RIGHT_INDEX[8:0]);
    end
  endgenerate

  reg [STATE_W-1:0] seq_state;
  reg [ROW_W-1:0] seq_row;
  reg [LANE_W-1:0] seq_src_lane;
  reg [ROW_W-1:0] seq_src_row;
  reg [INDEX_W-1:0] seq_src_index;
  reg [ROW_W-1:0] seq_target;
  reg [CADDR_W-1:0] seq_mat_offset;
  reg [FENCE_W-1:0] seq_fences;
  reg [LONG_W-1:0] seq_long_fences;
  reg [TREE_W-1:0] seq_trees;
  reg seq_mr_sent;
  reg [31:0] seq_tail_value;
  reg seq_tail_valid;

  // program constants
  reg seq_double;
  reg seq_verify;
  reg seq_fault;
  reg [ROW_W-1:0] seq_class;
  reg [BOUND_W-1:0] seq_check_bound;
  reg [11:0] seq_tail_c_left;
  reg [11:0] seq_tail_c_right;
  reg [CADDR_W-1:0] seq_group_base;
  reg [CADDR_W-1:0] seq_class_base;
  reg [WADDR_W-1:0] seq_a_addr;
  reg [WADDR_W-1:0] seq_b_addr;
  reg [WADDR_W-1:0] seq_a2_addr;
  reg [WADDR_W-1:0] seq_b2_addr;
  reg [WADDR_W-1:0] seq_z_addr;
  reg [1:0] seq_route_a;
  reg [1:0] seq_route_b;
  reg [1:0] seq_route_b2;

  // bank addresses, formed in the hazard wait
  reg [CADDR_W-1:0] seq_y_left;
  reg [CADDR_W-1:0] seq_y_right;
  reg [CADDR_W-1:0] seq_y2_left;
  reg [CADDR_W-1:0] seq_y2_right;
  reg [CADDR_W-1:0] seq_const_c;
  reg [CADDR_W-1:0] seq_const_b;

  // descriptor fields
  wire [1:0] desc_kind = prg_desc[PRG_KIND+:2];
  wire [CLASS_W-1:0] desc_class = prg_desc[PRG_CLASS+:CLASS_W];
  wire [BANK_W-1:0] desc_bank = prg_desc[PRG_BANK+:BANK_W];
  wire [1:0] desc_mod = prg_desc[PRG_MOD+:2];
  wire [1:0] desc_x_src = prg_desc[PRG_X_SRC+:2];
  wire [1:0] desc_y_src = prg_desc[PRG_Y_SRC+:2];
  wire [1:0] desc_y2_src = prg_desc[PRG_Y2_SRC+:2];
  wire [VEC_W-1:0] desc_x = prg_desc[PRG_X+:VEC_W];
  wire [VEC_W-1:0] desc_y = prg_desc[PRG_Y+:VEC_W];
  wire [VEC_W-1:0] desc_z = prg_desc[PRG_Z+:VEC_W];
  wire [VEC_W-1:0] desc_x2 = prg_desc[PRG_X2+:VEC_W];
  wire [VEC_W-1:0] desc_y2 = prg_desc[PRG_Y2+:VEC_W];

  // step one routing: a WRAM vector goes to A whenever there is one
  reg [1:0] route_a;
  reg [1:0] route_b;
  reg [1:0] route_b2;
  reg [VEC_W-1:0] route_a_vec;
  reg [VEC_W-1:0] route_b_vec;
  always @(*) begin
    route_a = ROUTE_A_ONE;
    route_b = ROUTE_B_ONE;
    route_a_vec = desc_x;
    route_b_vec = desc_y;
    if (desc_x_src == SRC_WRAM) begin
      route_a = ROUTE_A_WRAM;
      route_a_vec = desc_x;
      if (desc_y_src == SRC_WRAM) route_b = ROUTE_B_WRAM;
      else if (desc_y_src == SRC_BANK) route_b = ROUTE_B_BANK;
    end else if (desc_y_src == SRC_WRAM) begin
      route_a = ROUTE_A_WRAM;
      route_a_vec = desc_y;
      if (desc_x_src == SRC_BANK) route_b = ROUTE_B_BANK;
    end else if (desc_x_src == SRC_BANK || desc_y_src == SRC_BANK) begin
      route_b = ROUTE_B_BANK;
    end

    // x2 is always a working vector, so it takes A
    case (desc_y2_src)
      SRC_WRAM: route_b2 = ROUTE_B_WRAM;
      SRC_BANK: route_b2 = ROUTE_B_BANK;
      default:  route_b2 = ROUTE_B_ONE;
    endcase
  end

  reg [CADDR_W-1:0] desc_group_offset;
  always @(*) begin
    case (desc_mod)
      MOD_P[1:0]: desc_group_offset = C_GROUP_P;
      MOD_Q[1:0]: desc_group_offset = C_GROUP_Q;
      default: desc_group_offset = {CADDR_W{1'b0}};
    endcase
  end

  wire [CLASS_W-1:0] class_less_one = desc_class - 1'b1;
  wire [CADDR_W-1:0] desc_bank_wide = {{(CADDR_W - BANK_W) {1'b0}}, desc_bank};
  wire [CADDR_W-1:0] desc_class_wide = {{(CADDR_W - CLASS_W) {1'b0}}, class_less_one};
  wire [CADDR_W-1:0] desc_group_base = C_CRAM_BANK + desc_bank_wide * C_BANK_WORDS +
      desc_group_offset;
  wire [CADDR_W-1:0] desc_class_base = C_CRAM_CLASS + desc_class_wide * C_CLASS_WORDS;
  wire [BOUND_W-1:0] desc_check_bound = B_LANES * {{(BOUND_W - CLASS_W) {1'b0}}, desc_class} +
      B_TWO;
  wire [WADDR_W-1:0] route_a_wide = {{(WADDR_W - VEC_W) {1'b0}}, route_a_vec};
  wire [WADDR_W-1:0] route_b_wide = {{(WADDR_W - VEC_W) {1'b0}}, route_b_vec};
  wire [WADDR_W-1:0] desc_x2_wide = {{(WADDR_W - VEC_W) {1'b0}}, desc_x2};
  wire [WADDR_W-1:0] desc_y2_wide = {{(WADDR_W - VEC_W) {1'b0}}, desc_y2};
  wire [WADDR_W-1:0] desc_z_wide = {{(WADDR_W - VEC_W) {1'b0}}, desc_z};

  // Bank vectors of group N are ROWS high, those of p and q HALF_ROWS. A kind
  // used in both bases keeps its right part one height above the left.
  function [CADDR_W-1:0] kind_offset;
    input [KIND_W-1:0] kind;
    input full_height;
    reg [CADDR_W-1:0] kind_wide;
    begin
      kind_wide   = {{(CADDR_W - KIND_W) {1'b0}}, kind};
      kind_offset = full_height ? kind_wide * C_ROWS : kind_wide * C_HALF_ROWS;
    end
  endfunction

  wire group_full = (slot_desc[PRG_MOD+:2] == MOD_N[1:0]);
  wire [KIND_W-1:0] slot_y_kind = slot_desc[PRG_Y_KIND+:KIND_W];
  wire [KIND_W-1:0] slot_y2_kind = slot_desc[PRG_Y2_KIND+:KIND_W];
  wire [CADDR_W-1:0] y_left_offset = kind_offset(slot_y_kind, group_full);
  wire [CADDR_W-1:0] y_right_offset = kind_offset(slot_y_kind + 1'b1, group_full);
  wire [CADDR_W-1:0] y2_left_offset = kind_offset(slot_y2_kind, group_full);
  wire [CADDR_W-1:0] y2_right_offset = kind_offset(slot_y2_kind + 1'b1, group_full);
  wire [KIND_W-1:0] const_c_kind = seq_verify ? KIND_NINV : KIND_C;
  wire [KIND_W-1:0] const_b_kind = seq_verify ? KIND_NNINV : KIND_B;
  wire [CADDR_W-1:0] const_c_offset = kind_offset(const_c_kind, group_full);
  wire [CADDR_W-1:0] const_b_offset = kind_offset(const_b_kind, group_full);

  // step progress
  wire [ROW_W-1:0] last_row = seq_class;
  wire row_is_last = (seq_row == last_row);
  wire source_is_last = (seq_src_row == last_row);
  wire target_is_last = (seq_target == last_row - 1'b1);
  wire fences_clear = (seq_fences == {FENCE_W{1'b0}});
  wire long_fences_clear = (seq_long_fences == {LONG_W{1'b0}});

  // A step waits for the fences of the steps it reads. The independent half
  // of xi and of the left result is issued ahead of that wait.
  reg step_go;
  always @(*) begin
    case (seq_state)
      S_HL, S_HR, S_H2L, S_H2R, S_XA, S_ZR, S_VA, S_VB: step_go = 1'b1;
      S_MU, S_E1T, S_E1M, S_E1O, S_E2T, S_E2M, S_E2O: step_go = fences_clear;
      S_XB, S_ZT: step_go = fences_clear && seq_tail_valid;
      S_ZQ: step_go = rs_q_valid;
      default: step_go = 1'b0;
    endcase
  end

  assign op_ready = step_go;
  assign op_short = step_go && (seq_state != S_E1O) && (seq_state != S_E2O);
  assign prg_ready = (seq_state == S_IDLE);
  assign slot_busy = (seq_state != S_IDLE);
  assign slot_reads_issued = (seq_state != S_IDLE) && (seq_state != S_HAZARD) &&
      (seq_state != S_HL) && (seq_state != S_HR) && (seq_state != S_H2L) &&
      (seq_state != S_H2R) && (seq_state != S_VA) && (seq_state != S_VB);

  // operation word of the step
  wire op_fence;
  wire op_fence_long;

  sjp_seq_slot_op #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .SLOT_INDEX(SLOT_INDEX)
  ) u_op (
      .op_state(seq_state),
      .op_step_row(seq_row),
      .op_row_is_last(row_is_last),
      .op_src_lane(seq_src_lane),
      .op_src_row(seq_src_row),
      .op_source_is_last(source_is_last),
      .op_src_index(seq_src_index),
      .op_target(seq_target),
      .op_target_is_last(target_is_last),
      .op_mat_offset(seq_mat_offset),
      .op_double(seq_double),
      .op_class(seq_class),
      .op_check_bound(seq_check_bound),
      .op_tail_c_left(seq_tail_c_left),
      .op_tail_c_right(seq_tail_c_right),
      .op_tail_value(seq_tail_value),
      .op_class_base(seq_class_base),
      .op_a_addr(seq_a_addr),
      .op_b_addr(seq_b_addr),
      .op_a2_addr(seq_a2_addr),
      .op_b2_addr(seq_b2_addr),
      .op_z_addr(seq_z_addr),
      .op_route_a(seq_route_a),
      .op_route_b(seq_route_b),
      .op_route_b2(seq_route_b2),
      .op_y_left(seq_y_left),
      .op_y_right(seq_y_right),
      .op_y2_left(seq_y2_left),
      .op_y2_right(seq_y2_right),
      .op_const_c(seq_const_c),
      .op_const_b(seq_const_b),
      .op_q(rs_q),
      .op_word(op_word),
      .op_fence(op_fence),
      .op_fence_long(op_fence_long)
  );

  // fence count, short fences of our own slot only
  wire fence_issued = op_grant && op_fence && !op_fence_long;
  wire fence_returned = fence_valid && (fence_slot == SLOT_ID);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_fences <= {FENCE_W{1'b0}};
    end else if (fence_issued && !fence_returned) begin
      seq_fences <= seq_fences + 1'b1;
    end else if (!fence_issued && fence_returned) begin
      seq_fences <= seq_fences - 1'b1;
    end
  end

  // Long fences of the slot. The service slot also counts the raw operations
  // of key setup, because one issued next to the accept of a program returns
  // while that program runs.
  wire long_issued = (op_grant && op_fence && op_fence_long) || raw_fence_issued;
  wire long_returned = fence_long_valid && (fence_long_slot == SLOT_ID);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_long_fences <= {LONG_W{1'b0}};
    end else if (long_issued && !long_returned) begin
      seq_long_fences <= seq_long_fences + 1'b1;
    end else if (!long_issued && long_returned) begin
      seq_long_fences <= seq_long_fences - 1'b1;
    end
  end

  // Tree results still on their way, and whether the program has sent its
  // s_r. A faulted program leaves the drain only once the tree has returned
  // all of its results and, if s_r went out, its redundant word is written.
  // The tree outlasts the short fences, so a late s_r, sigma or z_r would
  // otherwise land in the slot's next program.
  wire tree_issued = op_grant && op_word[LOP_DST_TREE] && op_word[LOP_LAST];
  wire tree_returned = tree_valid && (tree_slot == SLOT_ID);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_trees <= {TREE_W{1'b0}};
    end else if (tree_issued && !tree_returned) begin
      seq_trees <= seq_trees + 1'b1;
    end else if (!tree_issued && tree_returned) begin
      seq_trees <= seq_trees - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_mr_sent <= 1'b0;
    else if (slot_start) seq_mr_sent <= 1'b0;
    else if (op_grant && seq_state == S_E1M && row_is_last) seq_mr_sent <= 1'b1;
  end

  wire fault_settled = (seq_trees == {TREE_W{1'b0}}) && (rs_z_written || !seq_mr_sent);
  wire results_in = seq_fault ? fault_settled : rs_z_written;

  // The program stops counting as running in the cycle its last fence
  // returns, while the count still shows it. A younger program then leaves its
  // hazard wait in time to issue in the write cycle of our last result.
  wire last_fence_returning = fence_returned && (seq_fences == {{(FENCE_W - 1) {1'b0}}, 1'b1});
  wire verdict_pending = seq_verify && !long_fences_clear;
  wire program_finished = (seq_state == S_DRAIN) && results_in && !verdict_pending &&
      (fences_clear || last_fence_returning);
  assign slot_running = slot_busy && !program_finished;

  // tail value from the adder tree
  wire tail_clear = op_grant && (seq_state == S_E1T || seq_state == S_E2T) &&
      (seq_row == {ROW_W{1'b0}});
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_tail_valid <= 1'b0;
      seq_tail_value <= 32'd0;
    end else if (tree_valid && tree_slot == SLOT_ID && tree_tag == TREE_TAG_TAIL) begin
      seq_tail_valid <= 1'b1;
      seq_tail_value <= tree_value;
    end else if (tail_clear) begin
      seq_tail_valid <= 1'b0;
    end
  end

  // program constants at accept
  wire accept = prg_valid && prg_ready;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_desc <= {PRG_W{1'b0}};
      seq_double <= 1'b0;
      seq_verify <= 1'b0;
      seq_class <= {ROW_W{1'b0}};
      seq_check_bound <= {BOUND_W{1'b0}};
      seq_tail_c_left <= 12'd0;
      seq_tail_c_right <= 12'd0;
      seq_group_base <= {CADDR_W{1'b0}};
      seq_class_base <= {CADDR_W{1'b0}};
      seq_a_addr <= {WADDR_W{1'b0}};
      seq_b_addr <= {WADDR_W{1'b0}};
      seq_a2_addr <= {WADDR_W{1'b0}};
      seq_b2_addr <= {WADDR_W{1'b0}};
      seq_z_addr <= {WADDR_W{1'b0}};
      seq_route_a <= ROUTE_A_WRAM;
      seq_route_b <= ROUTE_B_WRAM;
      seq_route_b2 <= ROUTE_B_WRAM;
    end else if (accept) begin
      slot_desc <= prg_desc;
      seq_double <= (desc_kind == PRG_PRODUCT2);
      seq_verify <= (desc_kind == PRG_VERIFY);
      seq_class <= desc_class[ROW_W-1:0];
      seq_check_bound <= desc_check_bound;
      seq_tail_c_left <= tail_c_left[desc_class];
      seq_tail_c_right <= tail_c_right[desc_class];
      seq_group_base <= desc_group_base;
      seq_class_base <= desc_class_base;
      seq_a_addr <= route_a_wide * W_VEC_WORDS;
      seq_b_addr <= route_b_wide * W_VEC_WORDS;
      seq_a2_addr <= desc_x2_wide * W_VEC_WORDS;
      seq_b2_addr <= desc_y2_wide * W_VEC_WORDS;
      seq_z_addr <= desc_z_wide * W_VEC_WORDS;
      seq_route_a <= route_a;
      seq_route_b <= route_b;
      seq_route_b2 <= route_b2;
    end
  end

  // The bank addresses take a second stage, so that no multiply sits on the
  // accept path. The hazard wait lasts at least one cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_y_left   <= {CADDR_W{1'b0}};
      seq_y_right  <= {CADDR_W{1'b0}};
      seq_y2_left  <= {CADDR_W{1'b0}};
      seq_y2_right <= {CADDR_W{1'b0}};
      seq_const_c  <= {CADDR_W{1'b0}};
      seq_const_b  <= {CADDR_W{1'b0}};
    end else if (seq_state == S_HAZARD) begin
      seq_y_left   <= seq_group_base + y_left_offset;
      seq_y_right  <= seq_group_base + y_right_offset;
      seq_y2_left  <= seq_group_base + y2_left_offset;
      seq_y2_right <= seq_group_base + y2_right_offset;
      seq_const_c  <= seq_group_base + const_c_offset;
      seq_const_b  <= seq_group_base + const_b_offset;
    end
  end

  // step walk
  wire row_step = op_grant && (seq_state != S_E1O) && (seq_state != S_E2O);
  wire ordinary_step = op_grant && (seq_state == S_E1O || seq_state == S_E2O);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= S_IDLE;
      seq_row <= {ROW_W{1'b0}};
      seq_src_lane <= {LANE_W{1'b0}};
      seq_src_row <= {ROW_W{1'b0}};
      seq_src_index <= {INDEX_W{1'b0}};
      seq_target <= {ROW_W{1'b0}};
      seq_mat_offset <= {CADDR_W{1'b0}};
      slot_start <= 1'b0;
      prg_done <= 1'b0;
      prg_fail <= 1'b0;
      seq_fault <= 1'b0;
    end else begin
      slot_start <= 1'b0;
      prg_done   <= 1'b0;
      prg_fail   <= 1'b0;

      if (row_step) begin
        if (row_is_last) begin
          seq_row <= {ROW_W{1'b0}};
          case (seq_state)
            S_HL: seq_state <= seq_double ? S_H2L : S_HR;
            S_H2L: seq_state <= S_HR;
            S_HR: seq_state <= seq_double ? S_H2R : S_MU;
            S_H2R: seq_state <= S_MU;
            S_MU: seq_state <= S_E1T;
            S_E1T: seq_state <= S_E1M;
            S_E1M: seq_state <= S_E1O;
            S_XA: seq_state <= S_XB;
            S_XB: seq_state <= S_E2T;
            S_E2T: seq_state <= S_E2M;
            S_E2M: seq_state <= S_E2O;
            S_ZR: seq_state <= S_ZQ;
            S_ZQ: seq_state <= S_ZT;
            S_VA: seq_state <= S_VB;
            default: seq_state <= S_DRAIN;
          endcase
        end else begin
          seq_row <= seq_row + 1'b1;
        end
      end

      if (ordinary_step) begin
        if (target_is_last) begin
          seq_target <= {ROW_W{1'b0}};
          seq_mat_offset <= {CADDR_W{1'b0}};
          if (source_is_last) begin
            seq_src_lane <= {LANE_W{1'b0}};
            seq_src_row <= {ROW_W{1'b0}};
            seq_src_index <= {INDEX_W{1'b0}};
            seq_state <= (seq_state == S_E1O) ? S_XA : S_ZR;
          end else begin
            seq_src_index <= seq_src_index + 1'b1;
            if (seq_src_lane == LAST_LANE) begin
              seq_src_lane <= {LANE_W{1'b0}};
              seq_src_row  <= seq_src_row + 1'b1;
            end else begin
              seq_src_lane <= seq_src_lane + 1'b1;
            end
          end
        end else begin
          seq_target <= seq_target + 1'b1;
          seq_mat_offset <= seq_mat_offset + C_K_MAX;
        end
      end

      case (seq_state)
        S_IDLE: begin
          if (accept) seq_state <= S_HAZARD;
          seq_fault <= 1'b0;
        end
        S_HAZARD:
        if (hazard_clear) begin
          seq_state  <= seq_verify ? S_VA : S_HL;
          slot_start <= 1'b1;
        end
        S_DRAIN:
        if (fences_clear && results_in && !verdict_pending) begin
          seq_state <= S_IDLE;
          prg_done  <= 1'b1;
          prg_fail  <= (seq_verify && check_fail) || seq_fault;
        end
        S_HL, S_HR, S_MU, S_E1T, S_E1M, S_E1O, S_XA, S_XB, S_E2T, S_E2M, S_E2O, S_ZR, S_ZQ, S_ZT,
            S_H2L, S_H2R, S_VA, S_VB:
        ;

        // An unused encoding can only come from a fault. We end the program
        // through the drain with a failed verdict, and wait for its redundant
        // word only if its s_r was sent, because otherwise it never comes.
        default: begin
          seq_state <= S_DRAIN;
          seq_fault <= 1'b1;
        end
      endcase
    end
  end

endmodule
