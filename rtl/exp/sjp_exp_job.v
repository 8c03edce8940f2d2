// One context's RSA_PUBLIC job: forward conversion, Montgomery ladder on the
// shared lanes, exit from Montgomery form and reverse conversion. The ladder
// runs a fixed sequence of products set only by the exponent length, and an
// exponent bit only chooses which vector ids the two products of a step use.
// The next step's first product is offered as soon as the current step's
// products are accepted, and the sequencer holds it until its operands land.
// An abort is taken at the next product boundary, after which we drain our
// outstanding products and conversions and complete ABORTED.
module sjp_exp_job (
    clk,
    rst_n,
    job_valid,
    job_op,
    job_bank,
    job_src,
    job_dst,
    job_words,
    job_class,
    job_ebits,
    job_e,
    job_ready,
    job_done,
    job_status,
    job_abort,
    exp_abort,
    prod_valid,
    prod_desc,
    prod_ready,
    prod_done,
    exp_fc_request,
    exp_fc_grant,
    exp_fc_done,
    exp_fc_below,
    exp_fc_bus_error,
    exp_rc_request,
    exp_rc_grant,
    exp_rc_done,
    exp_rc_bus_error,
    exp_src,
    exp_dst,
    exp_words,
    exp_class,
    exp_n_addr,
    exp_in_vec,
    exp_out_vec
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;
  parameter CONTEXT = 0;

  // Each module uses only part of the shared parameter set.
  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // job from the context manager
  input job_valid;
  input [3:0] job_op;
  input [BANK_W-1:0] job_bank;
  input [ADDR_W-1:0] job_src;
  input [ADDR_W-1:0] job_dst;
  input [WORDS_W-1:0] job_words;
  input [CLASS_W-1:0] job_class;
  input [6:0] job_ebits;
  input [63:0] job_e;
  output job_ready;
  output reg job_done;
  output reg [2:0] job_status;
  input job_abort;
  output exp_abort;

  // products to the lane arbiter
  output reg prod_valid;
  output reg [PRG_W-1:0] prod_desc;
  input prod_ready;
  input prod_done;

  // converter front ends
  output exp_fc_request;
  input exp_fc_grant;
  input exp_fc_done;
  input exp_fc_below;
  input exp_fc_bus_error;
  output exp_rc_request;
  input exp_rc_grant;
  input exp_rc_done;
  input exp_rc_bus_error;
  output [ADDR_W-1:0] exp_src;
  output [ADDR_W-1:0] exp_dst;
  output [WORDS_W-1:0] exp_words;
  output [CLASS_W-1:0] exp_class;
  output [KS_ADDR_W-1:0] exp_n_addr;
  output [VEC_W-1:0] exp_in_vec;
  output [VEC_W-1:0] exp_out_vec;

  // job states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] S_IDLE = 3'd0;
  localparam [STATE_W-1:0] S_CONVERT_REQ = 3'd1;
  localparam [STATE_W-1:0] S_CONVERT_WAIT = 3'd2;
  localparam [STATE_W-1:0] S_PRODUCT = 3'd3;
  localparam [STATE_W-1:0] S_REVERSE_REQ = 3'd4;
  localparam [STATE_W-1:0] S_REVERSE_WAIT = 3'd5;

  // product steps
  localparam STEP_W = 2;
  localparam [STEP_W-1:0] STEP_MAP = 2'd0;
  localparam [STEP_W-1:0] STEP_SQUARE = 2'd1;
  localparam [STEP_W-1:0] STEP_LADDER = 2'd2;
  localparam [STEP_W-1:0] STEP_EXIT = 2'd3;

  // products accepted in the current step, and products not yet done
  localparam ISSUED_W = 2;
  localparam OUTSTANDING_W = $clog2(JOB_SLOTS + 1);

  // vectors of this context
  localparam [VEC_W-1:0] VEC_BASE = CONTEXT * CTX_VECS;
  localparam [VEC_W-1:0] VEC_INPUT = VEC_BASE;
  localparam [VEC_W-1:0] VEC_R0_EVEN = VEC_BASE + 1;
  localparam [VEC_W-1:0] VEC_R1_EVEN = VEC_BASE + 2;
  localparam [VEC_W-1:0] VEC_R0_ODD = VEC_BASE + 3;
  localparam [VEC_W-1:0] VEC_R1_ODD = VEC_BASE + 4;
  localparam [VEC_W-1:0] VEC_OUTPUT = VEC_BASE + 5;

  localparam [KS_ADDR_W-1:0] KS_BANK_STRIDE = KS_BANK_WORDS[KS_ADDR_W-1:0];
  localparam [KS_ADDR_W-1:0] KS_N_OFFSET = KS_N[KS_ADDR_W-1:0];

  reg [STATE_W-1:0] exp_state;
  reg [STEP_W-1:0] exp_step;
  reg exp_set;
  reg [5:0] exp_steps_left;
  reg [63:0] exp_bits;
  reg [ISSUED_W-1:0] exp_issued;
  reg [OUTSTANDING_W-1:0] exp_outstanding;
  reg exp_abort_seen;

  reg [BANK_W-1:0] exp_bank;
  reg [ADDR_W-1:0] exp_src_r;
  reg [ADDR_W-1:0] exp_dst_r;
  reg [WORDS_W-1:0] exp_words_r;
  reg [CLASS_W-1:0] exp_class_r;
  reg [KS_ADDR_W-1:0] exp_n_addr_r;

  // next-state values
  reg [STATE_W-1:0] state_next;
  reg [STEP_W-1:0] step_next;
  reg set_next;
  reg [5:0] steps_left_next;
  reg [63:0] bits_next;
  reg [ISSUED_W-1:0] issued_next;
  reg [OUTSTANDING_W-1:0] outstanding_next;
  reg operands_known;
  reg finish;
  reg [2:0] finish_status;
  reg valid_next;

  wire job_take = job_valid && job_ready;
  wire product_handshake = prod_valid && prod_ready;
  wire product_hold = prod_valid && !prod_ready;

  assign job_ready = (exp_state == S_IDLE);
  assign exp_abort = exp_abort_seen || (job_abort && (exp_state != S_IDLE));

  assign exp_fc_request = (exp_state == S_CONVERT_REQ) && !exp_abort;
  assign exp_rc_request = (exp_state == S_REVERSE_REQ) && !exp_abort;

  assign exp_src = exp_src_r;
  assign exp_dst = exp_dst_r;
  assign exp_words = exp_words_r;
  assign exp_class = exp_class_r;
  assign exp_n_addr = exp_n_addr_r;
  assign exp_in_vec = VEC_INPUT;
  assign exp_out_vec = VEC_OUTPUT;

  function [ISSUED_W-1:0] step_products;
    input [STEP_W-1:0] step;
    begin
      step_products = (step == STEP_LADDER) ? 2'd2 : 2'd1;
    end
  endfunction

  // The square and a ladder step's R0*R1 read every vector that the step
  // before writes, so they wait behind all of its products whatever the
  // bits. The ladder's second product and the exit read only one of them,
  // and which one depends on the bits, so they are offered only once no
  // product of an earlier step is left. That keeps the schedule independent
  // of the exponent.
  function reads_all;
    input [STEP_W-1:0] step;
    input index;
    begin
      reads_all = (step == STEP_SQUARE) || (step == STEP_LADDER && !index);
    end
  endfunction

  // Product descriptor of one step. In a ladder step product 0 is R0*R1
  // and product 1 the square, and the bit only swaps their vector ids.
  function [PRG_W-1:0] product_desc;
    input [STEP_W-1:0] step;
    input index;
    input set;
    input bit_value;
    input [CLASS_W-1:0] class_value;
    input [BANK_W-1:0] bank_value;
    reg [VEC_W-1:0] r0_now;
    reg [VEC_W-1:0] r1_now;
    reg [VEC_W-1:0] r0_then;
    reg [VEC_W-1:0] r1_then;
    reg [1:0] x_src;
    reg [1:0] y_src;
    reg [VEC_W-1:0] x_vec;
    reg [VEC_W-1:0] y_vec;
    reg [VEC_W-1:0] z_vec;
    begin
      r0_now  = set ? VEC_R0_ODD : VEC_R0_EVEN;
      r1_now  = set ? VEC_R1_ODD : VEC_R1_EVEN;
      r0_then = set ? VEC_R0_EVEN : VEC_R0_ODD;
      r1_then = set ? VEC_R1_EVEN : VEC_R1_ODD;
      x_src   = SRC_WRAM;
      y_src   = SRC_WRAM;
      case (step)
        STEP_MAP: begin
          y_src = SRC_BANK;
          x_vec = VEC_INPUT;
          y_vec = VEC_INPUT;
          z_vec = r0_now;
        end
        STEP_SQUARE: begin
          x_vec = r0_now;
          y_vec = r0_now;
          z_vec = r1_now;
        end
        STEP_LADDER: begin
          if (!index) begin
            x_vec = r0_now;
            y_vec = r1_now;
            z_vec = bit_value ? r0_then : r1_then;
          end else begin
            x_vec = bit_value ? r1_now : r0_now;
            y_vec = x_vec;
            z_vec = bit_value ? r1_then : r0_then;
          end
        end
        default: begin
          y_src = SRC_ONE;
          x_vec = r0_now;
          y_vec = r0_now;
          z_vec = VEC_OUTPUT;
        end
      endcase
      product_desc = {PRG_W{1'b0}};
      product_desc[PRG_KIND+:2] = PRG_PRODUCT;
      product_desc[PRG_CLASS+:CLASS_W] = class_value;
      product_desc[PRG_BANK+:BANK_W] = bank_value;
      product_desc[PRG_X_SRC+:2] = x_src;
      product_desc[PRG_Y_SRC+:2] = y_src;
      product_desc[PRG_Y_KIND+:KIND_W] = BK_R2[KIND_W-1:0];
      product_desc[PRG_X+:VEC_W] = x_vec;
      product_desc[PRG_Y+:VEC_W] = y_vec;
      product_desc[PRG_Z+:VEC_W] = z_vec;
    end
  endfunction

  // next state
  always @* begin
    state_next = exp_state;
    step_next = exp_step;
    set_next = exp_set;
    steps_left_next = exp_steps_left;
    bits_next = exp_bits;
    issued_next = exp_issued + {{(ISSUED_W - 1) {1'b0}}, product_handshake};
    outstanding_next = exp_outstanding + {{(OUTSTANDING_W - 1) {1'b0}}, product_handshake} -
        {{(OUTSTANDING_W - 1) {1'b0}}, prod_done};
    finish = 1'b0;
    finish_status = ST_OK;

    case (exp_state)
      S_IDLE: begin
        if (job_take) begin
          if (job_op == OP_RSA_PUBLIC) begin
            state_next = S_CONVERT_REQ;
          end else begin
            finish = 1'b1;
            finish_status = ST_BAD_COMMAND;
          end
        end
      end

      // The request is withdrawn on an abort before it is granted, because
      // no converter has seen it yet.
      S_CONVERT_REQ: begin
        if (exp_abort) begin
          finish = 1'b1;
          finish_status = ST_ABORTED;
        end else if (exp_fc_grant) begin
          state_next = S_CONVERT_WAIT;
        end
      end

      S_CONVERT_WAIT: begin
        if (exp_fc_done) begin
          if (exp_abort) begin
            finish = 1'b1;
            finish_status = ST_ABORTED;
          end else if (exp_fc_bus_error) begin
            finish = 1'b1;
            finish_status = ST_BUS_ERROR;
          end else if (!exp_fc_below) begin
            finish = 1'b1;
            finish_status = ST_INPUT_RANGE;
          end else begin
            state_next = S_PRODUCT;
            step_next = STEP_MAP;
            set_next = 1'b0;
            issued_next = {ISSUED_W{1'b0}};
          end
        end
      end

      // A step ends when its last product is accepted. Only the reverse
      // conversion and an abort wait for the products to be done.
      S_PRODUCT: begin
        if (exp_abort) begin
          if (!product_hold && (outstanding_next == {OUTSTANDING_W{1'b0}})) begin
            finish = 1'b1;
            finish_status = ST_ABORTED;
          end
        end else if (issued_next == step_products(exp_step)) begin
          case (exp_step)
            STEP_MAP: begin
              step_next   = STEP_SQUARE;
              issued_next = {ISSUED_W{1'b0}};
            end
            STEP_SQUARE: begin
              step_next   = (exp_steps_left != 6'd0) ? STEP_LADDER : STEP_EXIT;
              issued_next = {ISSUED_W{1'b0}};
            end
            STEP_LADDER: begin
              set_next = !exp_set;
              steps_left_next = exp_steps_left - 6'd1;
              bits_next = {exp_bits[62:0], 1'b0};
              step_next = (exp_steps_left != 6'd1) ? STEP_LADDER : STEP_EXIT;
              issued_next = {ISSUED_W{1'b0}};
            end
            default: begin
              if (outstanding_next == {OUTSTANDING_W{1'b0}}) state_next = S_REVERSE_REQ;
            end
          endcase
        end
      end

      S_REVERSE_REQ: begin
        if (exp_abort) begin
          finish = 1'b1;
          finish_status = ST_ABORTED;
        end else if (exp_rc_grant) begin
          state_next = S_REVERSE_WAIT;
        end
      end

      S_REVERSE_WAIT: begin
        if (exp_rc_done) begin
          finish = 1'b1;
          if (exp_abort) finish_status = ST_ABORTED;
          else if (exp_rc_bus_error) finish_status = ST_BUS_ERROR;
          else finish_status = ST_OK;
        end
      end

      default: state_next = S_IDLE;
    endcase

    if (finish) state_next = S_IDLE;

    // A held request stays. Otherwise the next product is presented at once,
    // unless it has to wait for the products of an earlier step.
    operands_known = reads_all(step_next, issued_next[0]) ||
        ({{(OUTSTANDING_W + 1 - ISSUED_W) {1'b0}}, issued_next} >= {1'b0, outstanding_next});
    valid_next = product_hold || ((state_next == S_PRODUCT) && !exp_abort &&
        (issued_next != step_products(step_next)) && operands_known);
  end

  // job registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_bank <= {BANK_W{1'b0}};
      exp_src_r <= {ADDR_W{1'b0}};
      exp_dst_r <= {ADDR_W{1'b0}};
      exp_words_r <= {WORDS_W{1'b0}};
      exp_class_r <= {CLASS_W{1'b0}};
      exp_n_addr_r <= {KS_ADDR_W{1'b0}};
    end else if (job_take) begin
      exp_bank <= job_bank;
      exp_src_r <= job_src;
      exp_dst_r <= job_dst;
      exp_words_r <= job_words;
      exp_class_r <= job_class;
      exp_n_addr_r <= KS_BANK_STRIDE * {{(KS_ADDR_W - BANK_W) {1'b0}}, job_bank} + KS_N_OFFSET;
    end
  end

  // sequence state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_state <= S_IDLE;
      exp_step <= STEP_MAP;
      exp_set <= 1'b0;
      exp_steps_left <= 6'd0;
      exp_bits <= 64'd0;
      exp_issued <= {ISSUED_W{1'b0}};
      exp_outstanding <= {OUTSTANDING_W{1'b0}};
      exp_abort_seen <= 1'b0;
      job_done <= 1'b0;
      job_status <= ST_OK;
      prod_valid <= 1'b0;
      prod_desc <= {PRG_W{1'b0}};
    end else begin
      exp_state <= state_next;
      exp_step <= step_next;
      exp_set <= set_next;
      exp_issued <= issued_next;
      exp_outstanding <= outstanding_next;
      job_done <= finish;
      if (finish) job_status <= finish_status;

      // The top exponent bit is always 1 and is taken by the first two
      // products, so the ladder starts at bit ebits-2, held at the top.
      if (job_take) begin
        exp_steps_left <= (job_ebits == 7'd0) ? 6'd0 : job_ebits[5:0] - 6'd1;
        exp_bits <= job_e << (7'd65 - job_ebits);
      end else begin
        exp_steps_left <= steps_left_next;
        exp_bits <= bits_next;
      end

      if (job_take) exp_abort_seen <= 1'b0;
      else if (exp_state != S_IDLE && job_abort) exp_abort_seen <= 1'b1;

      prod_valid <= valid_next;
      if (!product_hold) begin
        prod_desc <=
            product_desc(step_next, issued_next[0], set_next, bits_next[63], exp_class_r, exp_bank);
      end
    end
  end

endmodule
