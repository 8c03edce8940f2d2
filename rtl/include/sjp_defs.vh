// Encodings shared by every unit and by the register header.

// Every unit includes the whole set and uses part of it.
/* verilator lint_off UNUSEDPARAM */

// command opcodes
localparam [3:0] OP_KEY_LOAD = 4'd1;
localparam [3:0] OP_KEY_COMMIT = 4'd2;
localparam [3:0] OP_RSA_PUBLIC = 4'd3;
localparam [3:0] OP_RSA_PRIVATE = 4'd4;

// completion status
localparam [2:0] ST_OK = 3'd0;
localparam [2:0] ST_ABORTED = 3'd1;
localparam [2:0] ST_NO_KEY = 3'd2;
localparam [2:0] ST_KEY_INVALID = 3'd3;
localparam [2:0] ST_INPUT_RANGE = 3'd4;
localparam [2:0] ST_VERIFY_FAIL = 3'd5;
localparam [2:0] ST_BUS_ERROR = 3'd6;
localparam [2:0] ST_BAD_COMMAND = 3'd7;

// bank slot states
localparam [2:0] BANK_EMPTY = 3'd0;
localparam [2:0] BANK_LOADING = 3'd1;
localparam [2:0] BANK_READY = 3'd2;
localparam [2:0] BANK_ACTIVE = 3'd3;
localparam [2:0] BANK_RETIRED = 3'd4;
localparam [2:0] BANK_ZEROIZING = 3'd5;

// key types in the blob header
localparam [7:0] KEY_TYPE_PUBLIC = 8'd0;
localparam [7:0] KEY_TYPE_PRIVATE = 8'd1;

// register offsets
localparam [11:0] REG_ID = 12'h000;
localparam [11:0] REG_VERSION = 12'h004;
localparam [11:0] REG_CONFIG = 12'h008;
localparam [11:0] REG_STATUS = 12'h00c;
localparam [11:0] REG_ERROR = 12'h010;
localparam [11:0] REG_CMD_OP = 12'h020;
localparam [11:0] REG_CMD_SRC = 12'h024;
localparam [11:0] REG_CMD_DST = 12'h028;
localparam [11:0] REG_CMD_PUSH = 12'h02c;
localparam [11:0] REG_CPL_DATA = 12'h030;
localparam [11:0] REG_CPL_POP = 12'h034;
localparam [11:0] REG_IRQ_STATUS = 12'h040;
localparam [11:0] REG_IRQ_ENABLE = 12'h044;
localparam [11:0] REG_ABORT = 12'h048;
localparam [11:0] REG_BANK_STATE = 12'h100;

localparam [31:0] SJP_ID_VALUE = 32'h534a_5041;
localparam [31:0] SJP_VERSION_VALUE = 32'h0001_0000;

// lane operation kinds and operand selects
localparam [1:0] LOP_KIND_NOP = 2'd0;
localparam [1:0] LOP_KIND_MAC = 2'd1;
localparam [1:0] LOP_KIND_CWRITE = 2'd2;
localparam [1:0] SEL_A_WRAM = 2'd0;
localparam [1:0] SEL_A_BUS = 2'd1;
localparam [1:0] SEL_A_MSUB = 2'd2;
localparam [1:0] SEL_B_WRAM = 2'd0;
localparam [1:0] SEL_B_CRAM = 2'd1;
localparam [1:0] SEL_B_ONE = 2'd2;
localparam [1:0] SEL_B_COND = 2'd3;
localparam TREE_TAG_TAIL = 1'b0;
localparam TREE_TAG_MR = 1'b1;

// program kinds and operand sources
localparam [1:0] PRG_PRODUCT = 2'd0;
localparam [1:0] PRG_PRODUCT2 = 2'd1;
localparam [1:0] PRG_VERIFY = 2'd2;
localparam [1:0] SRC_WRAM = 2'd0;
localparam [1:0] SRC_BANK = 2'd1;
localparam [1:0] SRC_ONE = 2'd2;

/* verilator lint_on UNUSEDPARAM */
