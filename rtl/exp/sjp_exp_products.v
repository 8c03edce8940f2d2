// Products of one context's job. A block of products starts on a pulse from
// the job control: the public ladder, the two interleaved CRT ladders with
// Garner's step, or the recombination and the verify ladder. Each product is
// offered as soon as the one before is accepted, unless its wait in the
// sequencer would depend on an exponent bit. The block finishes when its last
// product is done.
module sjp_exp_products (
    clk,
    rst_n,
    prd_load,
    prd_e,
    prd_ebits,
    prd_start_public,
    prd_start_crt,
    prd_start_verify,
    prd_abort,
    prd_clear,
    prd_class,
    prd_prime_class,
    prd_bank,
    prd_words,
    prd_ks_base,
    prd_finished,
    prd_fail,
    prd_fault,
    prd_drained,
    prod_valid,
    prod_desc,
    prod_ready,
    prod_done,
    prod_fail,
    ks_req_valid,
    ks_req_addr,
    ks_req_grant,
    ks_rsp_valid,
    ks_rsp_data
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

  // job control
  input prd_load;
  input [63:0] prd_e;
  input [6:0] prd_ebits;
  input prd_start_public;
  input prd_start_crt;
  input prd_start_verify;
  input prd_abort;
  input prd_clear;
  input [CLASS_W-1:0] prd_class;
  input [CLASS_W-1:0] prd_prime_class;
  input [BANK_W-1:0] prd_bank;
  input [WORDS_W-1:0] prd_words;
  input [KS_ADDR_W-1:0] prd_ks_base;
  output reg prd_finished;
  output prd_fail;
  output prd_fault;
  output prd_drained;

  // products to the lane arbiter
  output reg prod_valid;
  output reg [PRG_W-1:0] prod_desc;
  input prod_ready;
  input prod_done;
  input prod_fail;

  // key store reads of dp and dq
  output ks_req_valid;
  output [KS_ADDR_W-1:0] ks_req_addr;
  input ks_req_grant;
  input ks_rsp_valid;
  input [63:0] ks_rsp_data;

  // product steps, the first four shared by the public and the verify ladder
  localparam STEP_W = 4;
  localparam [STEP_W-1:0] STEP_MAP = 4'd0;
  localparam [STEP_W-1:0] STEP_SQUARE = 4'd1;
  localparam [STEP_W-1:0] STEP_LADDER = 4'd2;
  localparam [STEP_W-1:0] STEP_EXIT = 4'd3;
  localparam [STEP_W-1:0] STEP_CRT_INIT = 4'd4;
  localparam [STEP_W-1:0] STEP_CRT_LADDER = 4'd5;
  localparam [STEP_W-1:0] STEP_GARNER = 4'd6;
  localparam [STEP_W-1:0] STEP_RECOMBINE = 4'd7;
  localparam [STEP_W-1:0] STEP_VERIFY = 4'd8;

  // products accepted in the current step, and products not yet done
  localparam ISSUED_W = 3;
  localparam OUTSTANDING_W = $clog2(JOB_SLOTS + 1);
  localparam COUNT_W = (ISSUED_W > OUTSTANDING_W) ? ISSUED_W : OUTSTANDING_W;

  // Vectors of this context. The CRT ladders keep three vectors per prime,
  // in the slots that the verify ladder uses later.
  localparam [VEC_W-1:0] VEC_BASE = CONTEXT * CTX_VECS;
  localparam [VEC_W-1:0] VEC_INPUT = VEC_BASE;
  localparam [VEC_W-1:0] VEC_R0_EVEN = VEC_BASE + 1;
  localparam [VEC_W-1:0] VEC_R1_EVEN = VEC_BASE + 2;
  localparam [VEC_W-1:0] VEC_R0_ODD = VEC_BASE + 3;
  localparam [VEC_W-1:0] VEC_R1_ODD = VEC_BASE + 4;
  localparam [VEC_W-1:0] VEC_OUTPUT = VEC_BASE + 5;
  localparam [VEC_W-1:0] VEC_RESULT = VEC_BASE + 6;
  localparam [VEC_W-1:0] VEC_H = VEC_BASE + 7;
  localparam [VEC_W-1:0] VEC_A = VEC_BASE + 8;
  localparam [VEC_W-1:0] VEC_X1 = VEC_BASE + 9;
  localparam [VEC_W-1:0] VEC_X2 = VEC_BASE + 10;
  localparam [VEC_W-1:0] VEC_M_BAR = VEC_X1;
  localparam [VEC_W-1:0] VEC_P_POOL = VEC_BASE + 1;
  localparam [VEC_W-1:0] VEC_Q_POOL = VEC_BASE + 4;

  reg prd_active;
  reg prd_verify;
  reg [STEP_W-1:0] prd_step;
  reg prd_set;
  reg [5:0] prd_steps_left;
  reg [63:0] prd_bits;
  reg [ISSUED_W-1:0] prd_issued;
  reg [OUTSTANDING_W-1:0] prd_outstanding;
  reg prd_failed;
  reg prd_faulted;
  reg [11:0] crt_steps_left;
  reg [1:0] crt_p_loc0;
  reg [1:0] crt_p_loc1;
  reg [1:0] crt_q_loc0;
  reg [1:0] crt_q_loc1;

  // next-state values
  reg active_next;
  reg verify_next;
  reg [STEP_W-1:0] step_next;
  reg set_next;
  reg [5:0] steps_left_next;
  reg [63:0] bits_next;
  reg [ISSUED_W-1:0] issued_next;
  reg [OUTSTANDING_W-1:0] outstanding_next;
  reg failed_next;
  reg faulted_next;
  reg stop;
  reg [11:0] crt_steps_next;
  reg [1:0] crt_p_loc0_next;
  reg [1:0] crt_p_loc1_next;
  reg [1:0] crt_q_loc0_next;
  reg [1:0] crt_q_loc1_next;
  reg crt_shift;
  reg operands_known;
  reg bits_known;
  reg valid_next;

  wire product_handshake = prod_valid && prod_ready;
  wire product_hold = prod_valid && !prod_ready;

  // The VERIFY product reads the exit product's result, so its done is the
  // last of the block, and only that done carries the verdict. A failed
  // done of any other product, or a step outside the named ones, is a fault.
  wire verdict_done = (prd_step == STEP_VERIFY) && (prd_issued != {ISSUED_W{1'b0}}) &&
      (prd_outstanding == {{(OUTSTANDING_W - 1) {1'b0}}, 1'b1});
  wire step_unused = prd_active && (prd_step > STEP_VERIFY);

  // exponent bits of the CRT ladders
  wire crt_p_bit;
  wire crt_q_bit;
  wire crt_p_bit_next;
  wire crt_q_bit_next;
  wire crt_bits_valid;
  wire crt_bits_busy;

  sjp_exp_bits #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_bits (
      .clk(clk),
      .rst_n(rst_n),
      .bits_start(prd_start_crt),
      .bits_words({1'b0, prd_words[WORDS_W-1:1]}),
      .bits_dp_addr(prd_ks_base + KS_DP[KS_ADDR_W-1:0]),
      .bits_dq_addr(prd_ks_base + KS_DQ[KS_ADDR_W-1:0]),
      .bits_shift(crt_shift),
      .bits_clear(prd_clear),
      .bits_p(crt_p_bit),
      .bits_q(crt_q_bit),
      .bits_p_next(crt_p_bit_next),
      .bits_q_next(crt_q_bit_next),
      .bits_valid_next(crt_bits_valid),
      .bits_busy(crt_bits_busy),
      .ks_req_valid(ks_req_valid),
      .ks_req_addr(ks_req_addr),
      .ks_req_grant(ks_req_grant),
      .ks_rsp_valid(ks_rsp_valid),
      .ks_rsp_data(ks_rsp_data)
  );

  function [ISSUED_W-1:0] step_products;
    input [STEP_W-1:0] step;
    begin
      case (step)
        STEP_LADDER, STEP_GARNER, STEP_RECOMBINE: step_products = 3'd2;
        STEP_CRT_INIT, STEP_CRT_LADDER: step_products = 3'd4;
        default: step_products = 3'd1;
      endcase
    end
  endfunction

  // A product that reads every result of the step before may wait for them
  // in a sequencer slot. One that reads a result chosen by an exponent bit is
  // offered only once no product of an earlier step is left, so that what it
  // waits for does not depend on the bit. The CRT ladders need no such wait,
  // because of the way they place their vectors (see crt_ladder_desc).
  function reads_all;
    input [STEP_W-1:0] step;
    input first;
    begin
      case (step)
        STEP_LADDER: reads_all = first;
        STEP_EXIT: reads_all = 1'b0;
        STEP_GARNER: reads_all = !first;
        default: reads_all = 1'b1;
      endcase
    end
  endfunction

  function [PRG_W-1:0] make_desc;
    input [1:0] kind;
    input [1:0] modulus;
    input [CLASS_W-1:0] class_value;
    input [1:0] x_src;
    input [VEC_W-1:0] x_vec;
    input [1:0] y_src;
    input [3:0] y_kind;
    input [VEC_W-1:0] y_vec;
    input [VEC_W-1:0] z_vec;
    input [3:0] y2_kind;
    input [VEC_W-1:0] x2_vec;
    begin
      make_desc = {PRG_W{1'b0}};
      make_desc[PRG_KIND+:2] = kind;
      make_desc[PRG_CLASS+:CLASS_W] = class_value;
      make_desc[PRG_BANK+:BANK_W] = prd_bank;
      make_desc[PRG_MOD+:2] = modulus;
      make_desc[PRG_X_SRC+:2] = x_src;
      make_desc[PRG_Y_SRC+:2] = y_src;
      make_desc[PRG_Y_KIND+:KIND_W] = y_kind;
      make_desc[PRG_X+:VEC_W] = x_vec;
      make_desc[PRG_Y+:VEC_W] = y_vec;
      make_desc[PRG_Z+:VEC_W] = z_vec;
      if (kind == PRG_PRODUCT2) begin
        make_desc[PRG_Y2_SRC+:2] = SRC_BANK;
        make_desc[PRG_Y2_KIND+:KIND_W] = y2_kind;
        make_desc[PRG_X2+:VEC_W] = x2_vec;
        make_desc[PRG_Y2+:VEC_W] = x2_vec;
      end
    end
  endfunction

  // Ladder product of the public exponent. In a ladder step product 0 is
  // R0*R1 and product 1 the square, and the bit only swaps their vector ids.
  // The map reads the input, or for the verify ladder the private result.
  function [PRG_W-1:0] ladder_desc;
    input [STEP_W-1:0] step;
    input square;
    input set;
    input bit_value;
    input [VEC_W-1:0] map_vec;
    reg [VEC_W-1:0] r0_now;
    reg [VEC_W-1:0] r1_now;
    reg [VEC_W-1:0] r0_then;
    reg [VEC_W-1:0] r1_then;
    reg [1:0] y_src;
    reg [VEC_W-1:0] x_vec;
    reg [VEC_W-1:0] y_vec;
    reg [VEC_W-1:0] z_vec;
    begin
      r0_now  = set ? VEC_R0_ODD : VEC_R0_EVEN;
      r1_now  = set ? VEC_R1_ODD : VEC_R1_EVEN;
      r0_then = set ? VEC_R0_EVEN : VEC_R0_ODD;
      r1_then = set ? VEC_R1_EVEN : VEC_R1_ODD;
      y_src   = SRC_WRAM;
      x_vec   = r0_now;
      y_vec   = r0_now;
      case (step)
        STEP_MAP: begin
          y_src = SRC_BANK;
          x_vec = map_vec;
          y_vec = map_vec;
          z_vec = r0_now;
        end
        STEP_SQUARE: z_vec = r1_now;
        STEP_LADDER: begin
          if (!square) begin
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
          z_vec = VEC_OUTPUT;
        end
      endcase
      ladder_desc = make_desc(
          PRG_PRODUCT,
          MOD_N[1:0],
          prd_class,
          SRC_WRAM,
          x_vec,
          y_src,
          BK_R2[3:0],
          y_vec,
          z_vec,
          4'd0,
          x_vec
      );
    end
  endfunction

  // vector at a place of a prime's ladder
  function [VEC_W-1:0] pool_vec;
    input [VEC_W-1:0] pool;
    input [1:0] loc;
    begin
      pool_vec = pool + {{(VEC_W - 2) {1'b0}}, loc};
    end
  endfunction

  // the place of a prime's ladder that holds neither R0 nor R1
  function [1:0] free_loc;
    input [1:0] loc0;
    input [1:0] loc1;
    begin
      free_loc = 2'd3 - loc0 - loc1;
    end
  endfunction

  // where R0 and R1 of a prime's ladder are after a step with this bit
  function [3:0] crt_rotate;
    input [1:0] loc0;
    input [1:0] loc1;
    input bit_value;
    begin
      crt_rotate = bit_value ? {free_loc(loc0, loc1), loc0} : {loc1, free_loc(loc0, loc1)};
    end
  endfunction

  // One product of a CRT ladder step. R0*R1 goes into the free vector, and
  // the square of R_bit overwrites the other R. The square therefore waits
  // in its slot for both products of the step before, for one because it
  // reads its result and for the other because it overwrites it, and for
  // R0*R1 to read that vector. None of these waits depends on the bit, so
  // every product of the ladders is offered as soon as a slot takes it.
  function [PRG_W-1:0] crt_ladder_desc;
    input square;
    input [1:0] modulus;
    input [VEC_W-1:0] pool;
    input [1:0] loc0;
    input [1:0] loc1;
    input bit_value;
    reg [1:0] x_loc;
    reg [1:0] y_loc;
    reg [1:0] z_loc;
    begin
      if (!square) begin
        x_loc = loc0;
        y_loc = loc1;
        z_loc = free_loc(loc0, loc1);
      end else begin
        x_loc = bit_value ? loc1 : loc0;
        y_loc = x_loc;
        z_loc = bit_value ? loc0 : loc1;
      end
      crt_ladder_desc = make_desc(
          PRG_PRODUCT,
          modulus,
          prd_prime_class,
          SRC_WRAM,
          pool_vec(
              pool, x_loc
          ),
          SRC_WRAM,
          4'd0,
          pool_vec(
              pool, y_loc
          ),
          pool_vec(
              pool, z_loc
          ),
          4'd0,
          pool
      );
    end
  endfunction

  // Products of the private operation outside the verify ladder. Unused
  // vector fields repeat a vector of the same product.
  function [PRG_W-1:0] private_desc;
    input [STEP_W-1:0] step;
    input [1:0] index;
    input [1:0] p_loc0;
    input [1:0] p_loc1;
    input [1:0] q_loc0;
    input [1:0] q_loc1;
    input p_bit;
    input q_bit;
    reg [1:0] modulus;
    reg [VEC_W-1:0] pool;
    reg [VEC_W-1:0] r0_q;
    reg [VEC_W-1:0] r0_p;
    begin
      modulus = index[1] ? MOD_Q[1:0] : MOD_P[1:0];
      pool = index[1] ? VEC_Q_POOL : VEC_P_POOL;
      r0_q = pool_vec(VEC_Q_POOL, q_loc0);
      r0_p = pool_vec(VEC_P_POOL, p_loc0);
      case (step)
        // c_lo*R2 + c_hi*X into R1 at the pool's first vector, one into R0
        STEP_CRT_INIT: begin
          if (!index[0]) begin
            private_desc = make_desc(
                PRG_PRODUCT2,
                modulus,
                prd_prime_class,
                SRC_WRAM,
                VEC_X1,
                SRC_BANK,
                BK_R2[3:0],
                VEC_X1,
                pool,
                BK_X[3:0],
                VEC_X2
            );
          end else begin
            private_desc = make_desc(
                PRG_PRODUCT,
                modulus,
                prd_prime_class,
                SRC_ONE,
                pool + 1'b1,
                SRC_BANK,
                BK_R2[3:0],
                pool + 1'b1,
                pool + 1'b1,
                4'd0,
                pool
            );
          end
        end
        STEP_CRT_LADDER: begin
          if (!index[1]) begin
            private_desc = crt_ladder_desc(index[0], modulus, pool, p_loc0, p_loc1, p_bit);
          end else begin
            private_desc = crt_ladder_desc(index[0], modulus, pool, q_loc0, q_loc1, q_bit);
          end
        end
        // a_q leaves Montgomery form, then h = qinv*(a_p - a_q) mod p
        STEP_GARNER: begin
          if (!index[0]) begin
            private_desc = make_desc(
                PRG_PRODUCT,
                MOD_Q[1:0],
                prd_prime_class,
                SRC_WRAM,
                r0_q,
                SRC_ONE,
                4'd0,
                r0_q,
                VEC_X1,
                4'd0,
                r0_q
            );
          end else begin
            private_desc = make_desc(
                PRG_PRODUCT2,
                MOD_P[1:0],
                prd_prime_class,
                SRC_WRAM,
                r0_p,
                SRC_BANK,
                BK_QINV[3:0],
                r0_p,
                VEC_X2,
                BK_QNM[3:0],
                VEC_X1
            );
          end
        end
        // m_bar = (a_q + h*q)*M, then m leaves Montgomery form
        STEP_RECOMBINE: begin
          if (!index[0]) begin
            private_desc = make_desc(
                PRG_PRODUCT2,
                MOD_N[1:0],
                prd_class,
                SRC_WRAM,
                VEC_H,
                SRC_BANK,
                BK_QR2[3:0],
                VEC_H,
                VEC_M_BAR,
                BK_R2[3:0],
                VEC_A
            );
          end else begin
            private_desc = make_desc(
                PRG_PRODUCT,
                MOD_N[1:0],
                prd_class,
                SRC_WRAM,
                VEC_M_BAR,
                SRC_ONE,
                4'd0,
                VEC_M_BAR,
                VEC_RESULT,
                4'd0,
                VEC_M_BAR
            );
          end
        end
        // VERIFY writes no vector, so its result field repeats x
        default: begin
          private_desc = make_desc(
              PRG_VERIFY,
              MOD_N[1:0],
              prd_class,
              SRC_WRAM,
              VEC_OUTPUT,
              SRC_WRAM,
              4'd0,
              VEC_INPUT,
              VEC_OUTPUT,
              4'd0,
              VEC_OUTPUT
          );
        end
      endcase
    end
  endfunction

  // next state
  always @* begin
    active_next = prd_active;
    verify_next = prd_verify;
    step_next = prd_step;
    set_next = prd_set;
    steps_left_next = prd_steps_left;
    bits_next = prd_bits;
    failed_next = prd_failed || (verdict_done && prod_done && prod_fail);
    faulted_next = !prd_load && (prd_faulted || (!verdict_done && prod_done && prod_fail) ||
        step_unused);
    stop = prd_abort || faulted_next;
    crt_steps_next = crt_steps_left;
    crt_p_loc0_next = crt_p_loc0;
    crt_p_loc1_next = crt_p_loc1;
    crt_q_loc0_next = crt_q_loc0;
    crt_q_loc1_next = crt_q_loc1;
    crt_shift = 1'b0;
    issued_next = prd_issued + {{(ISSUED_W - 1) {1'b0}}, product_handshake};
    outstanding_next = prd_outstanding + {{(OUTSTANDING_W - 1) {1'b0}}, product_handshake} -
        {{(OUTSTANDING_W - 1) {1'b0}}, prod_done};
    prd_finished = 1'b0;

    if (prd_start_public || prd_start_verify) begin
      active_next = 1'b1;
      verify_next = prd_start_verify;
      step_next = prd_start_verify ? STEP_RECOMBINE : STEP_MAP;
      set_next = 1'b0;
      issued_next = {ISSUED_W{1'b0}};
      failed_next = 1'b0;
    end else if (prd_start_crt) begin
      active_next = 1'b1;
      verify_next = 1'b0;
      step_next = STEP_CRT_INIT;
      issued_next = {ISSUED_W{1'b0}};
      crt_steps_next = {prd_words, 5'd0};
      crt_p_loc0_next = 2'd1;
      crt_p_loc1_next = 2'd0;
      crt_q_loc0_next = 2'd1;
      crt_q_loc1_next = 2'd0;
    end else if (prd_active && !stop && (issued_next == step_products(prd_step))) begin
      // A step ends when its last product is accepted. Only the end of a
      // block waits for the products to be done.
      case (prd_step)
        STEP_MAP: begin
          step_next   = STEP_SQUARE;
          issued_next = {ISSUED_W{1'b0}};
        end
        STEP_SQUARE: begin
          step_next   = (prd_steps_left != 6'd0) ? STEP_LADDER : STEP_EXIT;
          issued_next = {ISSUED_W{1'b0}};
        end
        STEP_LADDER: begin
          set_next = !prd_set;
          steps_left_next = prd_steps_left - 6'd1;
          bits_next = {prd_bits[62:0], 1'b0};
          step_next = (prd_steps_left != 6'd1) ? STEP_LADDER : STEP_EXIT;
          issued_next = {ISSUED_W{1'b0}};
        end
        STEP_EXIT: begin
          if (prd_verify) begin
            step_next   = STEP_VERIFY;
            issued_next = {ISSUED_W{1'b0}};
          end else if (outstanding_next == {OUTSTANDING_W{1'b0}}) begin
            prd_finished = 1'b1;
          end
        end
        STEP_CRT_INIT: begin
          step_next   = STEP_CRT_LADDER;
          issued_next = {ISSUED_W{1'b0}};
        end
        STEP_CRT_LADDER: begin
          crt_shift = 1'b1;
          crt_steps_next = crt_steps_left - 12'd1;
          {crt_p_loc0_next, crt_p_loc1_next} = crt_rotate(crt_p_loc0, crt_p_loc1, crt_p_bit);
          {crt_q_loc0_next, crt_q_loc1_next} = crt_rotate(crt_q_loc0, crt_q_loc1, crt_q_bit);
          step_next = (crt_steps_left != 12'd1) ? STEP_CRT_LADDER : STEP_GARNER;
          issued_next = {ISSUED_W{1'b0}};
        end
        STEP_RECOMBINE: begin
          step_next   = STEP_MAP;
          issued_next = {ISSUED_W{1'b0}};
        end
        default: begin
          if (outstanding_next == {OUTSTANDING_W{1'b0}}) prd_finished = 1'b1;
        end
      endcase
    end

    if (prd_finished || prd_clear) active_next = 1'b0;

    // A held request stays. Otherwise the next product is presented at once,
    // unless it has to wait for the products of an earlier step or for the
    // next word of dp and dq.
    operands_known = reads_all(step_next, issued_next == {ISSUED_W{1'b0}}) ||
        ({{(COUNT_W - OUTSTANDING_W) {1'b0}}, outstanding_next} <=
         {{(COUNT_W - ISSUED_W) {1'b0}}, issued_next});
    bits_known = (step_next != STEP_CRT_LADDER) || (issued_next != {ISSUED_W{1'b0}}) ||
        crt_bits_valid;
    valid_next = product_hold || (active_next && !stop && (issued_next != step_products(step_next))
                                  && operands_known && bits_known);
  end

  assign prd_fail = failed_next;
  assign prd_fault = faulted_next;
  assign prd_drained = !product_hold && (outstanding_next == {OUTSTANDING_W{1'b0}}) &&
      !crt_bits_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prd_active <= 1'b0;
      prd_verify <= 1'b0;
      prd_step <= STEP_MAP;
      prd_set <= 1'b0;
      prd_steps_left <= 6'd0;
      prd_bits <= 64'd0;
      prd_issued <= {ISSUED_W{1'b0}};
      prd_outstanding <= {OUTSTANDING_W{1'b0}};
      prd_failed <= 1'b0;
      prd_faulted <= 1'b0;
      crt_steps_left <= 12'd0;
      crt_p_loc0 <= 2'd0;
      crt_p_loc1 <= 2'd0;
      crt_q_loc0 <= 2'd0;
      crt_q_loc1 <= 2'd0;
      prod_valid <= 1'b0;
      prod_desc <= {PRG_W{1'b0}};
    end else begin
      prd_active <= active_next;
      prd_verify <= verify_next;
      prd_step <= step_next;
      prd_set <= set_next;
      prd_issued <= issued_next;
      prd_outstanding <= outstanding_next;
      prd_failed <= failed_next;
      prd_faulted <= faulted_next;
      crt_steps_left <= crt_steps_next;
      crt_p_loc0 <= crt_p_loc0_next;
      crt_p_loc1 <= crt_p_loc1_next;
      crt_q_loc0 <= crt_q_loc0_next;
      crt_q_loc1 <= crt_q_loc1_next;

      // The top exponent bit is always 1 and is taken by the first two
      // products, so the ladder starts at bit ebits-2, held at the top.
      if (prd_load) begin
        prd_steps_left <= (prd_ebits == 7'd0) ? 6'd0 : prd_ebits[5:0] - 6'd1;
        prd_bits <= prd_e << (7'd65 - prd_ebits);
      end else begin
        prd_steps_left <= steps_left_next;
        prd_bits <= bits_next;
      end

      prod_valid <= valid_next;
      if (!product_hold) begin
        if (step_next >= STEP_CRT_INIT) begin
          prod_desc <= private_desc(
              step_next,
              issued_next[1:0],
              crt_p_loc0_next,
              crt_p_loc1_next,
              crt_q_loc0_next,
              crt_q_loc1_next,
              crt_p_bit_next,
              crt_q_bit_next
          );
        end else begin
          prod_desc <= ladder_desc(
              step_next,
              issued_next[0],
              set_next,
              bits_next[63],
              verify_next ? VEC_RESULT : VEC_INPUT
          );
        end
      end
    end
  end

endmodule
