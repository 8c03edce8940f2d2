// Channel table build on the service slot, run once after reset. We clear
// every constant RAM word, then fill the matrix columns by batch inversion per
// target row (prefix products of the source moduli, one Fermat inversion, and
// a backward pass), the split entries by Fermat with a broadcast modulus and
// exponent, and the class vectors from the generated table one lane at a time.
module sjp_keysetup_table #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    clk,
    rst_n,
    tb_start,
    tb_busy,
    tb_done,
    tb_op_valid,
    tb_op,
    tb_op_ready,
    tb_fence
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  `include "sjp_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire tb_start;
  output wire tb_busy;
  output reg tb_done;

  output wire tb_op_valid;
  output reg [LOP_W-1:0] tb_op;
  input wire tb_op_ready;
  input wire tb_fence;

  // scratch words in the working RAM, free until the block reports ready
  localparam MAT_INV_BASE = CLASSES * K_MAX;
  localparam SPLIT_CHAINS = 2 * (CLASSES + 1) * ROWS;
  localparam SPLIT_R_BASE = SPLIT_CHAINS;
  localparam SPLIT_GROUPS = 2 * (CLASSES + 1);
  localparam CLASS_WORDS = CLASSES * 5 * ROWS;
  localparam [31:0] MR_EXPONENT = 32'h7fff_ffff;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SWEEP = 4'd1;
  localparam [3:0] ST_PRE_LOOK = 4'd2;
  localparam [3:0] ST_PRE_ISSUE = 4'd3;
  localparam [3:0] ST_INVERT = 4'd5;
  localparam [3:0] ST_POST_LOOK = 4'd6;
  localparam [3:0] ST_POST_WORD = 4'd7;
  localparam [3:0] ST_POST_STEP = 4'd8;
  localparam [3:0] ST_POST_WRITE = 4'd10;
  localparam [3:0] ST_SPLIT_INIT = 4'd11;
  localparam [3:0] ST_SPLIT_RUN = 4'd12;
  localparam [3:0] ST_SPLIT_WORD = 4'd13;
  localparam [3:0] ST_CLASS = 4'd14;
  localparam [3:0] ST_CWRITE = 4'd15;

  reg [3:0] state;
  reg [3:0] resume;
  reg waiting;
  reg direction;
  reg [7:0] source;
  reg [3:0] target;
  reg [CADDR_W-1:0] cram_addr;
  reg [31:0] source_value;
  reg [7:0] split_chain;
  reg [4:0] split_group;
  reg [3:0] split_row;
  reg [3:0] class_index;
  reg [2:0] class_kind;
  reg [3:0] class_row;
  reg [LANE_W-1:0] class_lane;
  reg [31:0] class_value;
  reg [CADDR_W-1:0] class_offset;
  reg class_pass;
  reg fm_start;

  wire accept = tb_op_valid && tb_op_ready;
  wire fence_seen = tb_fence;

  // Fermat engine
  wire fm_done;
  wire fm_fault;
  wire [7:0] fm_chain;
  wire [4:0] fm_group;
  wire [3:0] fm_row;
  wire fm_op_valid;
  wire [LOP_W-1:0] fm_op;
  reg fm_base;
  reg fm_mod_bcast;
  reg [11:0] fm_mod_c;
  reg fm_cond_bcast;
  reg [31:0] fm_exponent;
  reg [WADDR_W-1:0] fm_x_addr;
  reg [WADDR_W-1:0] fm_r_addr;
  wire fm_active = (state == ST_INVERT) || (state == ST_SPLIT_RUN);

  sjp_keysetup_fermat #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) fermat (
      .clk(clk),
      .rst_n(rst_n),
      .fm_start(fm_start),
      .fm_groups((state == ST_INVERT) ? 5'd1 : SPLIT_GROUPS[4:0]),
      .fm_rows((state == ST_INVERT) ? CLASSES[3:0] : ROWS[3:0]),
      .fm_abort(1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      // completion is taken from the done pulse
      .fm_busy(),
      /* verilator lint_on PINCONNECTEMPTY */
      .fm_done(fm_done),
      .fm_fault(fm_fault),
      .fm_chain(fm_chain),
      .fm_group(fm_group),
      .fm_row(fm_row),
      .fm_base(fm_base),
      .fm_mod_bcast(fm_mod_bcast),
      .fm_mod_c(fm_mod_c),
      .fm_cond_bcast(fm_cond_bcast),
      .fm_exponent(fm_exponent),
      .fm_x_addr(fm_x_addr),
      .fm_r_addr(fm_r_addr),
      .fm_op_valid(fm_op_valid),
      .fm_op(fm_op),
      .fm_op_ready(tb_op_ready && fm_active),
      .fm_fence(tb_fence && fm_active)
  );

  // split targets: group g < CLASSES+1 inverts left moduli modulo right
  // channel L*(g+1), the rest right moduli modulo left channels, and the
  // last group of each direction works modulo 2^32
  function [8:0] split_target_index;
    input [4:0] group;
    reg [4:0] u;
    reg side;
    begin
      side = (group >= CLASSES[4:0] + 5'd1);
      u = side ? group - CLASSES[4:0] - 5'd1 : group;
      split_target_index = 9'd2 * (LANES[8:0] * ({4'd0, u} + 9'd1)) + {8'd0, !side};
    end
  endfunction

  function split_is_mr;
    input [4:0] group;
    begin
      split_is_mr = (group == CLASSES[4:0]) || (group == 5'd2 * CLASSES[4:0] + 5'd1);
    end
  endfunction

  function split_side;
    input [4:0] group;
    begin
      split_side = (group >= CLASSES[4:0] + 5'd1);
    end
  endfunction

  wire [4:0] op_group = (state == ST_SPLIT_RUN) ? fm_group : split_group;
  wire [8:0] op_target_index = split_target_index(op_group);
  wire op_target_mr = split_is_mr(op_group);
  wire [11:0] op_target_c = op_target_mr ? 12'd0 : sjp_modulus_c(op_target_index);
  wire [31:0] op_target_exponent = op_target_mr ? MR_EXPONENT : sjp_inverse_exponent(
      op_target_index
  );

  // source modulus of the matrix pass
  wire [8:0] source_index = {source, direction};
  wire [31:0] source_modulus = 32'd0 - {20'd0, sjp_modulus_c(source_index)};

  // class word lookup, one lane ahead of the issue
  wire [7:0] class_channel_next = {3'd0, class_lane} + 8'd1 + LANES[7:0] * {4'd0, class_row};
  wire class_row_end = (class_row == ROWS[3:0] - 4'd1);
  wire class_kind_end = (class_kind == 3'd4);
  wire [3:0] class_row_next = class_row_end ? 4'd0 : class_row + 4'd1;
  wire [2:0] class_kind_next = !class_row_end ? class_kind : class_kind_end ? 3'd0 : class_kind + 3'd1;
  wire [3:0] class_index_next = (class_row_end && class_kind_end) ? class_index + 4'd1 : class_index;
  function [31:0] class_word;
    input [3:0] index;
    input [2:0] kind;
    input [7:0] channel;
    begin
      if (SMALL_BUILD != 0) class_word = sjp_class_word_small(index, kind, channel);
      else class_word = sjp_class_word_large(index, kind, channel);
    end
  endfunction

  // matrix addresses
  wire [WADDR_W-1:0] prefix_addr = target * K_MAX[WADDR_W-1:0] + {{(WADDR_W - 8) {1'b0}}, source};
  wire [WADDR_W-1:0] inverse_addr = MAT_INV_BASE[WADDR_W-1:0] + {{(WADDR_W - 4) {1'b0}}, target};
  wire [CADDR_W-1:0] matrix_base = direction ? CRAM_MAT2[CADDR_W-1:0] : CRAM_MAT1[CADDR_W-1:0];
  wire target_base = !direction;
  wire last_target = (target == CLASSES[3:0] - 4'd1);

  // Fermat operands
  always @* begin
    if (state == ST_INVERT) begin
      fm_base = target_base;
      fm_mod_bcast = 1'b0;
      fm_mod_c = 12'd0;
      fm_cond_bcast = 1'b0;
      fm_exponent = 32'd0;
      fm_x_addr = fm_row * K_MAX[WADDR_W-1:0] + K_MAX[WADDR_W-1:0] - 1'b1;
      fm_r_addr = MAT_INV_BASE[WADDR_W-1:0] + {{(WADDR_W - 4) {1'b0}}, fm_row};
    end else begin
      fm_base = split_side(fm_group);
      fm_mod_bcast = 1'b1;
      fm_mod_c = op_target_c;
      fm_cond_bcast = 1'b1;
      fm_exponent = op_target_exponent;
      fm_x_addr = {{(WADDR_W - 8) {1'b0}}, fm_chain};
      fm_r_addr = SPLIT_R_BASE[WADDR_W-1:0] + {{(WADDR_W - 8) {1'b0}}, fm_chain};
    end
  end

  assign tb_busy = (state != ST_IDLE);
  assign tb_op_valid = fm_active ? fm_op_valid : !waiting && (
      state == ST_SWEEP || state == ST_PRE_ISSUE || state == ST_POST_WORD ||
      state == ST_POST_STEP || state == ST_POST_WRITE || state == ST_SPLIT_INIT ||
      state == ST_SPLIT_WORD || state == ST_CLASS || state == ST_CWRITE);

  // sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      resume <= ST_IDLE;
      waiting <= 1'b0;
      direction <= 1'b0;
      source <= 8'd0;
      target <= 4'd0;
      cram_addr <= {CADDR_W{1'b0}};
      source_value <= 32'd0;
      split_chain <= 8'd0;
      split_group <= 5'd0;
      split_row <= 4'd0;
      class_index <= 4'd1;
      class_kind <= 3'd0;
      class_row <= 4'd0;
      class_lane <= {LANE_W{1'b0}};
      class_value <= 32'd0;
      class_offset <= {CADDR_W{1'b0}};
      class_pass <= 1'b0;
      fm_start <= 1'b0;
      tb_done <= 1'b0;
    end else begin
      fm_start <= 1'b0;
      tb_done  <= 1'b0;
      if (waiting) begin
        if (fence_seen) begin
          waiting <= 1'b0;
          state <= resume;
          fm_start <= (resume == ST_INVERT) || (resume == ST_SPLIT_RUN);
        end
      end else begin
        case (state)
          ST_IDLE: begin
            if (tb_start) begin
              state <= ST_SWEEP;
              cram_addr <= {CADDR_W{1'b0}};
              direction <= 1'b0;
              split_chain <= 8'd0;
              class_index <= 4'd1;
              class_kind <= 3'd0;
              class_row <= 4'd0;
              class_lane <= {LANE_W{1'b0}};
              class_offset <= {CADDR_W{1'b0}};
              class_pass <= 1'b0;
            end
          end

          // clear every constant word
          ST_SWEEP: begin
            if (accept) begin
              cram_addr <= cram_addr + 1'b1;
              if (cram_addr == CRAM_DEPTH[CADDR_W-1:0] - 1'b1) begin
                state  <= ST_PRE_LOOK;
                source <= 8'd0;
                target <= 4'd0;
              end
            end
          end

          // prefix products
          ST_PRE_LOOK: begin
            source_value <= source_modulus;
            state <= ST_PRE_ISSUE;
          end
          ST_PRE_ISSUE: begin
            if (accept) begin
              if (last_target) begin
                target  <= 4'd0;
                waiting <= 1'b1;
                if (source == K_MAX[7:0] - 8'd1) begin
                  resume <= ST_INVERT;
                end else begin
                  resume <= ST_PRE_LOOK;
                  source <= source + 8'd1;
                end
              end else begin
                target <= target + 4'd1;
              end
            end
          end

          // One inversion per target row. A faulted inversion leaves the
          // table unfinished, so the block never reports ready on a bad table.
          ST_INVERT: begin
            if (fm_done) state <= fm_fault ? ST_IDLE : ST_POST_LOOK;
          end

          // Backward pass, one matrix word per step. A CWRITE reads the CWREG
          // in its issue stage, so the next word's MAC may follow it at once.
          ST_POST_LOOK: begin
            source_value <= source_modulus;
            state <= ST_POST_WORD;
          end
          ST_POST_WORD: begin
            if (accept) begin
              if (source == 8'd0) begin
                waiting <= 1'b1;
                resume  <= ST_POST_WRITE;
              end else begin
                state <= ST_POST_STEP;
              end
            end
          end
          ST_POST_STEP: begin
            if (accept) begin
              waiting <= 1'b1;
              resume  <= ST_POST_WRITE;
            end
          end
          ST_POST_WRITE: begin
            if (accept) begin
              if (!last_target) begin
                target <= target + 4'd1;
                state  <= ST_POST_WORD;
              end else begin
                target <= 4'd0;
                if (source != 8'd0) begin
                  source <= source - 8'd1;
                  state  <= ST_POST_LOOK;
                end else if (!direction) begin
                  direction <= 1'b1;
                  state <= ST_PRE_LOOK;
                end else begin
                  state <= ST_SPLIT_INIT;
                  split_chain <= 8'd0;
                  split_group <= 5'd0;
                  split_row <= 4'd0;
                end
              end
            end
          end

          // split entries: own modulus reduced by the foreign one, then Fermat
          ST_SPLIT_INIT: begin
            if (accept) begin
              if (split_chain == SPLIT_CHAINS[7:0] - 8'd1) begin
                split_chain <= 8'd0;
                split_group <= 5'd0;
                split_row <= 4'd0;
                waiting <= 1'b1;
                resume <= ST_SPLIT_RUN;
              end else begin
                split_chain <= split_chain + 8'd1;
                if (split_row == ROWS[3:0] - 4'd1) begin
                  split_row   <= 4'd0;
                  split_group <= split_group + 5'd1;
                end else begin
                  split_row <= split_row + 4'd1;
                end
              end
            end
          end
          ST_SPLIT_RUN: begin
            if (fm_done) state <= fm_fault ? ST_IDLE : ST_SPLIT_WORD;
          end
          ST_SPLIT_WORD: begin
            if (accept) begin
              waiting <= 1'b1;
              resume  <= ST_CWRITE;
            end
          end

          // class vectors, one lane at a time through the lane's CWREG
          ST_CLASS: begin
            if (accept) begin
              class_lane  <= class_lane + 1'b1;
              class_value <= class_word(class_index, class_kind, class_channel_next);
              if (class_lane == LANES[LANE_W-1:0] - 1'b1) begin
                waiting <= 1'b1;
                resume  <= ST_CWRITE;
              end
            end
          end

          // shared CWREG write of the split and class passes
          ST_CWRITE: begin
            if (accept) begin
              if (!class_pass) begin
                split_chain <= split_chain + 8'd1;
                if (split_chain == SPLIT_CHAINS[7:0] - 8'd1) begin
                  class_pass <= 1'b1;
                  state <= ST_CLASS;
                  class_value <= class_word(4'd1, 3'd0, 8'd0);
                end else begin
                  state <= ST_SPLIT_WORD;
                end
              end else begin
                class_lane <= {LANE_W{1'b0}};
                class_offset <= class_offset + 1'b1;
                class_index <= class_index_next;
                class_kind <= class_kind_next;
                class_row <= class_row_next;
                class_value <= class_word(
                    class_index_next, class_kind_next, LANES[7:0] * {4'd0, class_row_next}
                );
                if (class_offset == CLASS_WORDS[CADDR_W-1:0] - 1'b1) begin
                  state   <= ST_IDLE;
                  tb_done <= 1'b1;
                end else begin
                  state <= ST_CLASS;
                end
              end
            end
          end

          default: state <= ST_IDLE;
        endcase
      end
    end
  end

  // op word
  always @* begin
    tb_op = {LOP_W{1'b0}};
    tb_op[LOP_SLOT+:2] = SERVICE_SLOT[1:0];
    tb_op[LOP_ALL_LANES] = 1'b1;
    case (state)
      ST_INVERT, ST_SPLIT_RUN: tb_op = fm_op;
      ST_SWEEP: begin
        tb_op[LOP_KIND+:2] = LOP_KIND_CWRITE;
        tb_op[LOP_CA+:CADDR_W] = cram_addr;
      end
      ST_PRE_ISSUE: begin
        tb_op[LOP_KIND+:2] = LOP_KIND_MAC;
        tb_op[LOP_CLEAR] = 1'b1;
        tb_op[LOP_LAST] = 1'b1;
        tb_op[LOP_FENCE] = last_target;
        tb_op[LOP_BASE] = target_base;
        tb_op[LOP_ROW+:ROW_W] = target;
        tb_op[LOP_SEL_A+:2] = SEL_A_BUS;
        tb_op[LOP_BUS+:32] = source_value;
        tb_op[LOP_SEL_B+:2] = (source == 8'd0) ? SEL_B_ONE : SEL_B_WRAM;
        tb_op[LOP_WA1+:WADDR_W] = prefix_addr - 1'b1;
        tb_op[LOP_DST_WRAM] = 1'b1;
        tb_op[LOP_WD+:WADDR_W] = prefix_addr;
      end
      ST_POST_WORD: begin
        tb_op[LOP_KIND+:2] = LOP_KIND_MAC;
        tb_op[LOP_CLEAR] = 1'b1;
        tb_op[LOP_LAST] = 1'b1;
        tb_op[LOP_FENCE] = (source == 8'd0);
        tb_op[LOP_BASE] = target_base;
        tb_op[LOP_ROW+:ROW_W] = target;
        tb_op[LOP_SEL_A+:2] = SEL_A_WRAM;
        tb_op[LOP_WA0+:WADDR_W] = inverse_addr;
        tb_op[LOP_SEL_B+:2] = (source == 8'd0) ? SEL_B_ONE : SEL_B_WRAM;
        tb_op[LOP_WA1+:WADDR_W] = prefix_addr - 1'b1;
        tb_op[LOP_DST_CWREG] = 1'b1;
      end
      ST_POST_STEP: begin
        tb_op[LOP_KIND+:2] = LOP_KIND_MAC;
        tb_op[LOP_CLEAR] = 1'b1;
        tb_op[LOP_LAST] = 1'b1;
        tb_op[LOP_FENCE] = 1'b1;
        tb_op[LOP_BASE] = target_base;
        tb_op[LOP_ROW+:ROW_W] = target;
        tb_op[LOP_SEL_A+:2] = SEL_A_BUS;
        tb_op[LOP_BUS+:32] = source_value;
        tb_op[LOP_SEL_B+:2] = SEL_B_WRAM;
        tb_op[LOP_WA1+:WADDR_W] = inverse_addr;
        tb_op[LOP_DST_WRAM] = 1'b1;
        tb_op[LOP_WD+:WADDR_W] = inverse_addr;
      end
      ST_POST_WRITE: begin
        tb_op[LOP_KIND+:2] = LOP_KIND_CWRITE;
        tb_op[LOP_CWRITE_DATA] = 1'b1;
        tb_op[LOP_CA+:CADDR_W] = matrix_base + target * K_MAX[CADDR_W-1:0] + {4'd0, source};
      end
      ST_SPLIT_INIT: begin
        tb_op[LOP_KIND+:2] = LOP_KIND_MAC;
        tb_op[LOP_CLEAR] = 1'b1;
        tb_op[LOP_LAST] = 1'b1;
        tb_op[LOP_FENCE] = (split_chain == SPLIT_CHAINS[7:0] - 8'd1);
        tb_op[LOP_BASE] = split_side(split_group);
        tb_op[LOP_ROW+:ROW_W] = split_row;
        tb_op[LOP_MOD_BCAST] = 1'b1;
        tb_op[LOP_MOD_C+:12] = op_target_c;
        tb_op[LOP_SEL_A+:2] = SEL_A_MSUB;
        tb_op[LOP_SEL_B+:2] = SEL_B_ONE;
        tb_op[LOP_DST_WRAM] = 1'b1;
        tb_op[LOP_WD+:WADDR_W] = {{(WADDR_W - 8) {1'b0}}, split_chain};
      end
      ST_SPLIT_WORD: begin
        tb_op[LOP_KIND+:2] = LOP_KIND_MAC;
        tb_op[LOP_CLEAR] = 1'b1;
        tb_op[LOP_LAST] = 1'b1;
        tb_op[LOP_FENCE] = 1'b1;
        tb_op[LOP_MOD_BCAST] = 1'b1;
        tb_op[LOP_SEL_A+:2] = SEL_A_WRAM;
        tb_op[LOP_WA0+:WADDR_W] = SPLIT_R_BASE[WADDR_W-1:0] + {{(WADDR_W - 8) {1'b0}}, split_chain};
        tb_op[LOP_SEL_B+:2] = SEL_B_ONE;
        tb_op[LOP_DST_CWREG] = 1'b1;
      end
      ST_CLASS: begin
        tb_op[LOP_KIND+:2] = LOP_KIND_MAC;
        tb_op[LOP_CLEAR] = 1'b1;
        tb_op[LOP_LAST] = 1'b1;
        tb_op[LOP_FENCE] = (class_lane == LANES[LANE_W-1:0] - 1'b1);
        tb_op[LOP_ALL_LANES] = 1'b0;
        tb_op[LOP_LANE+:LANE_W] = class_lane;
        tb_op[LOP_MOD_BCAST] = 1'b1;
        tb_op[LOP_SEL_A+:2] = SEL_A_BUS;
        tb_op[LOP_BUS+:32] = class_value;
        tb_op[LOP_SEL_B+:2] = SEL_B_ONE;
        tb_op[LOP_DST_CWREG] = 1'b1;
      end
      ST_CWRITE: begin
        tb_op[LOP_KIND+:2] = LOP_KIND_CWRITE;
        tb_op[LOP_CWRITE_DATA] = 1'b1;
        if (!class_pass) tb_op[LOP_CA+:CADDR_W] = CRAM_SPLIT[CADDR_W-1:0] + {4'd0, split_chain};
        else tb_op[LOP_CA+:CADDR_W] = CRAM_CLASS[CADDR_W-1:0] + class_offset;
      end
      default: ;
    endcase
  end

endmodule
