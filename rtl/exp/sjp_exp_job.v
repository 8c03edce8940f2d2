// One context's job engine. RSA_PUBLIC converts the input, runs a Montgomery
// ladder whose product sequence depends only on the exponent length, and
// reverse-converts the result. RSA_PRIVATE runs the two half-size ladders of
// the CRT interleaved step by step, recombines through the context's key store
// scratch area with Garner's formula, and writes the result only after the
// verify ladder over e gives back the input. An abort is taken at the next
// product boundary, except in the scratch stage, which always runs to its end
// so that the scratch words are cleared. A private job then has key setup
// wipe its vectors and scratch words, and only then reports.
module sjp_exp_job (
    clk,
    rst_n,
    job_valid,
    job_op,
    job_bank,
    job_private,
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
    exp_rc_stop,
    prod_valid,
    prod_desc,
    prod_ready,
    prod_done,
    prod_fail,
    exp_fc_request,
    exp_fc_grant,
    exp_fc_done,
    exp_fc_below,
    exp_fc_bus_error,
    exp_fc_src,
    exp_fc_src_ks,
    exp_fc_words,
    exp_fc_class,
    exp_fc_vec,
    exp_fc_cmp,
    exp_fc_clear,
    exp_n_addr,
    exp_rc_request,
    exp_rc_grant,
    exp_rc_done,
    exp_rc_bus_error,
    exp_rc_vec,
    exp_rc_class,
    exp_rc_words,
    exp_rc_n_addr,
    exp_rc_dst,
    exp_rc_sink_ks,
    exp_rc_exact,
    exp_ks_request,
    exp_ks_addr,
    exp_ks_grant,
    exp_ks_rsp_valid,
    exp_ks_rsp_data,
    exp_wipe_request,
    exp_wipe_grant,
    exp_wipe_done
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
  input job_private;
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
  output exp_rc_stop;

  // products to the lane arbiter
  output prod_valid;
  output [PRG_W-1:0] prod_desc;
  input prod_ready;
  input prod_done;
  input prod_fail;

  // forward converter front end
  output exp_fc_request;
  input exp_fc_grant;
  input exp_fc_done;
  input exp_fc_below;
  input exp_fc_bus_error;
  output reg [ADDR_W-1:0] exp_fc_src;
  output exp_fc_src_ks;
  output reg [WORDS_W-1:0] exp_fc_words;
  output [CLASS_W-1:0] exp_fc_class;
  output reg [VEC_W-1:0] exp_fc_vec;
  output exp_fc_cmp;
  output exp_fc_clear;
  output [KS_ADDR_W-1:0] exp_n_addr;

  // reverse converter front end
  output exp_rc_request;
  input exp_rc_grant;
  input exp_rc_done;
  input exp_rc_bus_error;
  output reg [VEC_W-1:0] exp_rc_vec;
  output [CLASS_W-1:0] exp_rc_class;
  output reg [WORDS_W-1:0] exp_rc_words;
  output reg [KS_ADDR_W-1:0] exp_rc_n_addr;
  output reg [ADDR_W-1:0] exp_rc_dst;
  output exp_rc_sink_ks;
  output exp_rc_exact;

  // key store reads of dp and dq
  output exp_ks_request;
  output [KS_ADDR_W-1:0] exp_ks_addr;
  input exp_ks_grant;
  input exp_ks_rsp_valid;
  input [63:0] exp_ks_rsp_data;

  // wipe of the context's vectors by key setup
  output exp_wipe_request;
  input exp_wipe_grant;
  input exp_wipe_done;

  // job states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] S_IDLE = 3'd0;
  localparam [STATE_W-1:0] S_CONVERT_REQ = 3'd1;
  localparam [STATE_W-1:0] S_CONVERT_WAIT = 3'd2;
  localparam [STATE_W-1:0] S_PRODUCT = 3'd3;
  localparam [STATE_W-1:0] S_REVERSE_REQ = 3'd4;
  localparam [STATE_W-1:0] S_REVERSE_WAIT = 3'd5;
  localparam [STATE_W-1:0] S_WIPE_REQ = 3'd6;
  localparam [STATE_W-1:0] S_WIPE_WAIT = 3'd7;

  // forward conversions
  localparam CONV_W = 3;
  localparam [CONV_W-1:0] CONV_INPUT = 3'd0;
  localparam [CONV_W-1:0] CONV_LOW = 3'd1;
  localparam [CONV_W-1:0] CONV_HIGH = 3'd2;
  localparam [CONV_W-1:0] CONV_H = 3'd3;
  localparam [CONV_W-1:0] CONV_A = 3'd4;

  // reverse conversions
  localparam REV_W = 2;
  localparam [REV_W-1:0] REV_RESULT = 2'd0;
  localparam [REV_W-1:0] REV_A = 2'd1;
  localparam [REV_W-1:0] REV_H = 2'd2;

  // converted vectors, as the products module places them
  localparam [VEC_W-1:0] VEC_BASE = CONTEXT * CTX_VECS;
  localparam [VEC_W-1:0] VEC_INPUT = VEC_BASE;
  localparam [VEC_W-1:0] VEC_OUTPUT = VEC_BASE + 5;
  localparam [VEC_W-1:0] VEC_RESULT = VEC_BASE + 6;
  localparam [VEC_W-1:0] VEC_H = VEC_BASE + 7;
  localparam [VEC_W-1:0] VEC_A = VEC_BASE + 8;
  localparam [VEC_W-1:0] VEC_X1 = VEC_BASE + 9;
  localparam [VEC_W-1:0] VEC_X2 = VEC_BASE + 10;

  // key store
  localparam [KS_ADDR_W-1:0] KS_BANK_STRIDE = KS_BANK_WORDS[KS_ADDR_W-1:0];
  localparam [KS_ADDR_W-1:0] KS_N_OFFSET = KS_N[KS_ADDR_W-1:0];
  localparam SCRATCH_H_WORD = KS_SCRATCH_BASE + CONTEXT * KS_SCRATCH_WORDS + KS_SCRATCH_H;
  localparam SCRATCH_A_WORD = KS_SCRATCH_BASE + CONTEXT * KS_SCRATCH_WORDS + KS_SCRATCH_A;
  localparam [ADDR_W-1:0] SCRATCH_H = SCRATCH_H_WORD[ADDR_W-1:0];
  localparam [ADDR_W-1:0] SCRATCH_A = SCRATCH_A_WORD[ADDR_W-1:0];

  // the primes' class rounds S/64 words up to whole rows of LANES
  localparam LANE_BITS = $clog2(LANES);
  localparam LANE_ROUND_WORDS = LANES - 1;
  localparam [WORDS_W-1:0] LANE_ROUND = LANE_ROUND_WORDS[WORDS_W-1:0];

  reg [STATE_W-1:0] exp_state;
  reg exp_abort_seen;
  reg exp_private;
  reg [CONV_W-1:0] exp_conv;
  reg [REV_W-1:0] exp_rev;
  reg exp_scratch;
  reg [2:0] exp_held_status;

  reg [BANK_W-1:0] exp_bank;
  reg [ADDR_W-1:0] exp_src_r;
  reg [ADDR_W-1:0] exp_dst_r;
  reg [WORDS_W-1:0] exp_words_r;
  reg [CLASS_W-1:0] exp_class_r;
  reg [CLASS_W-1:0] exp_prime_class;
  reg [KS_ADDR_W-1:0] exp_n_addr_r;
  reg [KS_ADDR_W-1:0] exp_ks_base;

  // next-state values
  reg [STATE_W-1:0] state_next;
  reg [CONV_W-1:0] conv_next;
  reg [REV_W-1:0] rev_next;
  reg scratch_next;
  reg [2:0] held_status_next;
  reg start_public;
  reg start_crt;
  reg start_verify;
  reg finish;
  reg [2:0] finish_status;

  wire job_take = job_valid && job_ready;
  wire [WORDS_W-1:0] half_words = {1'b0, exp_words_r[WORDS_W-1:1]};
  // the class is small enough for its low bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORDS_W-1:0] prime_rows = (job_words + LANE_ROUND) >> LANE_BITS;
  /* verilator lint_on UNUSEDSIGNAL */
  wire products_finished;
  wire products_fail;
  wire products_fault;
  wire products_drained;
  wire exp_abort;
  wire index_unused;
  wire index_fault;

  assign job_ready = (exp_state == S_IDLE);
  assign exp_abort = exp_abort_seen || (job_abort && (exp_state != S_IDLE));
  assign exp_rc_stop = exp_abort && !exp_scratch;

  // An unused conversion index, which only an upset can give, ends the job
  // before its wipe. The products stay stopped through the wipe too.
  assign index_unused = (exp_conv > CONV_A) || (exp_rev > REV_H);
  assign index_fault = index_unused && (exp_state != S_IDLE) && (exp_state != S_WIPE_REQ) &&
      (exp_state != S_WIPE_WAIT);

  // the scratch stage and the wipe keep their requests through an abort
  assign exp_fc_request = (exp_state == S_CONVERT_REQ) && !exp_rc_stop && !index_fault;
  assign exp_rc_request = (exp_state == S_REVERSE_REQ) && !exp_rc_stop && !index_fault;
  assign exp_wipe_request = (exp_state == S_WIPE_REQ);

  // products
  sjp_exp_products #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .CONTEXT(CONTEXT)
  ) u_products (
      .clk(clk),
      .rst_n(rst_n),
      .prd_load(job_take),
      .prd_e(job_e),
      .prd_ebits(job_ebits),
      .prd_start_public(start_public),
      .prd_start_crt(start_crt),
      .prd_start_verify(start_verify),
      .prd_abort(exp_abort || index_unused),
      .prd_clear(finish),
      .prd_class(exp_class_r),
      .prd_prime_class(exp_prime_class),
      .prd_bank(exp_bank),
      .prd_words(exp_words_r),
      .prd_ks_base(exp_ks_base),
      .prd_finished(products_finished),
      .prd_fail(products_fail),
      .prd_fault(products_fault),
      .prd_drained(products_drained),
      .prod_valid(prod_valid),
      .prod_desc(prod_desc),
      .prod_ready(prod_ready),
      .prod_done(prod_done),
      .prod_fail(prod_fail),
      .ks_req_valid(exp_ks_request),
      .ks_req_addr(exp_ks_addr),
      .ks_req_grant(exp_ks_grant),
      .ks_rsp_valid(exp_ks_rsp_valid),
      .ks_rsp_data(exp_ks_rsp_data)
  );

  // forward conversion request
  wire conv_scratch = (exp_conv == CONV_H) || (exp_conv == CONV_A);
  wire conv_prime = (exp_conv == CONV_LOW) || (exp_conv == CONV_HIGH);

  assign exp_fc_src_ks = conv_scratch;
  assign exp_fc_cmp = (exp_conv == CONV_INPUT);
  assign exp_fc_clear = conv_scratch;
  assign exp_fc_class = conv_prime ? exp_prime_class : exp_class_r;
  assign exp_n_addr = exp_n_addr_r;

  always @(*) begin
    case (exp_conv)
      CONV_LOW: begin
        exp_fc_src   = exp_src_r;
        exp_fc_words = half_words;
        exp_fc_vec   = VEC_X1;
      end
      CONV_HIGH: begin
        exp_fc_src   = exp_src_r + {{(ADDR_W - WORDS_W - 3) {1'b0}}, half_words, 3'b000};
        exp_fc_words = half_words;
        exp_fc_vec   = VEC_X2;
      end
      CONV_H: begin
        exp_fc_src   = SCRATCH_H;
        exp_fc_words = half_words;
        exp_fc_vec   = VEC_H;
      end
      CONV_A: begin
        exp_fc_src   = SCRATCH_A;
        exp_fc_words = half_words + 1'b1;
        exp_fc_vec   = VEC_A;
      end
      default: begin
        exp_fc_src   = exp_src_r;
        exp_fc_words = exp_words_r;
        exp_fc_vec   = VEC_INPUT;
      end
    endcase
  end

  // reverse conversion request: a_q exactly and h modulo p into the
  // scratch area, or the result into memory
  assign exp_rc_sink_ks = (exp_rev != REV_RESULT);
  assign exp_rc_exact   = (exp_rev == REV_A);
  assign exp_rc_class   = (exp_rev == REV_RESULT) ? exp_class_r : exp_prime_class;

  always @(*) begin
    case (exp_rev)
      REV_A: begin
        exp_rc_vec = VEC_X1;
        exp_rc_words = half_words + 1'b1;
        exp_rc_n_addr = exp_ks_base + KS_Q[KS_ADDR_W-1:0];
        exp_rc_dst = SCRATCH_A;
      end
      REV_H: begin
        exp_rc_vec = VEC_X2;
        exp_rc_words = half_words;
        exp_rc_n_addr = exp_ks_base + KS_P[KS_ADDR_W-1:0];
        exp_rc_dst = SCRATCH_H;
      end
      default: begin
        exp_rc_vec = exp_private ? VEC_RESULT : VEC_OUTPUT;
        exp_rc_words = exp_words_r;
        exp_rc_n_addr = exp_n_addr_r;
        exp_rc_dst = exp_dst_r;
      end
    endcase
  end

  // next state
  always @* begin
    state_next = exp_state;
    conv_next = exp_conv;
    rev_next = exp_rev;
    scratch_next = exp_scratch;
    held_status_next = exp_held_status;
    start_public = 1'b0;
    start_crt = 1'b0;
    start_verify = 1'b0;
    finish = 1'b0;
    finish_status = ST_OK;

    case (exp_state)
      S_IDLE: begin
        if (job_take) begin
          conv_next = CONV_INPUT;
          rev_next = REV_RESULT;
          scratch_next = 1'b0;
          if (job_op == OP_RSA_PRIVATE && !job_private) begin
            finish = 1'b1;
            finish_status = ST_NO_KEY;
          end else begin
            state_next = S_CONVERT_REQ;
          end
        end
      end

      // A request is withdrawn on an abort before it is granted, because no
      // converter has seen it yet.
      S_CONVERT_REQ: begin
        if (exp_rc_stop) begin
          finish = 1'b1;
          finish_status = ST_ABORTED;
        end else if (exp_fc_grant) begin
          state_next = S_CONVERT_WAIT;
        end
      end

      S_CONVERT_WAIT: begin
        if (exp_fc_done) begin
          if (exp_conv == CONV_H) begin
            conv_next  = CONV_A;
            state_next = S_CONVERT_REQ;
          end else if (exp_conv == CONV_A) begin
            scratch_next = 1'b0;
            if (exp_abort) begin
              finish = 1'b1;
              finish_status = ST_ABORTED;
            end else begin
              state_next   = S_PRODUCT;
              start_verify = 1'b1;
            end
          end else if (exp_abort) begin
            finish = 1'b1;
            finish_status = ST_ABORTED;
          end else if (exp_fc_bus_error) begin
            finish = 1'b1;
            finish_status = ST_BUS_ERROR;
          end else if (exp_conv == CONV_INPUT && !exp_fc_below) begin
            finish = 1'b1;
            finish_status = ST_INPUT_RANGE;
          end else if (!exp_private) begin
            state_next   = S_PRODUCT;
            start_public = 1'b1;
          end else if (exp_conv != CONV_HIGH) begin
            conv_next  = exp_conv + 1'b1;
            state_next = S_CONVERT_REQ;
          end else begin
            state_next = S_PRODUCT;
            start_crt  = 1'b1;
          end
        end
      end

      // Once the CRT block is done the scratch stage starts, and from then
      // on an abort waits for its four conversions. A failed product stops
      // the block like an abort, and the job writes nothing and reports
      // BUS_ERROR, as for a fault in its result conversion.
      S_PRODUCT: begin
        if (exp_abort) begin
          if (products_drained) begin
            finish = 1'b1;
            finish_status = ST_ABORTED;
          end
        end else if (products_fault) begin
          if (products_drained) begin
            finish = 1'b1;
            finish_status = ST_BUS_ERROR;
          end
        end else if (products_finished) begin
          if (exp_conv == CONV_HIGH) begin
            state_next = S_REVERSE_REQ;
            rev_next = REV_A;
            scratch_next = 1'b1;
          end else if (exp_private && products_fail) begin
            finish = 1'b1;
            finish_status = ST_VERIFY_FAIL;
          end else begin
            state_next = S_REVERSE_REQ;
            rev_next   = REV_RESULT;
          end
        end
      end

      S_REVERSE_REQ: begin
        if (exp_rc_stop) begin
          finish = 1'b1;
          finish_status = ST_ABORTED;
        end else if (exp_rc_grant) begin
          state_next = S_REVERSE_WAIT;
        end
      end

      // A scratch conversion has no bus, so its error bit means a fault of
      // the converter, and the job ends without using the partial value.
      S_REVERSE_WAIT: begin
        if (exp_rc_done) begin
          if (exp_rc_sink_ks && exp_rc_bus_error && !exp_abort) begin
            finish = 1'b1;
            finish_status = ST_BUS_ERROR;
          end else if (exp_rev == REV_A) begin
            rev_next   = REV_H;
            state_next = S_REVERSE_REQ;
          end else if (exp_rev == REV_H) begin
            conv_next  = CONV_H;
            state_next = S_CONVERT_REQ;
          end else begin
            finish = 1'b1;
            if (exp_abort) finish_status = ST_ABORTED;
            else if (exp_rc_bus_error) finish_status = ST_BUS_ERROR;
            else finish_status = ST_OK;
          end
        end
      end

      S_WIPE_REQ: if (exp_wipe_grant) state_next = S_WIPE_WAIT;

      // The status is final once the wipe starts, so a later abort keeps it.
      S_WIPE_WAIT: begin
        if (exp_wipe_done) begin
          finish = 1'b1;
          finish_status = exp_held_status;
        end
      end

      default: state_next = S_IDLE;
    endcase

    // After an unused index the job ends with BUS_ERROR once the conversion
    // or the products it started have stopped.
    if (index_fault) begin
      state_next = exp_state;
      conv_next = exp_conv;
      rev_next = exp_rev;
      scratch_next = exp_scratch;
      start_public = 1'b0;
      start_crt = 1'b0;
      start_verify = 1'b0;
      finish_status = ST_BUS_ERROR;
      case (exp_state)
        S_CONVERT_WAIT: finish = exp_fc_done;
        S_PRODUCT: finish = products_drained;
        S_REVERSE_WAIT: finish = exp_rc_done;
        default: finish = 1'b1;
      endcase
    end

    // Every private job that got past its issue ends through the wipe.
    if (finish && exp_private && (exp_state != S_IDLE) && (exp_state != S_WIPE_WAIT)) begin
      finish = 1'b0;
      state_next = S_WIPE_REQ;
      held_status_next = finish_status;
    end

    if (finish) state_next = S_IDLE;
  end

  // job registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_bank <= {BANK_W{1'b0}};
      exp_private <= 1'b0;
      exp_src_r <= {ADDR_W{1'b0}};
      exp_dst_r <= {ADDR_W{1'b0}};
      exp_words_r <= {WORDS_W{1'b0}};
      exp_class_r <= {CLASS_W{1'b0}};
      exp_prime_class <= {CLASS_W{1'b0}};
      exp_n_addr_r <= {KS_ADDR_W{1'b0}};
      exp_ks_base <= {KS_ADDR_W{1'b0}};
    end else if (job_take) begin
      exp_bank <= job_bank;
      exp_private <= (job_op == OP_RSA_PRIVATE);
      exp_src_r <= job_src;
      exp_dst_r <= job_dst;
      exp_words_r <= job_words;
      exp_class_r <= job_class;
      exp_prime_class <= prime_rows[CLASS_W-1:0];
      exp_n_addr_r <= KS_BANK_STRIDE * {{(KS_ADDR_W - BANK_W) {1'b0}}, job_bank} + KS_N_OFFSET;
      exp_ks_base <= KS_BANK_STRIDE * {{(KS_ADDR_W - BANK_W) {1'b0}}, job_bank};
    end
  end

  // sequence state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_state <= S_IDLE;
      exp_abort_seen <= 1'b0;
      exp_conv <= CONV_INPUT;
      exp_rev <= REV_RESULT;
      exp_scratch <= 1'b0;
      exp_held_status <= ST_OK;
      job_done <= 1'b0;
      job_status <= ST_OK;
    end else begin
      exp_state <= state_next;
      exp_conv <= conv_next;
      exp_rev <= rev_next;
      exp_scratch <= scratch_next;
      exp_held_status <= held_status_next;
      job_done <= finish;
      if (finish) job_status <= finish_status;

      if (job_take) exp_abort_seen <= 1'b0;
      else if (exp_state != S_IDLE && job_abort) exp_abort_seen <= 1'b1;
    end
  end

endmodule
