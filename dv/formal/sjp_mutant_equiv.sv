// Equivalence harnesses of the mutants listed as equivalent in dv/mutants.tsv

// Each harness resets the original module and its mutated copy (the module
// name with _mutant, written by scripts/mutants.py) in the first cycle, drives
// both from the same inputs and asserts equal outputs. The asserts on internal
// registers are there so that k-induction closes at depth 2.

module sjp_mutant_equiv_2 (
    clk,
    rst_n,
    check_valid_s12,
    check_slot_s12,
    check_clear_s12,
    check_same_s12,
    check_bus_s12,
    check_deliver_s12,
    check_values_s12
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD = 32;

  input clk;
  input rst_n;
  input check_valid_s12;
  input [1:0] check_slot_s12;
  input check_clear_s12;
  input check_same_s12;
  input [WORD-1:0] check_bus_s12;
  input [LANES-1:0] check_deliver_s12;
  input [LANES*WORD-1:0] check_values_s12;

  wire [SLOTS-1:0] original_fail;
  wire [SLOTS-1:0] mutant_fail;

  sjp_lane_check #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) original (
      .clk(clk),
      .rst_n(rst_n),
      .check_valid_s12(check_valid_s12),
      .check_slot_s12(check_slot_s12),
      .check_clear_s12(check_clear_s12),
      .check_same_s12(check_same_s12),
      .check_bus_s12(check_bus_s12),
      .check_deliver_s12(check_deliver_s12),
      .check_values_s12(check_values_s12),
      .check_fail(original_fail)
  );

  sjp_lane_check_mutant #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) mutant (
      .clk(clk),
      .rst_n(rst_n),
      .check_valid_s12(check_valid_s12),
      .check_slot_s12(check_slot_s12),
      .check_clear_s12(check_clear_s12),
      .check_same_s12(check_same_s12),
      .check_bus_s12(check_bus_s12),
      .check_deliver_s12(check_deliver_s12),
      .check_values_s12(check_values_s12),
      .check_fail(mutant_fail)
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
    assert (original_fail == mutant_fail);
  end

  // The mutant holds the first value and every stored reference inverted,
  // which the equality compare does not see.
  always @(*) begin : check_invariant
    integer slot;
    if (original.check_valid_s13) assert (mutant.check_first_s13 == ~original.check_first_s13);
    assert (mutant.check_reference_valid == original.check_reference_valid);
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (original.check_reference_valid[slot])
        assert (mutant.check_reference[slot] == ~original.check_reference[slot]);
    end
    assert (mutant.check_valid_s13 == original.check_valid_s13);
    assert (mutant.check_slot_s13 == original.check_slot_s13);
    assert (mutant.check_clear_s13 == original.check_clear_s13);
    assert (mutant.check_same_s13 == original.check_same_s13);
    assert (mutant.check_any_s13 == original.check_any_s13);
    assert (mutant.check_all_equal_s13 == original.check_all_equal_s13);
    assert (mutant.check_bus_differs_s13 == original.check_bus_differs_s13);
    assert (mutant.check_above_bus_s13 == original.check_above_bus_s13);
  end
endmodule

// The proof reads only the mutated file, so the job engine's submodules are
// pulled in here.
`include "../../rtl/exp/sjp_exp_products.v"
`include "../../rtl/exp/sjp_exp_bits.v"

module sjp_mutant_equiv_22 (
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
    job_abort,
    prod_ready,
    prod_done,
    prod_fail,
    exp_fc_grant,
    exp_fc_done,
    exp_fc_below,
    exp_fc_bus_error,
    exp_rc_grant,
    exp_rc_done,
    exp_rc_bus_error,
    exp_ks_grant,
    exp_ks_rsp_valid,
    exp_ks_rsp_data
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;
  parameter CONTEXT = 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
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
  input job_abort;
  input prod_ready;
  input prod_done;
  input prod_fail;
  input exp_fc_grant;
  input exp_fc_done;
  input exp_fc_below;
  input exp_fc_bus_error;
  input exp_rc_grant;
  input exp_rc_done;
  input exp_rc_bus_error;
  input exp_ks_grant;
  input exp_ks_rsp_valid;
  input [63:0] exp_ks_rsp_data;

  // every output of one copy, in port order
  localparam AT_READY = 0;
  localparam AT_DONE = AT_READY + 1;
  localparam AT_STATUS = AT_DONE + 1;
  localparam AT_RC_STOP = AT_STATUS + 3;
  localparam AT_PROD_VALID = AT_RC_STOP + 1;
  localparam AT_PROD_DESC = AT_PROD_VALID + 1;
  localparam AT_FC_REQUEST = AT_PROD_DESC + PRG_W;
  localparam AT_FC_SRC = AT_FC_REQUEST + 1;
  localparam AT_FC_SRC_KS = AT_FC_SRC + ADDR_W;
  localparam AT_FC_WORDS = AT_FC_SRC_KS + 1;
  localparam AT_FC_CLASS = AT_FC_WORDS + WORDS_W;
  localparam AT_FC_VEC = AT_FC_CLASS + CLASS_W;
  localparam AT_FC_CMP = AT_FC_VEC + VEC_W;
  localparam AT_FC_CLEAR = AT_FC_CMP + 1;
  localparam AT_N_ADDR = AT_FC_CLEAR + 1;
  localparam AT_RC_REQUEST = AT_N_ADDR + KS_ADDR_W;
  localparam AT_RC_VEC = AT_RC_REQUEST + 1;
  localparam AT_RC_CLASS = AT_RC_VEC + VEC_W;
  localparam AT_RC_WORDS = AT_RC_CLASS + CLASS_W;
  localparam AT_RC_N_ADDR = AT_RC_WORDS + WORDS_W;
  localparam AT_RC_DST = AT_RC_N_ADDR + KS_ADDR_W;
  localparam AT_RC_SINK_KS = AT_RC_DST + ADDR_W;
  localparam AT_RC_EXACT = AT_RC_SINK_KS + 1;
  localparam AT_KS_REQUEST = AT_RC_EXACT + 1;
  localparam AT_KS_ADDR = AT_KS_REQUEST + 1;
  localparam OUT_W = AT_KS_ADDR + KS_ADDR_W;

  wire [OUT_W-1:0] original_out;
  wire [OUT_W-1:0] mutant_out;

  sjp_exp_job #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .CONTEXT(CONTEXT)
  ) original (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_op(job_op),
      .job_bank(job_bank),
      .job_private(job_private),
      .job_src(job_src),
      .job_dst(job_dst),
      .job_words(job_words),
      .job_class(job_class),
      .job_ebits(job_ebits),
      .job_e(job_e),
      .job_ready(original_out[AT_READY]),
      .job_done(original_out[AT_DONE]),
      .job_status(original_out[AT_STATUS+:3]),
      .job_abort(job_abort),
      .exp_rc_stop(original_out[AT_RC_STOP]),
      .prod_valid(original_out[AT_PROD_VALID]),
      .prod_desc(original_out[AT_PROD_DESC+:PRG_W]),
      .prod_ready(prod_ready),
      .prod_done(prod_done),
      .prod_fail(prod_fail),
      .exp_fc_request(original_out[AT_FC_REQUEST]),
      .exp_fc_grant(exp_fc_grant),
      .exp_fc_done(exp_fc_done),
      .exp_fc_below(exp_fc_below),
      .exp_fc_bus_error(exp_fc_bus_error),
      .exp_fc_src(original_out[AT_FC_SRC+:ADDR_W]),
      .exp_fc_src_ks(original_out[AT_FC_SRC_KS]),
      .exp_fc_words(original_out[AT_FC_WORDS+:WORDS_W]),
      .exp_fc_class(original_out[AT_FC_CLASS+:CLASS_W]),
      .exp_fc_vec(original_out[AT_FC_VEC+:VEC_W]),
      .exp_fc_cmp(original_out[AT_FC_CMP]),
      .exp_fc_clear(original_out[AT_FC_CLEAR]),
      .exp_n_addr(original_out[AT_N_ADDR+:KS_ADDR_W]),
      .exp_rc_request(original_out[AT_RC_REQUEST]),
      .exp_rc_grant(exp_rc_grant),
      .exp_rc_done(exp_rc_done),
      .exp_rc_bus_error(exp_rc_bus_error),
      .exp_rc_vec(original_out[AT_RC_VEC+:VEC_W]),
      .exp_rc_class(original_out[AT_RC_CLASS+:CLASS_W]),
      .exp_rc_words(original_out[AT_RC_WORDS+:WORDS_W]),
      .exp_rc_n_addr(original_out[AT_RC_N_ADDR+:KS_ADDR_W]),
      .exp_rc_dst(original_out[AT_RC_DST+:ADDR_W]),
      .exp_rc_sink_ks(original_out[AT_RC_SINK_KS]),
      .exp_rc_exact(original_out[AT_RC_EXACT]),
      .exp_ks_request(original_out[AT_KS_REQUEST]),
      .exp_ks_addr(original_out[AT_KS_ADDR+:KS_ADDR_W]),
      .exp_ks_grant(exp_ks_grant),
      .exp_ks_rsp_valid(exp_ks_rsp_valid),
      .exp_ks_rsp_data(exp_ks_rsp_data)
  );

  sjp_exp_job_mutant #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .CONTEXT(CONTEXT)
  ) mutant (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_op(job_op),
      .job_bank(job_bank),
      .job_private(job_private),
      .job_src(job_src),
      .job_dst(job_dst),
      .job_words(job_words),
      .job_class(job_class),
      .job_ebits(job_ebits),
      .job_e(job_e),
      .job_ready(mutant_out[AT_READY]),
      .job_done(mutant_out[AT_DONE]),
      .job_status(mutant_out[AT_STATUS+:3]),
      .job_abort(job_abort),
      .exp_rc_stop(mutant_out[AT_RC_STOP]),
      .prod_valid(mutant_out[AT_PROD_VALID]),
      .prod_desc(mutant_out[AT_PROD_DESC+:PRG_W]),
      .prod_ready(prod_ready),
      .prod_done(prod_done),
      .prod_fail(prod_fail),
      .exp_fc_request(mutant_out[AT_FC_REQUEST]),
      .exp_fc_grant(exp_fc_grant),
      .exp_fc_done(exp_fc_done),
      .exp_fc_below(exp_fc_below),
      .exp_fc_bus_error(exp_fc_bus_error),
      .exp_fc_src(mutant_out[AT_FC_SRC+:ADDR_W]),
      .exp_fc_src_ks(mutant_out[AT_FC_SRC_KS]),
      .exp_fc_words(mutant_out[AT_FC_WORDS+:WORDS_W]),
      .exp_fc_class(mutant_out[AT_FC_CLASS+:CLASS_W]),
      .exp_fc_vec(mutant_out[AT_FC_VEC+:VEC_W]),
      .exp_fc_cmp(mutant_out[AT_FC_CMP]),
      .exp_fc_clear(mutant_out[AT_FC_CLEAR]),
      .exp_n_addr(mutant_out[AT_N_ADDR+:KS_ADDR_W]),
      .exp_rc_request(mutant_out[AT_RC_REQUEST]),
      .exp_rc_grant(exp_rc_grant),
      .exp_rc_done(exp_rc_done),
      .exp_rc_bus_error(exp_rc_bus_error),
      .exp_rc_vec(mutant_out[AT_RC_VEC+:VEC_W]),
      .exp_rc_class(mutant_out[AT_RC_CLASS+:CLASS_W]),
      .exp_rc_words(mutant_out[AT_RC_WORDS+:WORDS_W]),
      .exp_rc_n_addr(mutant_out[AT_RC_N_ADDR+:KS_ADDR_W]),
      .exp_rc_dst(mutant_out[AT_RC_DST+:ADDR_W]),
      .exp_rc_sink_ks(mutant_out[AT_RC_SINK_KS]),
      .exp_rc_exact(mutant_out[AT_RC_EXACT]),
      .exp_ks_request(mutant_out[AT_KS_REQUEST]),
      .exp_ks_addr(mutant_out[AT_KS_ADDR+:KS_ADDR_W]),
      .exp_ks_grant(exp_ks_grant),
      .exp_ks_rsp_valid(exp_ks_rsp_valid),
      .exp_ks_rsp_data(exp_ks_rsp_data)
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
    assert (original_out == mutant_out);
  end

  // The state register holds only named states, so the default arm is never
  // taken and both copies keep equal registers.
  always @(*) begin
    assert (original.exp_state <= original.S_REVERSE_WAIT);

    // job control
    assert (mutant.exp_state == original.exp_state);
    assert (mutant.exp_abort_seen == original.exp_abort_seen);
    assert (mutant.exp_private == original.exp_private);
    assert (mutant.exp_conv == original.exp_conv);
    assert (mutant.exp_rev == original.exp_rev);
    assert (mutant.exp_scratch == original.exp_scratch);
    assert (mutant.exp_error == original.exp_error);
    assert (mutant.exp_bank == original.exp_bank);
    assert (mutant.exp_src_r == original.exp_src_r);
    assert (mutant.exp_dst_r == original.exp_dst_r);
    assert (mutant.exp_words_r == original.exp_words_r);
    assert (mutant.exp_class_r == original.exp_class_r);
    assert (mutant.exp_prime_class == original.exp_prime_class);
    assert (mutant.exp_n_addr_r == original.exp_n_addr_r);
    assert (mutant.exp_ks_base == original.exp_ks_base);
    assert (mutant.job_done == original.job_done);
    assert (mutant.job_status == original.job_status);

    // products
    assert (mutant.u_products.prd_active == original.u_products.prd_active);
    assert (mutant.u_products.prd_verify == original.u_products.prd_verify);
    assert (mutant.u_products.prd_step == original.u_products.prd_step);
    assert (mutant.u_products.prd_set == original.u_products.prd_set);
    assert (mutant.u_products.prd_steps_left == original.u_products.prd_steps_left);
    assert (mutant.u_products.prd_bits == original.u_products.prd_bits);
    assert (mutant.u_products.prd_issued == original.u_products.prd_issued);
    assert (mutant.u_products.prd_outstanding == original.u_products.prd_outstanding);
    assert (mutant.u_products.prd_failed == original.u_products.prd_failed);
    assert (mutant.u_products.crt_steps_left == original.u_products.crt_steps_left);
    assert (mutant.u_products.crt_p_loc0 == original.u_products.crt_p_loc0);
    assert (mutant.u_products.crt_p_loc1 == original.u_products.crt_p_loc1);
    assert (mutant.u_products.crt_q_loc0 == original.u_products.crt_q_loc0);
    assert (mutant.u_products.crt_q_loc1 == original.u_products.crt_q_loc1);
    assert (mutant.u_products.prod_valid == original.u_products.prod_valid);
    assert (mutant.u_products.prod_desc == original.u_products.prod_desc);

    // exponent bits of the CRT ladders
    assert (mutant.u_products.u_bits.bits_p_word == original.u_products.u_bits.bits_p_word);
    assert (mutant.u_products.u_bits.bits_q_word == original.u_products.u_bits.bits_q_word);
    assert (mutant.u_products.u_bits.bits_left == original.u_products.u_bits.bits_left);
    assert (mutant.u_products.u_bits.fetch_index == original.u_products.u_bits.fetch_index);
    assert (mutant.u_products.u_bits.fetch_count == original.u_products.u_bits.fetch_count);
    assert (mutant.u_products.u_bits.need_p == original.u_products.u_bits.need_p);
    assert (mutant.u_products.u_bits.need_q == original.u_products.u_bits.need_q);
    assert (mutant.u_products.u_bits.pending == original.u_products.u_bits.pending);
    assert (mutant.u_products.u_bits.response_q == original.u_products.u_bits.response_q);
  end
endmodule
