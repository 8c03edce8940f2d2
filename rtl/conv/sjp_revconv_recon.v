// Binary reconstruction of the reverse converter. The mixed-radix digits are
// folded in from the top, X = X*m_i + v_i, one 64-bit word per cycle, where
// X*(2^32 - c_i) is X shifted up by 32 bits less c_i*X. The quotient
// q = floor(X / N) is estimated from the top bits of X and N so that X - q*N
// lies in [0, 2N). This module also scans N in the key store and sequences
// the final reduction, which sjp_revconv_final carries out. An exact request
// skips the scan and the quotient, and passes X through with N taken as zero.
module sjp_revconv_recon #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    clk,
    rst_n,
    rec_scan_start,
    rec_n_addr,
    rec_words,
    rec_exact,
    rec_build_start,
    rec_channels,
    rec_abort,
    rec_sweep_en,
    rec_sweep_addr,
    rec_busy,
    rec_result_ready,
    rec_fault,
    rec_digit_rd_en,
    rec_digit_rd_addr,
    rec_digit_rd_data,
    rec_ks_req_valid,
    rec_ks_req_addr,
    rec_ks_req_ready,
    rec_ks_rsp_valid,
    rec_ks_rsp_data,
    rec_out_valid,
    rec_out_data,
    rec_out_ready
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
  localparam DWORD = 64;
  localparam R_DEPTH = (K_MAX + 1) / 2;
  localparam R_ADDR_W = $clog2(R_DEPTH);
  localparam BIT_W = R_ADDR_W + 6;
  localparam TOP_BITS = 16;
  localparam XTOP_BITS = 24;
  localparam Q_BITS = 8;
  localparam D_W = TOP_BITS + 1;
  localparam STEP_GAP = 10;

  // left channel moduli
  `include "sjp_left_moduli.vh"

  // main states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_HORNER = 3'd1;
  localparam [2:0] ST_SETTLE = 3'd2;
  localparam [2:0] ST_TOP_READ = 3'd3;
  localparam [2:0] ST_DIVIDE = 3'd4;
  localparam [2:0] ST_FINAL = 3'd5;
  localparam [2:0] ST_OUTPUT = 3'd6;

  input clk;
  input rst_n;
  input rec_scan_start;
  input [KS_ADDR_W-1:0] rec_n_addr;
  input [WORDS_W-1:0] rec_words;
  input rec_exact;
  input rec_build_start;
  input [CH_W-1:0] rec_channels;
  input rec_abort;
  input rec_sweep_en;
  input [CH_W-1:0] rec_sweep_addr;
  output rec_busy;
  output rec_result_ready;
  output reg rec_fault;
  output rec_digit_rd_en;
  output [CA_W-1:0] rec_digit_rd_addr;
  input [31:0] rec_digit_rd_data;
  output rec_ks_req_valid;
  output [KS_ADDR_W-1:0] rec_ks_req_addr;
  input rec_ks_req_ready;
  input rec_ks_rsp_valid;
  input [DWORD-1:0] rec_ks_rsp_data;
  output rec_out_valid;
  output [DWORD-1:0] rec_out_data;
  input rec_out_ready;

  reg [2:0] rec_state;
  reg [KS_ADDR_W-1:0] rec_n_base;
  reg [WORDS_W-1:0] rec_w;
  reg rec_exact_mode;

  // key store requests and responses
  reg [WORDS_W:0] rec_ks_issued;
  reg [WORDS_W:0] rec_ks_received;
  reg [3:0] rec_ks_pending;
  wire scan_reading;
  wire rec_ks_reading = (scan_reading || ((rec_state == ST_FINAL) && !rec_exact_mode)) &&
      !rec_abort;
  // A request already offered stays offered through an abort until it is taken.
  reg rec_ks_held;
  assign rec_ks_req_valid = (rec_ks_reading && (rec_ks_issued < {1'b0, rec_w})) || rec_ks_held;
  assign rec_ks_req_addr  = rec_n_base + {{(KS_ADDR_W - WORDS_W - 1) {1'b0}}, rec_ks_issued};
  wire rec_ks_accept = rec_ks_req_valid && rec_ks_req_ready;

  // In an exact pass a local tick stands in for each word of N, one cycle
  // after its issue like a registered response.
  wire rec_exact_issue = (rec_state == ST_FINAL) && rec_exact_mode && !rec_abort &&
      (rec_ks_issued < {1'b0, rec_w});
  reg rec_exact_tick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_exact_tick <= 1'b0;
    else rec_exact_tick <= rec_exact_issue;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_ks_held <= 1'b0;
    else rec_ks_held <= rec_ks_req_valid && !rec_ks_req_ready;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_ks_pending <= 4'd0;
    else if (rec_ks_accept && !rec_ks_rsp_valid) rec_ks_pending <= rec_ks_pending + 4'd1;
    else if (!rec_ks_accept && rec_ks_rsp_valid) rec_ks_pending <= rec_ks_pending - 4'd1;
  end

  // modulus scan, in its own module
  wire scan_busy;
  wire scan_done;
  wire [BIT_W-1:0] scan_shift;
  wire [D_W-1:0] scan_divisor;

  sjp_revconv_scan #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .scn_start(rec_scan_start && !rec_exact),
      .scn_abort(rec_abort),
      .scn_rsp_valid(rec_ks_rsp_valid),
      .scn_rsp_index(rec_ks_received[R_ADDR_W-1:0]),
      .scn_rsp_all(rec_ks_received == {1'b0, rec_w}),
      .scn_rsp_data(rec_ks_rsp_data),
      .scn_reading(scan_reading),
      .scn_busy(scan_busy),
      .scn_done(scan_done),
      .scn_shift(scan_shift),
      .scn_divisor(scan_divisor)
  );

  // the job's modulus, length and mode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_n_base <= {KS_ADDR_W{1'b0}};
      rec_w <= {WORDS_W{1'b0}};
      rec_exact_mode <= 1'b0;
    end else if (rec_scan_start) begin
      rec_n_base <= rec_n_addr;
      rec_w <= rec_words;
      rec_exact_mode <= rec_exact;
    end
  end

  function [XTOP_BITS-1:0] bottom_window;
    input [DWORD-1:0] high;
    input [DWORD-1:0] low;
    input [5:0] shift;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [2*DWORD-1:0] pair;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      pair = {high, low} >> shift;
      bottom_window = pair[XTOP_BITS-1:0];
    end
  endfunction

  // Horner step control
  reg [CH_W-1:0] horner_channel;
  reg [CH_W-1:0] horner_length;
  reg [CH_W-1:0] horner_cycle;
  reg [3:0] settle_count;
  wire [CH_W-1:0] horner_words = (horner_length + {{(CH_W - 2) {1'b0}}, 2'd2}) >> 1;
  wire [CH_W-1:0] horner_present = (horner_length + 1'b1) >> 1;
  wire [CH_W-1:0] horner_span = (horner_words > STEP_GAP) ? horner_words : STEP_GAP;
  wire horner_issue = (rec_state == ST_HORNER) && !rec_abort && (horner_cycle < horner_words);
  wire horner_step_end = (rec_state == ST_HORNER) && (horner_cycle == horner_span - 1'b1);
  wire rec_settled = (rec_state == ST_SETTLE) && (settle_count >= STEP_GAP);

  // quotient estimate
  wire [DWORD-1:0] rec_r_rd_data;
  reg [1:0] top_read_count;
  reg [3:0] divide_count;
  reg [XTOP_BITS+1:0] divide_shifted;
  reg [XTOP_BITS+2:0] divide_remainder;
  reg [Q_BITS-1:0] divide_quotient;
  reg divide_load;
  reg divide_run;
  reg [DWORD-1:0] top_low_word;
  wire [R_ADDR_W-1:0] top_index = scan_shift[BIT_W-1:6];
  wire [XTOP_BITS-1:0] top_window_bits = bottom_window(
      rec_r_rd_data, top_low_word, scan_shift[5:0]
  );
  // Non-restoring division: the remainder may go negative, and its sign,
  // a register, picks whether the next step adds or subtracts. The remainder
  // after each step equals the trial difference of restoring division, so the
  // quotient bits are the same. The divisor is shifted one place per step
  // rather than by the count.
  wire [XTOP_BITS+2:0] divide_operand = {1'b0, divide_shifted};
  wire [XTOP_BITS+2:0] divide_next = divide_remainder[XTOP_BITS+2] ?
      divide_remainder + divide_operand : divide_remainder - divide_operand;

  // final pass and output, in their own module
  wire final_read_en;
  wire [R_ADDR_W-1:0] final_read_addr;
  wire final_done;
  wire final_finished;
  wire final_busy;

  // R RAM ports
  reg r_wr_en;
  reg [R_ADDR_W-1:0] r_wr_addr;
  reg [DWORD-1:0] r_wr_data;

  // value RAM clear
  // The final pass reads the words of X up to w once each, in order, and each
  // is zeroed in the next cycle. The words above w, which only the quotient
  // estimate may read, are zeroed in the cycles between, and the output gives
  // them time to finish.
  reg value_follow;
  reg [R_ADDR_W-1:0] value_follow_addr;
  reg value_clearing;
  reg [CH_W-1:0] value_clear_addr;
  wire value_top_clear = value_clearing && !value_follow && !rec_abort &&
      (value_clear_addr < horner_present);
  wire value_sweep = rec_sweep_en && (rec_sweep_addr < R_DEPTH[CH_W-1:0]);
  wire value_zero = value_follow || value_top_clear || value_sweep;
  wire r_rd_en = horner_issue || ((rec_state == ST_TOP_READ) && (top_read_count < 2'd2)) ||
      final_read_en;
  wire [R_ADDR_W-1:0] r_rd_addr = (rec_state == ST_HORNER) ? horner_cycle[R_ADDR_W-1:0] :
      (rec_state == ST_TOP_READ) ? top_index + {{(R_ADDR_W - 1) {1'b0}}, top_read_count[0]} :
      final_read_addr;

  sjp_ram_1r1w #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .DEPTH(R_DEPTH),
      .WIDTH(DWORD),
      .ADDRESS_BITS(R_ADDR_W)
  ) u_value_ram (
      .clk(clk),
      .wr_en(r_wr_en || value_zero),
      .wr_addr(r_wr_en ? r_wr_addr : value_sweep ? rec_sweep_addr[R_ADDR_W-1:0] :
               value_follow ? value_follow_addr : value_clear_addr[R_ADDR_W-1:0]),
      .wr_data(r_wr_en ? r_wr_data : {DWORD{1'b0}}),
      .rd_en(r_rd_en),
      .rd_addr(r_rd_addr),
      .rd_data(rec_r_rd_data)
  );

  wire final_start = !rec_abort && (((rec_state == ST_DIVIDE) && (divide_count == 4'd0)) ||
      (rec_settled && rec_exact_mode));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_follow   <= 1'b0;
      value_clearing <= 1'b0;
    end else begin
      value_follow <= final_read_en && !rec_abort;
      if (rec_abort || (value_clear_addr >= horner_present)) value_clearing <= 1'b0;
      if (final_start) value_clearing <= 1'b1;
    end
  end

  always @(posedge clk) begin
    value_follow_addr <= final_read_addr;
    if (final_start) value_clear_addr <= {1'b0, rec_w} + 1'b1;
    else if (value_top_clear) value_clear_addr <= value_clear_addr + 1'b1;
  end

  assign rec_digit_rd_en   = horner_issue && (horner_cycle == {CH_W{1'b0}});
  assign rec_digit_rd_addr = horner_channel[CA_W-1:0];

  // The word below the window arrives a cycle before the one above it. It is
  // taken every cycle, so its 64 bits need no enable.
  always @(posedge clk) top_low_word <= rec_r_rd_data;

  // divider
  // Its operands load in the last cycle of ST_TOP_READ and it steps through
  // ST_DIVIDE. Both are registers of their own, so no state decode drives the
  // enables of the wide registers. An abort in those cycles leaves values that
  // the next load replaces.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divide_load <= 1'b0;
      divide_run  <= 1'b0;
    end else begin
      divide_load <= (rec_state == ST_TOP_READ) && (top_read_count == 2'd2) && !rec_abort;
      divide_run <= !rec_abort && (((rec_state == ST_TOP_READ) && (top_read_count == 2'd3)) ||
          ((rec_state == ST_DIVIDE) && (divide_count != 4'd0)));
    end
  end

  always @(posedge clk) begin
    if (divide_load) begin
      divide_remainder <= {3'b000, top_window_bits};
      divide_shifted   <= {{(XTOP_BITS + 2 - D_W) {1'b0}}, scan_divisor} << (Q_BITS - 1);
    end else if (divide_run) begin
      divide_remainder <= divide_next;
      divide_quotient  <= {divide_quotient[Q_BITS-2:0], !divide_next[XTOP_BITS+2]};
      divide_shifted   <= divide_shifted >> 1;
    end
  end

  // main sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_state <= ST_IDLE;
      rec_fault <= 1'b0;
      horner_channel <= {CH_W{1'b0}};
      horner_length <= {CH_W{1'b0}};
      horner_cycle <= {CH_W{1'b0}};
      settle_count <= 4'd0;
      top_read_count <= 2'd0;
      divide_count <= 4'd0;
      rec_ks_issued <= {(WORDS_W + 1) {1'b0}};
      rec_ks_received <= {(WORDS_W + 1) {1'b0}};
    end else begin
      rec_fault <= 1'b0;
      if (rec_ks_accept || rec_exact_issue) rec_ks_issued <= rec_ks_issued + 1'b1;
      if (rec_ks_rsp_valid || rec_exact_tick) rec_ks_received <= rec_ks_received + 1'b1;
      if (rec_scan_start) begin
        rec_ks_issued   <= {(WORDS_W + 1) {1'b0}};
        rec_ks_received <= {(WORDS_W + 1) {1'b0}};
      end

      if (rec_abort) begin
        rec_state <= ST_IDLE;
      end else begin
        case (rec_state)
          ST_IDLE: begin
            if (rec_build_start) begin
              rec_state <= ST_HORNER;
              horner_channel <= rec_channels - 1'b1;
              horner_length <= {CH_W{1'b0}};
              horner_cycle <= {CH_W{1'b0}};
            end
          end
          ST_HORNER: begin
            horner_cycle <= horner_cycle + 1'b1;
            if (horner_step_end) begin
              horner_cycle   <= {CH_W{1'b0}};
              horner_length  <= horner_length + 1'b1;
              horner_channel <= horner_channel - 1'b1;
              if (horner_channel == {CH_W{1'b0}}) begin
                rec_state <= ST_SETTLE;
                settle_count <= 4'd0;
              end
            end
          end
          ST_SETTLE: begin
            settle_count <= settle_count + 4'd1;
            if (rec_settled && rec_exact_mode) begin
              rec_state <= ST_FINAL;
              rec_ks_issued <= {(WORDS_W + 1) {1'b0}};
              rec_ks_received <= {(WORDS_W + 1) {1'b0}};
            end else if (rec_settled && scan_done) begin
              rec_state <= ST_TOP_READ;
              top_read_count <= 2'd0;
            end
          end
          ST_TOP_READ: begin
            top_read_count <= top_read_count + 2'd1;
            if (top_read_count == 2'd3) begin
              rec_state <= ST_DIVIDE;
              divide_count <= Q_BITS - 1;
            end
          end
          ST_DIVIDE: begin
            divide_count <= divide_count - 4'd1;
            if (divide_count == 4'd0) begin
              rec_state <= ST_FINAL;
              rec_ks_issued <= {(WORDS_W + 1) {1'b0}};
              rec_ks_received <= {(WORDS_W + 1) {1'b0}};
            end
          end
          ST_FINAL: begin
            if (final_done) rec_state <= ST_OUTPUT;
          end
          ST_OUTPUT: begin
            if (final_finished) rec_state <= ST_IDLE;
          end
          // An unused encoding can only come from a fault, which we report
          // so that the converter does not wait for a result.
          default: begin
            rec_state <= ST_IDLE;
            rec_fault <= 1'b1;
          end
        endcase
      end
    end
  end

  // Horner word pipeline
  reg horner_valid_h1;
  reg horner_first_h1;
  reg horner_mask_h1;
  reg [R_ADDR_W-1:0] horner_addr_h1;
  reg [CA_W-1:0] horner_channel_h1;
  reg horner_valid_h2;
  reg horner_first_h2;
  reg horner_mask_h2;
  reg [R_ADDR_W-1:0] horner_addr_h2;
  reg [C_W-1:0] horner_c_h2;
  reg horner_valid_h3;
  reg horner_first_h3;
  reg [R_ADDR_W-1:0] horner_addr_h3;
  reg [C_W-1:0] horner_c_h3;
  reg [DWORD-1:0] horner_word_h3;
  reg [31:0] horner_digit_h3;
  reg horner_valid_h4;
  reg horner_first_h4;
  reg [R_ADDR_W-1:0] horner_addr_h4;
  reg [DWORD-1:0] horner_shifted_h4;
  reg [37:0] horner_product0_h4;
  reg [37:0] horner_product1_h4;
  reg [37:0] horner_product2_h4;
  reg [37:0] horner_product3_h4;
  reg horner_valid_h5;
  reg horner_first_h5;
  reg [R_ADDR_W-1:0] horner_addr_h5;
  reg [DWORD-1:0] horner_shifted_h5;
  reg [43:0] horner_low_product_h5;
  reg [43:0] horner_high_product_h5;
  reg horner_valid_h6;
  reg horner_first_h6;
  reg [R_ADDR_W-1:0] horner_addr_h6;
  reg [77:0] horner_partial_h6;
  reg [43:0] horner_high_product_h6;
  reg horner_valid_h7;
  reg horner_first_h7;
  reg [R_ADDR_W-1:0] horner_addr_h7;
  reg [77:0] horner_difference_h7;
  reg horner_valid_h8;
  reg [R_ADDR_W-1:0] horner_addr_h8;
  reg [1:0] horner_low_carry_h8;
  reg [13:0] horner_low_bits_h8;
  reg [49:0] horner_middle_h8;
  reg [31:0] horner_previous_high;
  reg [13:0] horner_carry;

  // carry into the next word
  // The carry loop is too slow through a 78-bit add. Only the low 14 bits see
  // the carry itself, and the bits above move by at most one, so the top part
  // is picked from two flags of the middle bits. The middle bits take their
  // carry a stage later from a register, which keeps its fanout out of the loop.
  wire [13:0] horner_carry_in_h7 = horner_first_h7 ? 14'd0 : horner_carry;
  wire [15:0] horner_low_sum_h7 = {2'b00, horner_difference_h7[13:0]} +
      {{2{horner_carry_in_h7[13]}}, horner_carry_in_h7};
  wire horner_middle_ones_h7 = &horner_difference_h7[63:14];
  wire horner_middle_zero_h7 = ~|horner_difference_h7[63:14];
  wire [13:0] horner_top_h7 = horner_difference_h7[77:64];
  wire [13:0] horner_carry_next_h7 =
      (horner_low_sum_h7[15] && horner_middle_zero_h7) ? horner_top_h7 - 14'd1 :
      ((horner_low_sum_h7[15:14] == 2'b01) && horner_middle_ones_h7) ? horner_top_h7 + 14'd1 :
      horner_top_h7;
  wire [49:0] horner_middle_sum_h8 = horner_middle_h8 +
      {{48{horner_low_carry_h8[1]}}, horner_low_carry_h8};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horner_valid_h1 <= 1'b0;
      horner_valid_h2 <= 1'b0;
      horner_valid_h3 <= 1'b0;
      horner_valid_h4 <= 1'b0;
      horner_valid_h5 <= 1'b0;
      horner_valid_h6 <= 1'b0;
      horner_valid_h7 <= 1'b0;
      horner_valid_h8 <= 1'b0;
      r_wr_en <= 1'b0;
    end else begin
      horner_valid_h1 <= horner_issue;
      horner_valid_h2 <= horner_valid_h1;
      horner_valid_h3 <= horner_valid_h2;
      horner_valid_h4 <= horner_valid_h3;
      horner_valid_h5 <= horner_valid_h4;
      horner_valid_h6 <= horner_valid_h5;
      horner_valid_h7 <= horner_valid_h6;
      horner_valid_h8 <= horner_valid_h7;
      r_wr_en <= horner_valid_h8;
    end
  end

  always @(posedge clk) begin
    horner_first_h1 <= (horner_cycle == {CH_W{1'b0}});
    horner_mask_h1 <= (horner_cycle >= horner_present);
    horner_addr_h1 <= horner_cycle[R_ADDR_W-1:0];
    horner_channel_h1 <= horner_channel[CA_W-1:0];

    horner_first_h2 <= horner_first_h1;
    horner_mask_h2 <= horner_mask_h1;
    horner_addr_h2 <= horner_addr_h1;
    horner_c_h2 <= LEFT_C[horner_channel_h1*C_W+:C_W];

    // words above the value so far enter as zero
    horner_first_h3 <= horner_first_h2;
    horner_addr_h3 <= horner_addr_h2;
    horner_c_h3 <= horner_c_h2;
    horner_word_h3 <= horner_mask_h2 ? {DWORD{1'b0}} : rec_r_rd_data;
    horner_digit_h3 <= rec_digit_rd_data;

    // shift up by 32 and the c multiple, the digit enters at the bottom
    horner_first_h4 <= horner_first_h3;
    horner_addr_h4 <= horner_addr_h3;
    horner_shifted_h4 <= {
      horner_word_h3[31:0], horner_first_h3 ? horner_digit_h3 : horner_previous_high
    };
    if (horner_valid_h3) horner_previous_high <= horner_word_h3[63:32];
    horner_product0_h4 <= {6'd0, horner_word_h3[31:0]} * {32'd0, horner_c_h3[5:0]};
    horner_product1_h4 <= {6'd0, horner_word_h3[31:0]} * {32'd0, horner_c_h3[11:6]};
    horner_product2_h4 <= {6'd0, horner_word_h3[63:32]} * {32'd0, horner_c_h3[5:0]};
    horner_product3_h4 <= {6'd0, horner_word_h3[63:32]} * {32'd0, horner_c_h3[11:6]};

    horner_first_h5 <= horner_first_h4;
    horner_addr_h5 <= horner_addr_h4;
    horner_shifted_h5 <= horner_shifted_h4;
    horner_low_product_h5 <= {6'd0, horner_product0_h4} + {horner_product1_h4, 6'd0};
    horner_high_product_h5 <= {6'd0, horner_product2_h4} + {horner_product3_h4, 6'd0};

    horner_first_h6 <= horner_first_h5;
    horner_addr_h6 <= horner_addr_h5;
    horner_partial_h6 <= {14'd0, horner_shifted_h5} - {34'd0, horner_low_product_h5};
    horner_high_product_h6 <= horner_high_product_h5;

    horner_first_h7 <= horner_first_h6;
    horner_addr_h7 <= horner_addr_h6;
    horner_difference_h7 <= horner_partial_h6 - {2'b00, horner_high_product_h6, 32'd0};

    // signed carry into the next word
    if (horner_valid_h7) horner_carry <= horner_carry_next_h7;
    horner_addr_h8 <= horner_addr_h7;
    horner_low_carry_h8 <= horner_low_sum_h7[15:14];
    horner_low_bits_h8 <= horner_low_sum_h7[13:0];
    horner_middle_h8 <= horner_difference_h7[63:14];

    r_wr_addr <= horner_addr_h8;
    r_wr_data <= {horner_middle_sum_h8, horner_low_bits_h8};
  end

  sjp_revconv_final #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_final (
      .clk(clk),
      .rst_n(rst_n),
      .fin_words(rec_w),
      .fin_quotient(divide_quotient),
      .fin_clear(final_start),
      .fin_exact(rec_exact_mode),
      .fin_pass(rec_state == ST_FINAL),
      .fin_abort(rec_abort),
      .fin_sweep_en(rec_sweep_en),
      .fin_sweep_addr(rec_sweep_addr),
      .fin_rsp_valid(rec_ks_rsp_valid || rec_exact_tick),
      .fin_rsp_all(rec_ks_received == {1'b0, rec_w}),
      .fin_n_data(rec_ks_rsp_data),
      .fin_x_data(rec_r_rd_data),
      .fin_read_en(final_read_en),
      .fin_read_addr(final_read_addr),
      .fin_done(final_done),
      .fin_output(rec_state == ST_OUTPUT),
      .fin_finished(final_finished),
      .fin_busy(final_busy),
      .fin_out_valid(rec_out_valid),
      .fin_out_data(rec_out_data),
      .fin_out_ready(rec_out_ready)
  );

  assign rec_result_ready = (rec_state == ST_OUTPUT);
  assign rec_busy = (rec_state != ST_IDLE) || scan_busy || rec_ks_held ||
      (rec_ks_pending != 4'd0) || horner_valid_h1 ||
      horner_valid_h2 || horner_valid_h3 || horner_valid_h4 || horner_valid_h5 || horner_valid_h6 ||
      horner_valid_h7 || horner_valid_h8 || r_wr_en || final_busy;

endmodule
