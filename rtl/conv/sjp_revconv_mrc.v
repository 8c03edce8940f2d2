// Mixed-radix digits of a vector's left residues, in Garner's form. For every
// channel j we keep y_j = x_j - sum v_i*P_ij and Q_j = -P_ij, where P_ij is the
// product of the moduli below i taken mod m_j, so round i updates every j > i
// with y_j += v_i*Q_j and Q_j *= (c_j - c_i). The rounds stream through one
// pipelined multiplier, and each round's first result gives the next digit
// v_j = y_j * |(m_0 ... m_{j-1})^-1| while the rest of the round is still issuing.
module sjp_revconv_mrc #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    clk,
    rst_n,
    mrc_load_valid,
    mrc_load_channel,
    mrc_load_data,
    mrc_start,
    mrc_channels,
    mrc_abort,
    mrc_busy,
    mrc_done,
    mrc_digit_rd_en,
    mrc_digit_rd_addr,
    mrc_digit_rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "sjp_tables.vh"

  localparam CH_W = 8;
  localparam CA_W = $clog2(K_MAX);
  localparam C_W = 12;
  localparam WORD = 32;

  input clk;
  input rst_n;
  input mrc_load_valid;
  input [CH_W-1:0] mrc_load_channel;
  input [WORD-1:0] mrc_load_data;
  input mrc_start;
  input [CH_W-1:0] mrc_channels;
  input mrc_abort;
  output mrc_busy;
  output reg mrc_done;
  input mrc_digit_rd_en;
  input [CA_W-1:0] mrc_digit_rd_addr;
  output [WORD-1:0] mrc_digit_rd_data;

  // round scheduler
  reg mrc_active;
  reg [CH_W-1:0] mrc_k;
  reg [CH_W-1:0] mrc_digit_channel;
  reg [CH_W-1:0] mrc_next_j;
  reg [WORD-1:0] mrc_y;
  reg mrc_y_valid;
  reg mrc_digit_issued;
  reg [WORD-1:0] mrc_v_next;
  reg [C_W-1:0] mrc_c_next;
  reg mrc_v_valid;
  reg [WORD-1:0] mrc_digit;
  reg [C_W-1:0] mrc_c_round;
  reg mrc_first_round;

  wire mrc_issue_digit = mrc_active && !mrc_abort && mrc_y_valid && !mrc_digit_issued;
  wire mrc_issue_update = mrc_active && !mrc_abort && !mrc_issue_digit && (mrc_next_j < mrc_k);
  wire mrc_round_end = mrc_active && !mrc_abort && mrc_v_valid && (mrc_next_j == mrc_k);
  wire mrc_last_digit = (mrc_digit_channel == mrc_k - 1'b1);

  // pipeline registers
  reg mrc_valid_s1;
  reg mrc_is_digit_s1;
  reg [CH_W-1:0] mrc_j_s1;
  reg [WORD-1:0] mrc_a_s1;
  reg [WORD-1:0] mrc_y_s1;
  reg [C_W-1:0] mrc_c_round_s1;
  reg mrc_first_round_s1;

  reg mrc_valid_s2;
  reg mrc_is_digit_s2;
  reg [CH_W-1:0] mrc_j_s2;
  reg [WORD-1:0] mrc_a_s2;
  reg [WORD-1:0] mrc_y_s2;
  reg [C_W-1:0] mrc_c_round_s2;
  reg mrc_first_round_s2;
  reg [C_W-1:0] mrc_c_s2;
  reg [WORD-1:0] mrc_garner_s2;

  reg mrc_valid_s3;
  reg mrc_is_digit_s3;
  reg [CH_W-1:0] mrc_j_s3;
  reg [C_W-1:0] mrc_c_s3;
  reg [47:0] mrc_low_product_s3;
  reg [47:0] mrc_high_product_s3;
  reg [WORD-1:0] mrc_addend_s3;
  reg [45:0] mrc_q_product_s3;

  reg mrc_valid_s4;
  reg mrc_is_digit_s4;
  reg [CH_W-1:0] mrc_j_s4;
  reg [C_W-1:0] mrc_c_s4;
  reg [63:0] mrc_sum_s4;
  reg [34:0] mrc_q_fold_s4;

  reg mrc_valid_s5;
  reg mrc_is_digit_s5;
  reg [CH_W-1:0] mrc_j_s5;
  reg [C_W-1:0] mrc_c_s5;
  reg [44:0] mrc_fold_s5;
  reg [WORD-1:0] mrc_q_s5;

  reg mrc_valid_s6;
  reg mrc_is_digit_s6;
  reg [CH_W-1:0] mrc_j_s6;
  reg [C_W-1:0] mrc_c_s6;
  reg [32:0] mrc_fold_s6;
  reg [WORD-1:0] mrc_q_s6;

  reg mrc_valid_s7;
  reg mrc_is_digit_s7;
  reg [CH_W-1:0] mrc_j_s7;
  reg [C_W-1:0] mrc_c_s7;
  reg [WORD-1:0] mrc_fold_s7;
  reg [WORD-1:0] mrc_q_s7;

  reg mrc_valid_s8;
  reg mrc_is_digit_s8;
  reg [CH_W-1:0] mrc_j_s8;
  reg [C_W-1:0] mrc_c_s8;
  reg [WORD-1:0] mrc_result_s8;
  reg [WORD-1:0] mrc_q_s8;

  // state RAM: {y_j, Q_j} per channel
  wire [2*WORD-1:0] mrc_state_rd_data;
  wire mrc_state_wr_en = mrc_load_valid || (mrc_valid_s8 && !mrc_is_digit_s8);
  wire [CA_W-1:0] mrc_state_wr_addr = mrc_load_valid ? mrc_load_channel[CA_W-1:0] : mrc_j_s8[CA_W-1:0];
  wire [2*WORD-1:0] mrc_state_wr_data = mrc_load_valid ? {mrc_load_data, {WORD{1'b0}}} :
      {mrc_result_s8, mrc_q_s8};

  sjp_ram_1r1w #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .DEPTH(K_MAX),
      .WIDTH(2 * WORD),
      .ADDRESS_BITS(CA_W)
  ) u_state_ram (
      .clk(clk),
      .wr_en(mrc_state_wr_en),
      .wr_addr(mrc_state_wr_addr),
      .wr_data(mrc_state_wr_data),
      .rd_en(mrc_issue_update),
      .rd_addr(mrc_next_j[CA_W-1:0]),
      .rd_data(mrc_state_rd_data)
  );

  // digit RAM
  sjp_ram_1r1w #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .DEPTH(K_MAX),
      .WIDTH(WORD),
      .ADDRESS_BITS(CA_W)
  ) u_digit_ram (
      .clk(clk),
      .wr_en(mrc_valid_s8 && mrc_is_digit_s8),
      .wr_addr(mrc_j_s8[CA_W-1:0]),
      .wr_data(mrc_result_s8),
      .rd_en(mrc_digit_rd_en),
      .rd_addr(mrc_digit_rd_addr),
      .rd_data(mrc_digit_rd_data)
  );

  // scheduler
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrc_active <= 1'b0;
      mrc_done <= 1'b0;
      mrc_k <= {CH_W{1'b0}};
      mrc_digit_channel <= {CH_W{1'b0}};
      mrc_next_j <= {CH_W{1'b0}};
      mrc_y <= {WORD{1'b0}};
      mrc_y_valid <= 1'b0;
      mrc_digit_issued <= 1'b0;
      mrc_v_next <= {WORD{1'b0}};
      mrc_c_next <= {C_W{1'b0}};
      mrc_v_valid <= 1'b0;
      mrc_digit <= {WORD{1'b0}};
      mrc_c_round <= {C_W{1'b0}};
      mrc_first_round <= 1'b0;
    end else begin
      mrc_done <= 1'b0;

      if (mrc_load_valid && (mrc_load_channel == {CH_W{1'b0}})) mrc_y <= mrc_load_data;

      if (mrc_start) begin
        mrc_active <= 1'b1;
        mrc_k <= mrc_channels;
        mrc_digit_channel <= {CH_W{1'b0}};
        mrc_next_j <= mrc_channels;
        mrc_y_valid <= 1'b1;
        mrc_digit_issued <= 1'b0;
        mrc_v_valid <= 1'b0;
      end else if (mrc_abort) begin
        mrc_active <= 1'b0;
      end else begin
        if (mrc_issue_digit) mrc_digit_issued <= 1'b1;
        if (mrc_issue_update) mrc_next_j <= mrc_next_j + 1'b1;

        // first result of a round is the next digit's y
        if (mrc_valid_s8 && !mrc_is_digit_s8 && (mrc_j_s8 == mrc_digit_channel)) begin
          mrc_y <= mrc_result_s8;
          mrc_y_valid <= 1'b1;
        end
        if (mrc_valid_s8 && mrc_is_digit_s8) begin
          mrc_v_next  <= mrc_result_s8;
          mrc_c_next  <= mrc_c_s8;
          mrc_v_valid <= 1'b1;
        end

        // next round
        if (mrc_round_end) begin
          if (mrc_last_digit) begin
            mrc_active <= 1'b0;
            mrc_done   <= 1'b1;
          end else begin
            mrc_digit <= mrc_v_next;
            mrc_c_round <= mrc_c_next;
            mrc_first_round <= (mrc_digit_channel == {CH_W{1'b0}});
            mrc_digit_channel <= mrc_digit_channel + 1'b1;
            mrc_next_j <= mrc_digit_channel + 1'b1;
            mrc_y_valid <= 1'b0;
            mrc_digit_issued <= 1'b0;
            mrc_v_valid <= 1'b0;
          end
        end
      end
    end
  end

  // pipeline valid flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrc_valid_s1 <= 1'b0;
      mrc_valid_s2 <= 1'b0;
      mrc_valid_s3 <= 1'b0;
      mrc_valid_s4 <= 1'b0;
      mrc_valid_s5 <= 1'b0;
      mrc_valid_s6 <= 1'b0;
      mrc_valid_s7 <= 1'b0;
      mrc_valid_s8 <= 1'b0;
    end else begin
      mrc_valid_s1 <= mrc_issue_digit || mrc_issue_update;
      mrc_valid_s2 <= mrc_valid_s1;
      mrc_valid_s3 <= mrc_valid_s2;
      mrc_valid_s4 <= mrc_valid_s3;
      mrc_valid_s5 <= mrc_valid_s4;
      mrc_valid_s6 <= mrc_valid_s5;
      mrc_valid_s7 <= mrc_valid_s6;
      mrc_valid_s8 <= mrc_valid_s7;
    end
  end

  assign mrc_busy = mrc_active || mrc_valid_s1 || mrc_valid_s2 || mrc_valid_s3 ||
      mrc_valid_s4 || mrc_valid_s5 || mrc_valid_s6 || mrc_valid_s7 || mrc_valid_s8;

  // operand selection at the RAM output
  wire [WORD-1:0] mrc_state_y_s2 = mrc_state_rd_data[2*WORD-1:WORD];
  wire [WORD-1:0] mrc_state_q_s2 = mrc_first_round_s2 ? ~{{(WORD - C_W) {1'b0}}, mrc_c_s2} :
      mrc_state_rd_data[WORD-1:0];
  wire [WORD-1:0] mrc_a_mux_s2 = mrc_is_digit_s2 ? mrc_garner_s2 : mrc_a_s2;
  wire [WORD-1:0] mrc_b_mux_s2 = mrc_is_digit_s2 ? mrc_y_s2 : mrc_state_q_s2;
  wire [WORD-1:0] mrc_addend_s2 = mrc_is_digit_s2 ? {WORD{1'b0}} : mrc_state_y_s2;
  wire [C_W:0] mrc_delta_s2 = {1'b0, mrc_c_s2} - {1'b0, mrc_c_round_s2};

  // M_i mod M_j is c_j - c_i, a signed 13-bit factor
  wire [45:0] mrc_q_product_s2 = $signed(
      {{14{1'b0}}, mrc_state_q_s2}
  ) * $signed(
      {{33{mrc_delta_s2[C_W]}}, mrc_delta_s2}
  );

  // fold steps
  wire [13:0] mrc_q_high_s3 = mrc_q_product_s3[45:32];
  wire [34:0] mrc_q_fold_s3 = {3'b000, mrc_q_product_s3[31:0]} +
      ({{21{mrc_q_high_s3[13]}}, mrc_q_high_s3} * {{23{1'b0}}, mrc_c_s3});
  // add or subtract m = 2^32 - c, which is -c in the low word
  wire [WORD-1:0] mrc_c_word_s4 = {{(WORD - C_W) {1'b0}}, mrc_c_s4};
  wire [WORD-1:0] mrc_q_fixed_s4 = mrc_q_fold_s4[34] ? mrc_q_fold_s4[WORD-1:0] - mrc_c_word_s4 :
      (mrc_q_fold_s4[33:32] != 2'b00) ? mrc_q_fold_s4[WORD-1:0] + mrc_c_word_s4 :
      mrc_q_fold_s4[WORD-1:0];
  wire [32:0] mrc_canon_s7 = {1'b0, mrc_fold_s7} + {{(WORD - C_W + 1) {1'b0}}, mrc_c_s7};

  always @(posedge clk) begin
    // s1: issue
    mrc_is_digit_s1 <= mrc_issue_digit;
    mrc_j_s1 <= mrc_issue_digit ? mrc_digit_channel : mrc_next_j;
    mrc_a_s1 <= mrc_digit;
    mrc_y_s1 <= mrc_y;
    mrc_c_round_s1 <= mrc_c_round;
    mrc_first_round_s1 <= mrc_first_round;

    // s2: tables, RAM read
    mrc_is_digit_s2 <= mrc_is_digit_s1;
    mrc_j_s2 <= mrc_j_s1;
    mrc_a_s2 <= mrc_a_s1;
    mrc_y_s2 <= mrc_y_s1;
    mrc_c_round_s2 <= mrc_c_round_s1;
    mrc_first_round_s2 <= mrc_first_round_s1;
    mrc_c_s2 <= sjp_modulus_c({mrc_j_s1, 1'b0});
    mrc_garner_s2 <= sjp_garner_word(mrc_j_s1);

    // s3: partial products
    mrc_is_digit_s3 <= mrc_is_digit_s2;
    mrc_j_s3 <= mrc_j_s2;
    mrc_c_s3 <= mrc_c_s2;
    mrc_low_product_s3 <= {16'd0, mrc_a_mux_s2} * {32'd0, mrc_b_mux_s2[15:0]};
    mrc_high_product_s3 <= {16'd0, mrc_a_mux_s2} * {32'd0, mrc_b_mux_s2[31:16]};
    mrc_addend_s3 <= mrc_addend_s2;
    mrc_q_product_s3 <= mrc_q_product_s2;

    // s4: product sum, first fold of Q
    mrc_is_digit_s4 <= mrc_is_digit_s3;
    mrc_j_s4 <= mrc_j_s3;
    mrc_c_s4 <= mrc_c_s3;
    mrc_sum_s4 <= {16'd0, mrc_low_product_s3} + {mrc_high_product_s3, 16'd0} +
        {32'd0, mrc_addend_s3};
    mrc_q_fold_s4 <= mrc_q_fold_s3;

    // s5: first fold
    mrc_is_digit_s5 <= mrc_is_digit_s4;
    mrc_j_s5 <= mrc_j_s4;
    mrc_c_s5 <= mrc_c_s4;
    mrc_fold_s5 <= ({13'd0, mrc_sum_s4[63:32]} * {33'd0, mrc_c_s4}) + {13'd0, mrc_sum_s4[31:0]};
    mrc_q_s5 <= mrc_q_fixed_s4;

    // s6: second fold
    mrc_is_digit_s6 <= mrc_is_digit_s5;
    mrc_j_s6 <= mrc_j_s5;
    mrc_c_s6 <= mrc_c_s5;
    mrc_fold_s6 <= ({20'd0, mrc_fold_s5[44:32]} * {21'd0, mrc_c_s5}) + {1'b0, mrc_fold_s5[31:0]};
    mrc_q_s6 <= mrc_q_s5;

    // s7: last carry
    mrc_is_digit_s7 <= mrc_is_digit_s6;
    mrc_j_s7 <= mrc_j_s6;
    mrc_c_s7 <= mrc_c_s6;
    mrc_fold_s7 <= mrc_fold_s6[32] ? mrc_fold_s6[31:0] + {{(WORD - C_W) {1'b0}}, mrc_c_s6} :
        mrc_fold_s6[31:0];
    mrc_q_s7 <= mrc_q_s6;

    // s8: canonical
    mrc_is_digit_s8 <= mrc_is_digit_s7;
    mrc_j_s8 <= mrc_j_s7;
    mrc_c_s8 <= mrc_c_s7;
    mrc_result_s8 <= mrc_canon_s7[32] ? mrc_canon_s7[31:0] : mrc_fold_s7;
    mrc_q_s8 <= mrc_q_s7;
  end

endmodule
