// Bank check and private key steps of a load, run once N's constants are
// written. We check N against its inverse and run the round trip of 2 through
// Montgomery form. For a private key we go on to write the constants of p and
// q, check p and q against their inverses and p q against N, run the round
// trips of p and q, form QR2, Xp, Xq and QNM with products on the service
// slot, and end with the check of qinv. The steps come from the table in
// sjp_keysetup_step_table, and a failure or an abort ends the walk at once.
module sjp_keysetup_steps (
    clk,
    rst_n,
    sp_start,
    sp_private,
    sp_stop,
    sp_busy,
    sp_done,
    sp_status,
    sp_bank,
    sp_class,
    sp_half_class,
    sp_cram_bank_base,
    sp_rs_bank_base,
    sp_p_low,
    sp_q_low,
    sp_qinv_low,
    sp_conv_done,
    sp_conv_invalid,
    sp_t_release,
    sp_op_valid,
    sp_op,
    sp_op_ready,
    sp_fence,
    sp_prg_valid,
    sp_prg_desc,
    sp_prg_ready,
    sp_prg_done,
    sp_rs_valid,
    sp_rs_addr,
    sp_rs_data,
    sp_rs_copy,
    sp_rs_src,
    sp_rs_ready,
    sp_check_fail
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STEP_W = 6;

  input clk;
  input rst_n;

  input sp_start;
  input sp_private;
  input sp_stop;
  output sp_busy;
  output reg sp_done;
  output reg [2:0] sp_status;

  input [BANK_W-1:0] sp_bank;
  input [CLASS_W-1:0] sp_class;
  input [CLASS_W-1:0] sp_half_class;
  input [CADDR_W-1:0] sp_cram_bank_base;
  input [RS_W-1:0] sp_rs_bank_base;
  input [31:0] sp_p_low;
  input [31:0] sp_q_low;
  input [31:0] sp_qinv_low;

  input [7:0] sp_conv_done;
  input sp_conv_invalid;
  output reg sp_t_release;

  output sp_op_valid;
  output [LOP_W-1:0] sp_op;
  input sp_op_ready;
  input sp_fence;
  output sp_prg_valid;
  output [PRG_W-1:0] sp_prg_desc;
  input sp_prg_ready;
  input sp_prg_done;
  output sp_rs_valid;
  output [RS_W-1:0] sp_rs_addr;
  output [31:0] sp_rs_data;
  output sp_rs_copy;
  output [RS_W-1:0] sp_rs_src;
  input sp_rs_ready;
  input sp_check_fail;

  localparam [2:0] KIND_CONST = 3'd0;
  localparam [2:0] KIND_ROWS = 3'd1;
  localparam [2:0] KIND_PRODUCT = 3'd2;
  localparam [2:0] KIND_SCALAR = 3'd3;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_STEP = 3'd1;
  localparam [2:0] S_ISSUE = 3'd2;
  localparam [2:0] S_FENCE = 3'd3;
  localparam [2:0] S_TEST = 3'd4;
  localparam [2:0] S_PROGRAM = 3'd5;
  localparam [2:0] S_PROGRAM_WAIT = 3'd6;
  localparam [2:0] S_SCALAR = 3'd7;

  reg [2:0] state;
  reg [STEP_W-1:0] step;
  reg [ROW_W-1:0] row;
  reg base;
  reg term;
  reg second;

  // step table and request words
  wire [2:0] step_kind;
  wire step_private;
  wire step_both_bases;
  wire step_right_base;
  wire step_two_terms;
  wire step_fence;
  wire step_test;
  wire step_wait;
  wire [2:0] step_wait_entry;
  wire step_release;
  wire step_double;
  wire step_copy;
  wire row_last;

  sjp_keysetup_step_table #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) step_table (
      .st_step(step),
      .st_row(row),
      .st_base(base),
      .st_term(term),
      .st_second(second),
      .st_first_op((row == {ROW_W{1'b0}}) && !base),
      .st_bank(sp_bank),
      .st_class(sp_class),
      .st_half_class(sp_half_class),
      .st_cram_bank_base(sp_cram_bank_base),
      .st_rs_bank_base(sp_rs_bank_base),
      .st_p_low(sp_p_low),
      .st_q_low(sp_q_low),
      .st_qinv_low(sp_qinv_low),
      .st_kind(step_kind),
      .st_private(step_private),
      .st_both_bases(step_both_bases),
      .st_right_base(step_right_base),
      .st_two_terms(step_two_terms),
      .st_fence(step_fence),
      .st_test(step_test),
      .st_wait(step_wait),
      .st_wait_entry(step_wait_entry),
      .st_release(step_release),
      .st_double(step_double),
      .st_copy(step_copy),
      .st_row_last(row_last),
      .st_op(sp_op),
      .st_prg_desc(sp_prg_desc),
      .st_rs_addr(sp_rs_addr),
      .st_rs_data(sp_rs_data),
      .st_rs_copy(sp_rs_copy),
      .st_rs_src(sp_rs_src)
  );

  assign sp_busy = (state != S_IDLE);
  assign sp_op_valid = (state == S_ISSUE);
  assign sp_prg_valid = (state == S_PROGRAM);
  assign sp_rs_valid = (state == S_SCALAR);

  wire op_accept = sp_op_valid && sp_op_ready;
  wire prg_accept = sp_prg_valid && sp_prg_ready;
  wire rs_accept = sp_rs_valid && sp_rs_ready;
  wire open = (sp_op_valid && !sp_op_ready) || (sp_prg_valid && !sp_prg_ready) ||
      (sp_rs_valid && !sp_rs_ready);
  wire is_const = (step_kind == KIND_CONST);
  wire term_last = is_const ? term : (term || !step_two_terms);
  wire rows_last = row_last && (base || !step_both_bases);
  wire converted = sp_conv_done[step_wait_entry];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      step <= {STEP_W{1'b0}};
      row <= {ROW_W{1'b0}};
      base <= 1'b0;
      term <= 1'b0;
      second <= 1'b0;
      sp_done <= 1'b0;
      sp_status <= ST_OK;
      sp_t_release <= 1'b0;
    end else begin
      sp_done <= 1'b0;
      if (state == S_IDLE) sp_t_release <= 1'b0;
      if (state != S_IDLE && sp_stop && !open) begin
        state <= S_IDLE;
        sp_done <= 1'b1;
        sp_status <= ST_ABORTED;
      end else begin
        case (state)
          S_IDLE: begin
            if (sp_start) begin
              state <= S_STEP;
              step <= {STEP_W{1'b0}};
              sp_status <= ST_OK;
            end
          end

          // Every step that reads a converted value waits for it here. A
          // failed compare of any conversion makes the key invalid.
          S_STEP: begin
            row <= {ROW_W{1'b0}};
            base <= step_right_base;
            term <= 1'b0;
            second <= 1'b0;
            if (step_private && !sp_private) begin
              state   <= S_IDLE;
              sp_done <= 1'b1;
            end else if (step_wait && !converted) begin
              state <= S_STEP;
            end else if (step_wait && sp_conv_invalid) begin
              state <= S_IDLE;
              sp_done <= 1'b1;
              sp_status <= ST_KEY_INVALID;
            end else begin
              case (step_kind)
                KIND_CONST, KIND_ROWS: state <= S_ISSUE;
                KIND_PRODUCT: state <= S_PROGRAM;
                KIND_SCALAR: state <= S_SCALAR;
                default: begin
                  state   <= S_IDLE;
                  sp_done <= 1'b1;
                end
              endcase
            end
          end

          // Rows of a step, one or two ops each. A constant word waits for
          // its fence before the write.
          S_ISSUE: begin
            if (op_accept) begin
              if (is_const && !term) begin
                state <= S_FENCE;
              end else if (!term_last) begin
                term <= 1'b1;
              end else begin
                term <= 1'b0;
                if (!row_last) begin
                  row <= row + 1'b1;
                end else if (!rows_last) begin
                  row  <= {ROW_W{1'b0}};
                  base <= 1'b1;
                end else if (is_const) begin
                  state <= step_copy ? S_SCALAR : S_STEP;
                  step  <= step_copy ? step : step + 1'b1;
                  if (step_release) sp_t_release <= 1'b1;
                end else begin
                  state <= step_fence ? S_FENCE : S_STEP;
                  step  <= step_fence ? step : step + 1'b1;
                end
              end
            end
          end
          S_FENCE: begin
            if (sp_fence) begin
              if (is_const) begin
                state <= S_ISSUE;
                term  <= 1'b1;
              end else begin
                state <= step_test ? S_TEST : S_STEP;
                step  <= step_test ? step : step + 1'b1;
              end
            end
          end
          S_TEST: begin
            if (sp_check_fail) begin
              state <= S_IDLE;
              sp_done <= 1'b1;
              sp_status <= ST_KEY_INVALID;
            end else begin
              state <= S_STEP;
              step  <= step + 1'b1;
            end
          end

          // one or two products
          S_PROGRAM: if (prg_accept) state <= S_PROGRAM_WAIT;
          S_PROGRAM_WAIT: begin
            if (sp_prg_done) begin
              if (step_double && !second) begin
                state  <= S_PROGRAM;
                second <= 1'b1;
              end else begin
                state <= S_STEP;
                step  <= step + 1'b1;
              end
            end
          end

          S_SCALAR: begin
            if (rs_accept) begin
              state <= S_STEP;
              step  <= step + 1'b1;
            end
          end

          default: state <= S_IDLE;
        endcase
      end
    end
  end

endmodule
