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
localparam CTX_VECS = 8;
localparam SLOT_VECS = 3;
localparam SETUP_VECS = 8;
localparam VEC_SLOT_BASE = CONTEXTS * CTX_VECS;
localparam VEC_SETUP_BASE = VEC_SLOT_BASE + SLOTS * SLOT_VECS;
localparam NVEC = VEC_SETUP_BASE + SETUP_VECS;
localparam VEC_W = $clog2(NVEC);
localparam WRAM_DEPTH = 1 << $clog2(NVEC * VEC_WORDS);
localparam WADDR_W = $clog2(WRAM_DEPTH);

// constant RAM regions, per lane
localparam CRAM_DEPTH = 4096;
localparam CADDR_W = 12;
localparam CRAM_MAT1 = 0;
localparam CRAM_MAT2 = CLASSES * K_MAX;
localparam CRAM_SPLIT = 2 * CLASSES * K_MAX;
localparam CRAM_CLASS = CRAM_SPLIT + 2 * (CLASSES + 1) * ROWS;
localparam CRAM_BANK = CRAM_CLASS + CLASSES * 5 * ROWS;
localparam BANK_WORDS = 16 * ROWS;
localparam CRAM_USED = CRAM_BANK + BANKS * BANK_WORDS;

// class vector kinds
localparam CK_NEG_D = 0;
localparam CK_K1 = 1;
localparam CK_DP = 2;
localparam CK_A = 3;
localparam CK_E = 4;

// bank vector kinds (offset kind * ROWS within a bank)
localparam BK_C = 0;
localparam BK_B = 1;
localparam BK_R2 = 2;
localparam BK_NINV = 4;

// redundant store: one word per vector, then BANK_SCALARS per bank
localparam BANK_SCALARS = 8;
localparam RS_BANK_BASE = NVEC;
localparam RS_DEPTH = 1 << $clog2(NVEC + BANKS * BANK_SCALARS);
localparam RS_W = $clog2(RS_DEPTH);
localparam BS_N = 0;
localparam BS_R2 = 1;

// key store: 64-bit words, KS_BANK_WORDS per bank
localparam KS_BANK_WORDS = 6 * OPERAND_WORDS;
localparam KS_DEPTH = BANKS * KS_BANK_WORDS;
localparam KS_ADDR_W = $clog2(KS_DEPTH);
localparam KS_HEADER = 0;
localparam KS_E = 1;
localparam KS_N = 2;
localparam KS_R2 = 2 + OPERAND_WORDS;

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
localparam PRG_KIND = 0;
localparam PRG_CLASS = 2;
localparam PRG_BANK = PRG_CLASS + CLASS_W;
localparam PRG_X_SRC = PRG_BANK + BANK_W;
localparam PRG_Y_SRC = PRG_X_SRC + 2;
localparam PRG_X = PRG_Y_SRC + 2;
localparam PRG_Y = PRG_X + VEC_W;
localparam PRG_Z = PRG_Y + VEC_W;
localparam PRG_W = PRG_Z + VEC_W;

/* verilator lint_on UNUSEDPARAM */
