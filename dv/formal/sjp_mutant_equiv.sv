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

module sjp_mutant_equiv_22 (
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
    job_abort,
    prod_ready,
    prod_done,
    exp_fc_grant,
    exp_fc_done,
    exp_fc_below,
    exp_fc_bus_error,
    exp_rc_grant,
    exp_rc_done,
    exp_rc_bus_error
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
  input [ADDR_W-1:0] job_src;
  input [ADDR_W-1:0] job_dst;
  input [WORDS_W-1:0] job_words;
  input [CLASS_W-1:0] job_class;
  input [6:0] job_ebits;
  input [63:0] job_e;
  input job_abort;
  input prod_ready;
  input prod_done;
  input exp_fc_grant;
  input exp_fc_done;
  input exp_fc_below;
  input exp_fc_bus_error;
  input exp_rc_grant;
  input exp_rc_done;
  input exp_rc_bus_error;

  // every output of one copy, in port order
  localparam OUT_W = 3 + 3 + 1 + PRG_W + 2 + 2 * ADDR_W + WORDS_W + CLASS_W + KS_ADDR_W + 2 * VEC_W;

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
      .job_src(job_src),
      .job_dst(job_dst),
      .job_words(job_words),
      .job_class(job_class),
      .job_ebits(job_ebits),
      .job_e(job_e),
      .job_ready(original_out[0]),
      .job_done(original_out[1]),
      .job_status(original_out[2+:3]),
      .job_abort(job_abort),
      .exp_abort(original_out[5]),
      .prod_valid(original_out[6]),
      .prod_desc(original_out[7+:PRG_W]),
      .prod_ready(prod_ready),
      .prod_done(prod_done),
      .exp_fc_request(original_out[7+PRG_W]),
      .exp_fc_grant(exp_fc_grant),
      .exp_fc_done(exp_fc_done),
      .exp_fc_below(exp_fc_below),
      .exp_fc_bus_error(exp_fc_bus_error),
      .exp_rc_request(original_out[8+PRG_W]),
      .exp_rc_grant(exp_rc_grant),
      .exp_rc_done(exp_rc_done),
      .exp_rc_bus_error(exp_rc_bus_error),
      .exp_src(original_out[9+PRG_W+:ADDR_W]),
      .exp_dst(original_out[9+PRG_W+ADDR_W+:ADDR_W]),
      .exp_words(original_out[9+PRG_W+2*ADDR_W+:WORDS_W]),
      .exp_class(original_out[9+PRG_W+2*ADDR_W+WORDS_W+:CLASS_W]),
      .exp_n_addr(original_out[9+PRG_W+2*ADDR_W+WORDS_W+CLASS_W+:KS_ADDR_W]),
      .exp_in_vec(original_out[9+PRG_W+2*ADDR_W+WORDS_W+CLASS_W+KS_ADDR_W+:VEC_W]),
      .exp_out_vec(original_out[9+PRG_W+2*ADDR_W+WORDS_W+CLASS_W+KS_ADDR_W+VEC_W+:VEC_W])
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
      .job_src(job_src),
      .job_dst(job_dst),
      .job_words(job_words),
      .job_class(job_class),
      .job_ebits(job_ebits),
      .job_e(job_e),
      .job_ready(mutant_out[0]),
      .job_done(mutant_out[1]),
      .job_status(mutant_out[2+:3]),
      .job_abort(job_abort),
      .exp_abort(mutant_out[5]),
      .prod_valid(mutant_out[6]),
      .prod_desc(mutant_out[7+:PRG_W]),
      .prod_ready(prod_ready),
      .prod_done(prod_done),
      .exp_fc_request(mutant_out[7+PRG_W]),
      .exp_fc_grant(exp_fc_grant),
      .exp_fc_done(exp_fc_done),
      .exp_fc_below(exp_fc_below),
      .exp_fc_bus_error(exp_fc_bus_error),
      .exp_rc_request(mutant_out[8+PRG_W]),
      .exp_rc_grant(exp_rc_grant),
      .exp_rc_done(exp_rc_done),
      .exp_rc_bus_error(exp_rc_bus_error),
      .exp_src(mutant_out[9+PRG_W+:ADDR_W]),
      .exp_dst(mutant_out[9+PRG_W+ADDR_W+:ADDR_W]),
      .exp_words(mutant_out[9+PRG_W+2*ADDR_W+:WORDS_W]),
      .exp_class(mutant_out[9+PRG_W+2*ADDR_W+WORDS_W+:CLASS_W]),
      .exp_n_addr(mutant_out[9+PRG_W+2*ADDR_W+WORDS_W+CLASS_W+:KS_ADDR_W]),
      .exp_in_vec(mutant_out[9+PRG_W+2*ADDR_W+WORDS_W+CLASS_W+KS_ADDR_W+:VEC_W]),
      .exp_out_vec(mutant_out[9+PRG_W+2*ADDR_W+WORDS_W+CLASS_W+KS_ADDR_W+VEC_W+:VEC_W])
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
    assert (original_out == mutant_out);
  end

  // The default arm is never taken, so both copies keep equal registers.
  always @(*) begin
    assert (original.exp_state <= 3'd5);
    assert (mutant.exp_state == original.exp_state);
    assert (mutant.exp_step == original.exp_step);
    assert (mutant.exp_set == original.exp_set);
    assert (mutant.exp_steps_left == original.exp_steps_left);
    assert (mutant.exp_bits == original.exp_bits);
    assert (mutant.exp_issued == original.exp_issued);
    assert (mutant.exp_outstanding == original.exp_outstanding);
    assert (mutant.exp_abort_seen == original.exp_abort_seen);
    assert (mutant.exp_bank == original.exp_bank);
  end
endmodule
