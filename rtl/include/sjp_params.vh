// Derived build constants. Include inside a module that declares the
// parameters LANES, CONTEXTS and MAX_BITS.

// Every unit includes the whole set and uses part of it.
/* verilator lint_off UNUSEDPARAM */

// build shape
localparam CLASSES = MAX_BITS / (32 * LANES);
localparam K_MAX = LANES * CLASSES + 1;
localparam ROWS = CLASSES + 1;
localparam VEC_WORDS = 2 * ROWS;
localparam ACCS = CLASSES + 2;
localparam JOB_SLOTS = 3;
localparam SLOTS = JOB_SLOTS + 1;
localparam SERVICE_SLOT = JOB_SLOTS;
localparam BANKS = 2 * CONTEXTS;
localparam OPERAND_WORDS = MAX_BITS / 64;
localparam SMALL_BUILD = (LANES < 32) ? 1 : 0;

// common widths
localparam LANE_W = 5;
localparam ROW_W = 4;
localparam ACC_W = 4;
localparam CLASS_W = 4;
localparam CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
localparam BANK_W = CTX_W + 1;
localparam WORDS_W = 7;
localparam ADDR_W = 32;
localparam TAG_W = 8;

// working RAM: vector v, base b, row r at v * VEC_WORDS + b * ROWS + r
localparam CTX_VECS = 11;
localparam SLOT_VECS = 3;
localparam SETUP_VECS = 12;
localparam VEC_SLOT_BASE = CONTEXTS * CTX_VECS;
localparam VEC_SETUP_BASE = VEC_SLOT_BASE + SLOTS * SLOT_VECS;
localparam NVEC = VEC_SETUP_BASE + SETUP_VECS;
localparam VEC_W = $clog2(NVEC);
localparam WRAM_DEPTH = 1 << $clog2(NVEC * VEC_WORDS);
localparam WADDR_W = $clog2(WRAM_DEPTH);

// a prime of a private key needs at most half the classes, plus its tail row
localparam HALF_ROWS = CLASSES / 2 + 1;

// modulus groups of a bank: N at full height, p and q at half height
localparam MOD_N = 0;
localparam MOD_P = 1;
localparam MOD_Q = 2;
localparam GROUP_N_BASE = 0;
localparam GROUP_P_BASE = 8 * ROWS;
localparam GROUP_Q_BASE = GROUP_P_BASE + 10 * HALF_ROWS;
localparam GROUP_WORDS = GROUP_Q_BASE + 6 * HALF_ROWS;

// constant RAM regions, per lane
localparam CRAM_DEPTH = 4096;
localparam CADDR_W = 12;
localparam CRAM_MAT1 = 0;
localparam CRAM_MAT2 = CLASSES * K_MAX;
localparam CRAM_SPLIT = 2 * CLASSES * K_MAX;
localparam CRAM_CLASS = CRAM_SPLIT + 2 * (CLASSES + 1) * ROWS;
localparam CRAM_BANK = CRAM_CLASS + CLASSES * 5 * ROWS;
localparam BANK_WORDS = GROUP_WORDS;
localparam CRAM_USED = CRAM_BANK + BANKS * BANK_WORDS;

// class vector kinds
localparam CK_NEG_D = 0;
localparam CK_K1 = 1;
localparam CK_DP = 2;
localparam CK_A = 3;
localparam CK_E = 4;

// bank vector kinds, at kind * height within the modulus group of a bank.
// A kind used in both bases takes kind (left) and kind + 1 (right).
localparam BK_C = 0;
localparam BK_B = 1;
localparam BK_R2 = 2;
localparam BK_NINV = 4;
localparam BK_NNINV = 5;
localparam BK_QR2 = 6;
localparam BK_X = 4;
localparam BK_QINV = 6;
localparam BK_QNM = 8;


// redundant store: one word per vector, then BANK_SCALARS per bank. The
// scalar of bank kind k of group g is at 5 * g + k / 2, and the modulus
// itself at 5 * g.
localparam BANK_SCALARS = 16;
localparam RS_BANK_BASE = NVEC;
localparam RS_DEPTH = 1 << $clog2(NVEC + BANKS * BANK_SCALARS);
localparam RS_W = $clog2(RS_DEPTH);
localparam BS_GROUP = 5;
localparam BS_N = 0;
localparam BS_R2 = 1;
localparam BS_QR2 = 3;
localparam BS_P = BS_GROUP * MOD_P;
localparam BS_R2P = BS_P + 1;
localparam BS_XP = BS_P + 2;
localparam BS_QINV = BS_P + 3;
localparam BS_QNM = BS_P + 4;
localparam BS_Q = BS_GROUP * MOD_Q;
localparam BS_R2Q = BS_Q + 1;
localparam BS_XQ = BS_Q + 2;

// key store: 64-bit words, KS_BANK_WORDS per bank, then a scratch area per
// context for the private operation, then the constant 2^(S/2) of key setup
localparam HALF_WORDS = OPERAND_WORDS / 2;
localparam KS_BANK_WORDS = 6 * OPERAND_WORDS;
localparam KS_HEADER = 0;
localparam KS_E = 1;
localparam KS_N = 2;
localparam KS_R2 = 2 + OPERAND_WORDS;
localparam KS_P = 2 + 2 * OPERAND_WORDS;
localparam KS_Q = KS_P + HALF_WORDS;
localparam KS_DP = KS_Q + HALF_WORDS;
localparam KS_DQ = KS_DP + HALF_WORDS;
localparam KS_QINV = KS_DQ + HALF_WORDS;
localparam KS_R2P = KS_QINV + HALF_WORDS;
localparam KS_R2Q = KS_R2P + HALF_WORDS;
localparam KS_SCRATCH_BASE = BANKS * KS_BANK_WORDS;
localparam KS_SCRATCH_WORDS = OPERAND_WORDS + 2;
localparam KS_SCRATCH_H = 0;
localparam KS_SCRATCH_A = HALF_WORDS + 1;
localparam KS_T_BASE = KS_SCRATCH_BASE + CONTEXTS * KS_SCRATCH_WORDS;
localparam KS_DEPTH = KS_T_BASE + HALF_WORDS + 1;
localparam KS_ADDR_W = $clog2(KS_DEPTH);

// lane operation word
localparam LOP_SLOT = 0;
localparam LOP_KIND = 2;
localparam LOP_CLEAR = 4;
localparam LOP_LAST = 5;
localparam LOP_FENCE = 6;
localparam LOP_FENCE_LONG = 7;
localparam LOP_ALL_LANES = 8;
localparam LOP_SEL_A = 9;
localparam LOP_SEL_B = 11;
localparam LOP_COND_BCAST = 13;
localparam LOP_COND_BIT = 14;
localparam LOP_MOD_BCAST = 15;
localparam LOP_BASE = 16;
localparam LOP_DST_WRAM = 17;
localparam LOP_DST_TREE = 18;
localparam LOP_DST_CWREG = 19;
localparam LOP_DST_CHECK = 20;
localparam LOP_TREE_TAG = 21;
localparam LOP_CHECK_SAME = 22;
localparam LOP_CHECK_CLEAR = 23;
localparam LOP_CWRITE_DATA = 24;
localparam LOP_BUS_FROM_LANE = 25;
localparam LOP_EXP_INDEX = 26;
localparam LOP_MOD_C = 31;
localparam LOP_BUS = 43;
localparam LOP_ACC = 75;
localparam LOP_ROW = LOP_ACC + ACC_W;
localparam LOP_LANE = LOP_ROW + ROW_W;
localparam LOP_BUS_LANE = LOP_LANE + LANE_W;
localparam LOP_WA0 = LOP_BUS_LANE + LANE_W;
localparam LOP_WA1 = LOP_WA0 + WADDR_W;
localparam LOP_WD = LOP_WA1 + WADDR_W;
localparam LOP_CA = LOP_WD + WADDR_W;
localparam LOP_W = LOP_CA + CADDR_W;

// program descriptor
localparam KIND_W = 4;
localparam PRG_KIND = 0;
localparam PRG_CLASS = 2;
localparam PRG_BANK = PRG_CLASS + CLASS_W;
localparam PRG_MOD = PRG_BANK + BANK_W;
localparam PRG_X_SRC = PRG_MOD + 2;
localparam PRG_Y_SRC = PRG_X_SRC + 2;
localparam PRG_Y_KIND = PRG_Y_SRC + 2;
localparam PRG_Y2_SRC = PRG_Y_KIND + KIND_W;
localparam PRG_Y2_KIND = PRG_Y2_SRC + 2;
localparam PRG_X = PRG_Y2_KIND + KIND_W;
localparam PRG_Y = PRG_X + VEC_W;
localparam PRG_Z = PRG_Y + VEC_W;
localparam PRG_X2 = PRG_Z + VEC_W;
localparam PRG_Y2 = PRG_X2 + VEC_W;
localparam PRG_W = PRG_Y2 + VEC_W;

/* verilator lint_on UNUSEDPARAM */
