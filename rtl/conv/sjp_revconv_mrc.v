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
    mrc_sweep_en,
    mrc_sweep_addr,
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
  localparam HALF = 1 << (CA_W - 1);

  input clk;
  input rst_n;
  input mrc_load_valid;
  input [CH_W-1:0] mrc_load_channel;
  input [WORD-1:0] mrc_load_data;
  input mrc_start;
  input [CH_W-1:0] mrc_channels;
  input mrc_abort;
  input mrc_sweep_en;
  input [CA_W-1:0] mrc_sweep_addr;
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
  reg mrc_round_load;
  reg mrc_take_y_s16;
  reg mrc_take_v_s16;

  wire mrc_issue_digit = mrc_active && !mrc_abort && mrc_y_valid && !mrc_digit_issued;
  wire mrc_issue_update = mrc_active && !mrc_abort && !mrc_issue_digit && (mrc_next_j < mrc_k);
  wire mrc_round_end = mrc_active && !mrc_abort && mrc_v_valid && (mrc_next_j == mrc_k);
  wire mrc_last_digit = (mrc_digit_channel == mrc_k - 1'b1);

  // left channel tables
  `include "sjp_left_moduli.vh"

  // The Garner table is split at the top channel bit, so each half stays
  // within the flow's limit when synthesis turns it into a ROM.
  function [HALF*WORD-1:0] garner_half;
    input integer first;
    integer offset;
    integer channel;
    begin
      garner_half = {(HALF * WORD) {1'b0}};
      for (offset = 0; offset < HALF; offset = offset + 1) begin
        channel = first + offset;
        if (channel < K_MAX) garner_half[offset*WORD+:WORD] = sjp_garner_word(channel[CH_W-1:0]);
      end
    end
  endfunction

  localparam [HALF*WORD-1:0] GARNER_LOW = garner_half(0);
  localparam [HALF*WORD-1:0] GARNER_HIGH = garner_half(HALF);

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
  reg [WORD-1:0] mrc_garner_low_s2;
  reg [WORD-1:0] mrc_garner_high_s2;

  reg mrc_valid_s3;
  reg mrc_is_digit_s3;
  reg [CH_W-1:0] mrc_j_s3;
  reg [C_W-1:0] mrc_c_s3;
  reg [C_W-1:0] mrc_c_round_s3;
  reg [WORD-1:0] mrc_a_s3;
  reg [WORD-1:0] mrc_b_s3;
  reg [WORD-1:0] mrc_addend_s3;
  reg [WORD-1:0] mrc_state_q_s3;

  reg mrc_valid_s4;
  reg mrc_is_digit_s4;
  reg [CH_W-1:0] mrc_j_s4;
  reg [C_W-1:0] mrc_c_s4;
  reg [8*36-1:0] mrc_products_s4;
  reg [WORD-1:0] mrc_addend_s4;
  reg [37:0] mrc_q_own_low_s4;
  reg [37:0] mrc_q_own_high_s4;
  reg [37:0] mrc_q_round_low_s4;
  reg [37:0] mrc_q_round_high_s4;

  reg mrc_valid_s5;
  reg mrc_is_digit_s5;
  reg [CH_W-1:0] mrc_j_s5;
  reg [C_W-1:0] mrc_c_s5;
  reg [39:0] mrc_product0_s5;
  reg [39:0] mrc_product1_s5;
  reg [39:0] mrc_product2_s5;
  reg [39:0] mrc_product3_s5;
  reg [WORD-1:0] mrc_addend_s5;
  reg [43:0] mrc_q_own_s5;
  reg [43:0] mrc_q_round_s5;

  reg mrc_valid_s6;
  reg mrc_is_digit_s6;
  reg [CH_W-1:0] mrc_j_s6;
  reg [C_W-1:0] mrc_c_s6;
  reg [47:0] mrc_low_half_s6;
  reg [47:0] mrc_high_half_s6;
  reg [WORD-1:0] mrc_addend_s6;
  reg [45:0] mrc_q_product_s6;

  reg mrc_valid_s7;
  reg mrc_is_digit_s7;
  reg [CH_W-1:0] mrc_j_s7;
  reg [C_W-1:0] mrc_c_s7;
  reg [48:0] mrc_partial_s7;
  reg [47:0] mrc_high_half_s7;
  reg [20:0] mrc_q_high_low_s7;
  reg [20:0] mrc_q_high_high_s7;
  reg [WORD-1:0] mrc_q_low_s7;

  reg mrc_valid_s8;
  reg mrc_is_digit_s8;
  reg [CH_W-1:0] mrc_j_s8;
  reg [C_W-1:0] mrc_c_s8;
  reg [63:0] mrc_sum_s8;
  reg [26:0] mrc_q_high_product_s8;
  reg [WORD-1:0] mrc_q_low_s8;

  reg mrc_valid_s9;
  reg mrc_is_digit_s9;
  reg [CH_W-1:0] mrc_j_s9;
  reg [C_W-1:0] mrc_c_s9;
  reg [37:0] mrc_fold_low_product_s9;
  reg [37:0] mrc_fold_high_product_s9;
  reg [WORD-1:0] mrc_fold_low_s9;
  reg [34:0] mrc_q_fold_s9;

  reg mrc_valid_s10;
  reg mrc_is_digit_s10;
  reg [CH_W-1:0] mrc_j_s10;
  reg [C_W-1:0] mrc_c_s10;
  reg [43:0] mrc_fold_product_s10;
  reg [WORD-1:0] mrc_fold_low_s10;
  reg [WORD-1:0] mrc_q_s10;

  reg mrc_valid_s11;
  reg mrc_is_digit_s11;
  reg [CH_W-1:0] mrc_j_s11;
  reg [C_W-1:0] mrc_c_s11;
  reg [44:0] mrc_fold_s11;
  reg [WORD-1:0] mrc_q_s11;

  reg mrc_valid_s12;
  reg mrc_is_digit_s12;
  reg [CH_W-1:0] mrc_j_s12;
  reg [C_W-1:0] mrc_c_s12;
  reg [18:0] mrc_fold2_low_product_s12;
  reg [18:0] mrc_fold2_high_product_s12;
  reg [WORD-1:0] mrc_fold2_low_s12;
  reg [WORD-1:0] mrc_q_s12;

  reg mrc_valid_s13;
  reg mrc_is_digit_s13;
  reg [CH_W-1:0] mrc_j_s13;
  reg [C_W-1:0] mrc_c_s13;
  reg [24:0] mrc_fold2_product_s13;
  reg [WORD-1:0] mrc_fold2_low_s13;
  reg [WORD-1:0] mrc_q_s13;

  reg mrc_valid_s14;
  reg mrc_is_digit_s14;
  reg [CH_W-1:0] mrc_j_s14;
  reg [C_W-1:0] mrc_c_s14;
  reg [32:0] mrc_fold_s14;
  reg [WORD-1:0] mrc_q_s14;

  reg mrc_valid_s15;
  reg mrc_is_digit_s15;
  reg [CH_W-1:0] mrc_j_s15;
  reg [C_W-1:0] mrc_c_s15;
  reg [WORD-1:0] mrc_fold_s15;
  reg [WORD-1:0] mrc_q_s15;

  reg mrc_valid_s16;
  reg mrc_is_digit_s16;
  reg [CA_W-1:0] mrc_j_s16;
  reg [C_W-1:0] mrc_c_s16;
  reg [WORD-1:0] mrc_result_s16;
  reg [WORD-1:0] mrc_q_s16;

  // RAM clears
  // A digit is zeroed in the cycle after the reconstruction reads it, and the
  // state RAM by a counter once the last round is done, while both write
  // ports are otherwise idle. The sweep of an aborted conversion zeroes both.
  reg mrc_state_clearing;
  reg [CH_W-1:0] mrc_state_clear_addr;
  reg mrc_digit_clear;
  reg [CA_W-1:0] mrc_digit_clear_addr;
  wire mrc_state_clear = mrc_state_clearing || mrc_sweep_en;
  wire mrc_digit_zero = mrc_digit_clear || mrc_sweep_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrc_state_clearing <= 1'b0;
      mrc_digit_clear <= 1'b0;
    end else begin
      mrc_digit_clear <= mrc_digit_rd_en;
      if (mrc_abort || (mrc_state_clear_addr == mrc_k - 1'b1)) mrc_state_clearing <= 1'b0;
      if (mrc_round_end && mrc_last_digit) mrc_state_clearing <= 1'b1;
    end
  end

  always @(posedge clk) begin
    mrc_digit_clear_addr <= mrc_digit_rd_addr;
    if (mrc_round_end && mrc_last_digit) mrc_state_clear_addr <= {CH_W{1'b0}};
    else if (mrc_state_clearing) mrc_state_clear_addr <= mrc_state_clear_addr + 1'b1;
  end

  // state RAM: {y_j, Q_j} per channel
  wire [2*WORD-1:0] mrc_state_rd_data;
  wire mrc_state_update = mrc_valid_s16 && !mrc_is_digit_s16;
  wire mrc_state_wr_en = mrc_load_valid || mrc_state_update || mrc_state_clear;
  wire [CA_W-1:0] mrc_state_wr_addr = mrc_load_valid ? mrc_load_channel[CA_W-1:0] :
      mrc_state_update ? mrc_j_s16 : mrc_sweep_en ? mrc_sweep_addr :
      mrc_state_clear_addr[CA_W-1:0];
  wire [2*WORD-1:0] mrc_state_wr_data = mrc_load_valid ? {mrc_load_data, {WORD{1'b0}}} :
      mrc_state_update ? {mrc_result_s16, mrc_q_s16} : {(2 * WORD) {1'b0}};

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
  wire mrc_digit_write = mrc_valid_s16 && mrc_is_digit_s16;

  sjp_ram_1r1w #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .DEPTH(K_MAX),
      .WIDTH(WORD),
      .ADDRESS_BITS(CA_W)
  ) u_digit_ram (
      .clk(clk),
      .wr_en(mrc_digit_write || mrc_digit_zero),
      .wr_addr(mrc_digit_write ? mrc_j_s16 : mrc_sweep_en ? mrc_sweep_addr : mrc_digit_clear_addr),
      .wr_data(mrc_digit_write ? mrc_result_s16 : {WORD{1'b0}}),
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
      mrc_y_valid <= 1'b0;
      mrc_digit_issued <= 1'b0;
      mrc_v_valid <= 1'b0;
      mrc_round_load <= 1'b0;
    end else begin
      mrc_done <= 1'b0;
      mrc_round_load <= 1'b0;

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
        if (mrc_take_y_s16) mrc_y_valid <= 1'b1;
        if (mrc_take_v_s16) mrc_v_valid <= 1'b1;

        // next round
        if (mrc_round_end) begin
          if (mrc_last_digit) begin
            mrc_active <= 1'b0;
            mrc_done   <= 1'b1;
          end else begin
            mrc_round_load <= 1'b1;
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

  // values of the scheduler
  // Their enables are single registers: the pipeline marks the results to
  // keep a stage ahead, and the digit of a round is copied in the cycle after
  // the round ends, when the issue stage takes it from v_next directly. The
  // first round of updates follows digit 0.
  always @(posedge clk) begin
    if (mrc_take_y_s16) mrc_y <= mrc_result_s16;
    else if (mrc_load_valid && (mrc_load_channel == {CH_W{1'b0}})) mrc_y <= mrc_load_data;
    if (mrc_take_v_s16) begin
      mrc_v_next <= mrc_result_s16;
      mrc_c_next <= mrc_c_s16;
    end
    if (mrc_round_load) begin
      mrc_digit <= mrc_v_next;
      mrc_c_round <= mrc_c_next;
      mrc_first_round <= (mrc_digit_channel == {{(CH_W - 1) {1'b0}}, 1'b1});
    end
  end

  // pipeline valid flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrc_valid_s1   <= 1'b0;
      mrc_valid_s2   <= 1'b0;
      mrc_valid_s3   <= 1'b0;
      mrc_valid_s4   <= 1'b0;
      mrc_valid_s5   <= 1'b0;
      mrc_valid_s6   <= 1'b0;
      mrc_valid_s7   <= 1'b0;
      mrc_valid_s8   <= 1'b0;
      mrc_valid_s9   <= 1'b0;
      mrc_valid_s10  <= 1'b0;
      mrc_valid_s11  <= 1'b0;
      mrc_valid_s12  <= 1'b0;
      mrc_valid_s13  <= 1'b0;
      mrc_valid_s14  <= 1'b0;
      mrc_valid_s15  <= 1'b0;
      mrc_valid_s16  <= 1'b0;
      mrc_take_y_s16 <= 1'b0;
      mrc_take_v_s16 <= 1'b0;
    end else begin
      mrc_valid_s1   <= mrc_issue_digit || mrc_issue_update;
      mrc_valid_s2   <= mrc_valid_s1;
      mrc_valid_s3   <= mrc_valid_s2;
      mrc_valid_s4   <= mrc_valid_s3;
      mrc_valid_s5   <= mrc_valid_s4;
      mrc_valid_s6   <= mrc_valid_s5;
      mrc_valid_s7   <= mrc_valid_s6;
      mrc_valid_s8   <= mrc_valid_s7;
      mrc_valid_s9   <= mrc_valid_s8;
      mrc_valid_s10  <= mrc_valid_s9;
      mrc_valid_s11  <= mrc_valid_s10;
      mrc_valid_s12  <= mrc_valid_s11;
      mrc_valid_s13  <= mrc_valid_s12;
      mrc_valid_s14  <= mrc_valid_s13;
      mrc_valid_s15  <= mrc_valid_s14;
      mrc_valid_s16  <= mrc_valid_s15;
      // The digit channel holds from the round's first update to its end.
      mrc_take_y_s16 <= mrc_valid_s15 && !mrc_is_digit_s15 && (mrc_j_s15 == mrc_digit_channel);
      mrc_take_v_s16 <= mrc_valid_s15 && mrc_is_digit_s15;
    end
  end

  assign mrc_busy = mrc_active || mrc_state_clearing || mrc_valid_s1 || mrc_valid_s2 || mrc_valid_s3 || mrc_valid_s4 ||
      mrc_valid_s5 || mrc_valid_s6 || mrc_valid_s7 || mrc_valid_s8 || mrc_valid_s9 ||
      mrc_valid_s10 || mrc_valid_s11 || mrc_valid_s12 || mrc_valid_s13 || mrc_valid_s14 ||
      mrc_valid_s15 || mrc_valid_s16;

  // operand selection at the RAM output
  wire [WORD-1:0] mrc_state_y_s2 = mrc_state_rd_data[2*WORD-1:WORD];
  wire [WORD-1:0] mrc_state_q_s2 = mrc_first_round_s2 ? ~{{(WORD - C_W) {1'b0}}, mrc_c_s2} :
      mrc_state_rd_data[WORD-1:0];

  // Multiplies are split into partial products of at most 32x6 bits and sums
  // into two-input adds, to keep every stage short at the slow corner.

  // M_i mod M_j is c_j - c_i, so Q*(c_j - c_i) is formed as two products
  wire signed [20:0] mrc_q_high_low_s6 = $signed(
      mrc_q_product_s6[45:32]
  ) * $signed(
      {1'b0, mrc_c_s6[5:0]}
  );
  wire signed [20:0] mrc_q_high_high_s6 = $signed(
      mrc_q_product_s6[45:32]
  ) * $signed(
      {1'b0, mrc_c_s6[11:6]}
  );
  wire [26:0] mrc_q_high_product_s7 = {{6{mrc_q_high_low_s7[20]}}, mrc_q_high_low_s7} +
      {mrc_q_high_high_s7, 6'd0};

  // fold steps, 2^32 is c mod m
  wire [34:0] mrc_q_fold_s8 = {3'b000, mrc_q_low_s8} +
      {{8{mrc_q_high_product_s8[26]}}, mrc_q_high_product_s8};
  // add or subtract m = 2^32 - c, which is -c in the low word
  wire [WORD-1:0] mrc_c_word_s9 = {{(WORD - C_W) {1'b0}}, mrc_c_s9};
  wire [WORD-1:0] mrc_q_fixed_s9 = mrc_q_fold_s9[34] ? mrc_q_fold_s9[WORD-1:0] - mrc_c_word_s9 :
      (mrc_q_fold_s9[33:32] != 2'b00) ? mrc_q_fold_s9[WORD-1:0] + mrc_c_word_s9 :
      mrc_q_fold_s9[WORD-1:0];
  wire [32:0] mrc_canon_s15 = {1'b0, mrc_fold_s15} + {{(WORD - C_W + 1) {1'b0}}, mrc_c_s15};
  integer mrc_part;

  always @(posedge clk) begin
    // s1: issue
    mrc_is_digit_s1 <= mrc_issue_digit;
    mrc_j_s1 <= mrc_issue_digit ? mrc_digit_channel : mrc_next_j;
    mrc_a_s1 <= mrc_round_load ? mrc_v_next : mrc_digit;
    mrc_y_s1 <= mrc_y;
    mrc_c_round_s1 <= mrc_round_load ? mrc_c_next : mrc_c_round;
    mrc_first_round_s1 <= mrc_round_load ? (mrc_digit_channel == {{(CH_W - 1) {1'b0}}, 1'b1}) :
        mrc_first_round;

    // s2: tables, RAM read
    mrc_is_digit_s2 <= mrc_is_digit_s1;
    mrc_j_s2 <= mrc_j_s1;
    mrc_a_s2 <= mrc_a_s1;
    mrc_y_s2 <= mrc_y_s1;
    mrc_c_round_s2 <= mrc_c_round_s1;
    mrc_first_round_s2 <= mrc_first_round_s1;
    mrc_c_s2 <= LEFT_C[mrc_j_s1[CA_W-1:0]*C_W+:C_W];
    // Each half goes straight into a register, so synthesis keeps the index
    // register ahead of the table rather than moving it behind.
    mrc_garner_low_s2 <= GARNER_LOW[mrc_j_s1[CA_W-2:0]*WORD+:WORD];
    mrc_garner_high_s2 <= GARNER_HIGH[mrc_j_s1[CA_W-2:0]*WORD+:WORD];

    // s3: multiplier operands
    mrc_is_digit_s3 <= mrc_is_digit_s2;
    mrc_j_s3 <= mrc_j_s2;
    mrc_c_s3 <= mrc_c_s2;
    mrc_c_round_s3 <= mrc_c_round_s2;
    mrc_a_s3 <= !mrc_is_digit_s2 ? mrc_a_s2 :
        mrc_j_s2[CA_W-1] ? mrc_garner_high_s2 : mrc_garner_low_s2;
    mrc_b_s3 <= mrc_is_digit_s2 ? mrc_y_s2 : mrc_state_q_s2;
    mrc_addend_s3 <= mrc_is_digit_s2 ? {WORD{1'b0}} : mrc_state_y_s2;
    mrc_state_q_s3 <= mrc_state_q_s2;

    // s4: partial products of 32x4 bits
    mrc_is_digit_s4 <= mrc_is_digit_s3;
    mrc_j_s4 <= mrc_j_s3;
    mrc_c_s4 <= mrc_c_s3;
    for (mrc_part = 0; mrc_part < 8; mrc_part = mrc_part + 1) begin
      mrc_products_s4[mrc_part*36+:36] <= {4'd0, mrc_a_s3} * {32'd0, mrc_b_s3[mrc_part*4+:4]};
    end
    mrc_addend_s4 <= mrc_addend_s3;
    mrc_q_own_low_s4 <= {6'd0, mrc_state_q_s3} * {32'd0, mrc_c_s3[5:0]};
    mrc_q_own_high_s4 <= {6'd0, mrc_state_q_s3} * {32'd0, mrc_c_s3[11:6]};
    mrc_q_round_low_s4 <= {6'd0, mrc_state_q_s3} * {32'd0, mrc_c_round_s3[5:0]};
    mrc_q_round_high_s4 <= {6'd0, mrc_state_q_s3} * {32'd0, mrc_c_round_s3[11:6]};

    // s5: products of 32x8 bits
    mrc_is_digit_s5 <= mrc_is_digit_s4;
    mrc_j_s5 <= mrc_j_s4;
    mrc_c_s5 <= mrc_c_s4;
    mrc_product0_s5 <= {4'd0, mrc_products_s4[0+:36]} + {mrc_products_s4[36+:36], 4'd0};
    mrc_product1_s5 <= {4'd0, mrc_products_s4[72+:36]} + {mrc_products_s4[108+:36], 4'd0};
    mrc_product2_s5 <= {4'd0, mrc_products_s4[144+:36]} + {mrc_products_s4[180+:36], 4'd0};
    mrc_product3_s5 <= {4'd0, mrc_products_s4[216+:36]} + {mrc_products_s4[252+:36], 4'd0};
    mrc_addend_s5 <= mrc_addend_s4;
    mrc_q_own_s5 <= {6'd0, mrc_q_own_low_s4} + {mrc_q_own_high_s4, 6'd0};
    mrc_q_round_s5 <= {6'd0, mrc_q_round_low_s4} + {mrc_q_round_high_s4, 6'd0};

    // s6: half products, Q times the modulus difference
    mrc_is_digit_s6 <= mrc_is_digit_s5;
    mrc_j_s6 <= mrc_j_s5;
    mrc_c_s6 <= mrc_c_s5;
    mrc_low_half_s6 <= {8'd0, mrc_product0_s5} + {mrc_product1_s5, 8'd0};
    mrc_high_half_s6 <= {8'd0, mrc_product2_s5} + {mrc_product3_s5, 8'd0};
    mrc_addend_s6 <= mrc_addend_s5;
    mrc_q_product_s6 <= {2'b00, mrc_q_own_s5} - {2'b00, mrc_q_round_s5};

    // s7: low half and addend, fold products of Q
    mrc_is_digit_s7 <= mrc_is_digit_s6;
    mrc_j_s7 <= mrc_j_s6;
    mrc_c_s7 <= mrc_c_s6;
    mrc_partial_s7 <= {1'b0, mrc_low_half_s6} + {17'd0, mrc_addend_s6};
    mrc_high_half_s7 <= mrc_high_half_s6;
    mrc_q_high_low_s7 <= mrc_q_high_low_s6;
    mrc_q_high_high_s7 <= mrc_q_high_high_s6;
    mrc_q_low_s7 <= mrc_q_product_s6[31:0];

    // s8: product sum
    mrc_is_digit_s8 <= mrc_is_digit_s7;
    mrc_j_s8 <= mrc_j_s7;
    mrc_c_s8 <= mrc_c_s7;
    mrc_sum_s8 <= {15'd0, mrc_partial_s7} + {mrc_high_half_s7, 16'd0};
    mrc_q_high_product_s8 <= mrc_q_high_product_s7;
    mrc_q_low_s8 <= mrc_q_low_s7;

    // s9: first fold products
    mrc_is_digit_s9 <= mrc_is_digit_s8;
    mrc_j_s9 <= mrc_j_s8;
    mrc_c_s9 <= mrc_c_s8;
    mrc_fold_low_product_s9 <= {6'd0, mrc_sum_s8[63:32]} * {32'd0, mrc_c_s8[5:0]};
    mrc_fold_high_product_s9 <= {6'd0, mrc_sum_s8[63:32]} * {32'd0, mrc_c_s8[11:6]};
    mrc_fold_low_s9 <= mrc_sum_s8[31:0];
    mrc_q_fold_s9 <= mrc_q_fold_s8;

    // s10: first fold product sum
    mrc_is_digit_s10 <= mrc_is_digit_s9;
    mrc_j_s10 <= mrc_j_s9;
    mrc_c_s10 <= mrc_c_s9;
    mrc_fold_product_s10 <= {6'd0, mrc_fold_low_product_s9} + {mrc_fold_high_product_s9, 6'd0};
    mrc_fold_low_s10 <= mrc_fold_low_s9;
    mrc_q_s10 <= mrc_q_fixed_s9;

    // s11: first fold
    mrc_is_digit_s11 <= mrc_is_digit_s10;
    mrc_j_s11 <= mrc_j_s10;
    mrc_c_s11 <= mrc_c_s10;
    mrc_fold_s11 <= {1'b0, mrc_fold_product_s10} + {13'd0, mrc_fold_low_s10};
    mrc_q_s11 <= mrc_q_s10;

    // s12: second fold products
    mrc_is_digit_s12 <= mrc_is_digit_s11;
    mrc_j_s12 <= mrc_j_s11;
    mrc_c_s12 <= mrc_c_s11;
    mrc_fold2_low_product_s12 <= {6'd0, mrc_fold_s11[44:32]} * {13'd0, mrc_c_s11[5:0]};
    mrc_fold2_high_product_s12 <= {6'd0, mrc_fold_s11[44:32]} * {13'd0, mrc_c_s11[11:6]};
    mrc_fold2_low_s12 <= mrc_fold_s11[31:0];
    mrc_q_s12 <= mrc_q_s11;

    // s13: second fold product sum
    mrc_is_digit_s13 <= mrc_is_digit_s12;
    mrc_j_s13 <= mrc_j_s12;
    mrc_c_s13 <= mrc_c_s12;
    mrc_fold2_product_s13 <= {6'd0, mrc_fold2_low_product_s12} + {mrc_fold2_high_product_s12, 6'd0};
    mrc_fold2_low_s13 <= mrc_fold2_low_s12;
    mrc_q_s13 <= mrc_q_s12;

    // s14: second fold
    mrc_is_digit_s14 <= mrc_is_digit_s13;
    mrc_j_s14 <= mrc_j_s13;
    mrc_c_s14 <= mrc_c_s13;
    mrc_fold_s14 <= {8'd0, mrc_fold2_product_s13} + {1'b0, mrc_fold2_low_s13};
    mrc_q_s14 <= mrc_q_s13;

    // s15: last carry
    mrc_is_digit_s15 <= mrc_is_digit_s14;
    mrc_j_s15 <= mrc_j_s14;
    mrc_c_s15 <= mrc_c_s14;
    mrc_fold_s15 <= mrc_fold_s14[32] ? mrc_fold_s14[31:0] + {{(WORD - C_W) {1'b0}}, mrc_c_s14} :
        mrc_fold_s14[31:0];
    mrc_q_s15 <= mrc_q_s14;

    // s16: canonical
    mrc_is_digit_s16 <= mrc_is_digit_s15;
    mrc_j_s16 <= mrc_j_s15[CA_W-1:0];
    mrc_c_s16 <= mrc_c_s15;
    mrc_result_s16 <= mrc_canon_s15[32] ? mrc_canon_s15[31:0] : mrc_fold_s15;
    mrc_q_s16 <= mrc_q_s15;
  end

endmodule
