// Binary reconstruction and final reduction of the reverse converter. The
// mixed-radix digits are folded in from the top, X = X*m_i + v_i, one 64-bit
// word per cycle, where X*(2^32 - c_i) is X shifted up by 32 bits less c_i*X.
// The quotient q = floor(X / N) is estimated from the top bits of X and N so
// that X - q*N lies in [0, 2N), and one pass forms X - q*N and X - (q+1)*N
// together. The pair waits in the result buffer until the sign of the second
// is known at the top word, then the chosen words stream out.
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
    rec_build_start,
    rec_channels,
    rec_abort,
    rec_busy,
    rec_result_ready,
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
  localparam B_ADDR_W = $clog2(OPERAND_WORDS);
  localparam BIT_W = R_ADDR_W + 6;
  localparam TOP_BITS = 16;
  localparam XTOP_BITS = 24;
  localparam Q_BITS = 8;
  localparam D_W = TOP_BITS + 1;
  localparam STEP_GAP = 9;
  localparam OUT_DEPTH = 4;

  // left channel moduli
  // The generated functions decode every index of both bases. We pack only the
  // left channels into constants, which keeps the ROMs built from them small.
  function [K_MAX*C_W-1:0] left_c_table;
    input integer count;
    integer channel;
    begin
      left_c_table = {(K_MAX * C_W) {1'b0}};
      for (channel = 0; channel < count; channel = channel + 1) begin
        left_c_table[channel*C_W+:C_W] = sjp_modulus_c({channel[CH_W-1:0], 1'b0});
      end
    end
  endfunction

  localparam [K_MAX*C_W-1:0] LEFT_C = left_c_table(K_MAX);

  // main states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_HORNER = 3'd1;
  localparam [2:0] ST_SETTLE = 3'd2;
  localparam [2:0] ST_TOP_READ = 3'd3;
  localparam [2:0] ST_DIVIDE = 3'd4;
  localparam [2:0] ST_FINAL = 3'd5;
  localparam [2:0] ST_OUTPUT = 3'd6;

  // scan states
  localparam [1:0] SC_IDLE = 2'd0;
  localparam [1:0] SC_READ = 2'd1;
  localparam [1:0] SC_NORMALIZE = 2'd2;
  localparam [1:0] SC_DONE = 2'd3;

  input clk;
  input rst_n;
  input rec_scan_start;
  input [KS_ADDR_W-1:0] rec_n_addr;
  input [WORDS_W-1:0] rec_words;
  input rec_build_start;
  input [CH_W-1:0] rec_channels;
  input rec_abort;
  output rec_busy;
  output rec_result_ready;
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
  reg [1:0] rec_scan_state;
  reg [KS_ADDR_W-1:0] rec_n_base;
  reg [WORDS_W-1:0] rec_w;

  // key store requests and responses
  reg [WORDS_W:0] rec_ks_issued;
  reg [WORDS_W:0] rec_ks_received;
  reg [3:0] rec_ks_pending;
  wire rec_ks_reading = ((rec_scan_state == SC_READ) || (rec_state == ST_FINAL)) && !rec_abort;
  // A request already offered stays offered through an abort until it is taken.
  reg rec_ks_held;
  assign rec_ks_req_valid = (rec_ks_reading && (rec_ks_issued < {1'b0, rec_w})) || rec_ks_held;
  assign rec_ks_req_addr  = rec_n_base + {{(KS_ADDR_W - WORDS_W - 1) {1'b0}}, rec_ks_issued};
  wire rec_ks_accept = rec_ks_req_valid && rec_ks_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_ks_held <= 1'b0;
    else rec_ks_held <= rec_ks_req_valid && !rec_ks_req_ready;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_ks_pending <= 4'd0;
    else if (rec_ks_accept && !rec_ks_rsp_valid) rec_ks_pending <= rec_ks_pending + 4'd1;
    else if (!rec_ks_accept && rec_ks_rsp_valid) rec_ks_pending <= rec_ks_pending - 4'd1;
  end

  // modulus scan: top nonzero word and the word below it
  reg [R_ADDR_W-1:0] scan_top_index;
  reg [DWORD-1:0] scan_top_word;
  reg [DWORD-1:0] scan_below_word;
  reg [DWORD-1:0] scan_previous;
  reg [BIT_W-1:0] scan_shift;
  reg [D_W-1:0] scan_divisor;
  wire scan_response = (rec_scan_state == SC_READ) && rec_ks_rsp_valid;

  function [5:0] leading_zeros;
    input [DWORD-1:0] value;
    integer bit_index;
    reg found;
    begin
      leading_zeros = 6'd0;
      found = 1'b0;
      for (bit_index = DWORD - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (!found && value[bit_index]) begin
          leading_zeros = 6'd63 - bit_index[5:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // bits [shift + width - 1 : shift] of the pair {high, low}
  function [TOP_BITS-1:0] top_window;
    input [DWORD-1:0] high;
    input [DWORD-1:0] low;
    input [5:0] shift;
    // Only a window of the shifted pair is kept.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [2*DWORD-1:0] pair;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      pair = {high, low} << shift;
      top_window = pair[2*DWORD-1-:TOP_BITS];
    end
  endfunction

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

  // The count is registered every cycle and is read one cycle after the
  // last response, to keep the priority encoder apart from the shifter.
  reg [5:0] scan_lzc;
  always @(posedge clk) scan_lzc <= leading_zeros(scan_top_word);
  wire [BIT_W-1:0] scan_msb = {scan_top_index, 6'b111111} - {{(BIT_W - 6) {1'b0}}, scan_lzc};
  wire scan_large = (scan_msb >= TOP_BITS - 1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_scan_state <= SC_IDLE;
      rec_n_base <= {KS_ADDR_W{1'b0}};
      rec_w <= {WORDS_W{1'b0}};
      scan_top_index <= {R_ADDR_W{1'b0}};
      scan_top_word <= {DWORD{1'b0}};
      scan_below_word <= {DWORD{1'b0}};
      scan_previous <= {DWORD{1'b0}};
      scan_shift <= {BIT_W{1'b0}};
      scan_divisor <= {D_W{1'b0}};
    end else begin
      case (rec_scan_state)
        SC_IDLE: begin
          if (rec_scan_start) begin
            rec_scan_state <= SC_READ;
            rec_n_base <= rec_n_addr;
            rec_w <= rec_words;
            scan_top_index <= {R_ADDR_W{1'b0}};
            scan_top_word <= {DWORD{1'b0}};
            scan_below_word <= {DWORD{1'b0}};
            scan_previous <= {DWORD{1'b0}};
          end
        end
        SC_READ: begin
          if (rec_abort) rec_scan_state <= SC_IDLE;
          else if (rec_ks_received == {1'b0, rec_w}) rec_scan_state <= SC_NORMALIZE;
          if (scan_response) begin
            scan_previous <= rec_ks_rsp_data;
            if (rec_ks_rsp_data != {DWORD{1'b0}}) begin
              scan_top_index  <= rec_ks_received[R_ADDR_W-1:0];
              scan_top_word   <= rec_ks_rsp_data;
              scan_below_word <= scan_previous;
            end
          end
        end
        SC_NORMALIZE: begin
          // Below 2^15 the division is exact, so the divisor is N itself.
          if (scan_large) begin
            scan_shift   <= scan_msb - (TOP_BITS - 1);
            scan_divisor <= {1'b0, top_window(scan_top_word, scan_below_word, scan_lzc)} + 1'b1;
          end else begin
            scan_shift   <= {BIT_W{1'b0}};
            scan_divisor <= {1'b0, scan_top_word[TOP_BITS-1:0]};
          end
          rec_scan_state <= SC_DONE;
        end
        default: begin
          if (rec_abort || rec_scan_start) rec_scan_state <= SC_IDLE;
          if (rec_scan_start) rec_scan_state <= SC_READ;
          if (rec_scan_start) begin
            rec_n_base <= rec_n_addr;
            rec_w <= rec_words;
            scan_top_index <= {R_ADDR_W{1'b0}};
            scan_top_word <= {DWORD{1'b0}};
            scan_below_word <= {DWORD{1'b0}};
            scan_previous <= {DWORD{1'b0}};
          end
        end
      endcase
    end
  end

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

  // quotient estimate
  wire [DWORD-1:0] rec_r_rd_data;
  reg [1:0] top_read_count;
  reg [3:0] divide_count;
  reg [XTOP_BITS+1:0] divide_shifted;
  reg [XTOP_BITS:0] divide_remainder;
  reg [Q_BITS-1:0] divide_quotient;
  reg [DWORD-1:0] top_low_word;
  wire [R_ADDR_W-1:0] top_index = scan_shift[BIT_W-1:6];
  wire [XTOP_BITS-1:0] top_window_bits = bottom_window(
      rec_r_rd_data, top_low_word, scan_shift[5:0]
  );
  // the divisor is shifted one place per step rather than by the count
  wire [XTOP_BITS+1:0] divide_trial = {1'b0, divide_remainder} - divide_shifted;

  // final pass
  reg [WORDS_W:0] final_count;
  reg final_tail_sent;
  reg final_select_high;
  reg final_done;
  wire final_response = (rec_state == ST_FINAL) && rec_ks_rsp_valid;
  wire final_tail = (rec_state == ST_FINAL) && !rec_abort && !final_tail_sent &&
      (rec_ks_received == {1'b0, rec_w});
  wire final_event = final_response || final_tail;

  // output stream
  reg [WORDS_W:0] out_issued;
  reg [2:0] out_count;
  reg [1:0] out_head;
  reg [1:0] out_tail;
  reg out_read_s1;
  reg out_read_s2;
  reg [DWORD-1:0] out_fifo[0:OUT_DEPTH-1];
  wire [2:0] out_inflight = {2'b00, out_read_s1} + {2'b00, out_read_s2};
  wire out_issue = (rec_state == ST_OUTPUT) && (out_issued < {1'b0, rec_w}) &&
      (out_count + out_inflight < OUT_DEPTH);
  wire out_pop = rec_out_valid && rec_out_ready;

  // R RAM ports
  reg r_wr_en;
  reg [R_ADDR_W-1:0] r_wr_addr;
  reg [DWORD-1:0] r_wr_data;
  wire r_rd_en = horner_issue || ((rec_state == ST_TOP_READ) && (top_read_count < 2'd2)) ||
      final_event;
  wire [R_ADDR_W-1:0] r_rd_addr = (rec_state == ST_HORNER) ? horner_cycle[R_ADDR_W-1:0] :
      (rec_state == ST_TOP_READ) ? top_index + {{(R_ADDR_W - 1) {1'b0}}, top_read_count[0]} :
      final_count[R_ADDR_W-1:0];

  sjp_ram_1r1w #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .DEPTH(R_DEPTH),
      .WIDTH(DWORD),
      .ADDRESS_BITS(R_ADDR_W)
  ) u_value_ram (
      .clk(clk),
      .wr_en(r_wr_en),
      .wr_addr(r_wr_addr),
      .wr_data(r_wr_data),
      .rd_en(r_rd_en),
      .rd_addr(r_rd_addr),
      .rd_data(rec_r_rd_data)
  );

  assign rec_digit_rd_en   = horner_issue && (horner_cycle == {CH_W{1'b0}});
  assign rec_digit_rd_addr = horner_channel[CA_W-1:0];

  // result buffer: {X - qN, X - (q+1)N} per word
  reg b_wr_en;
  reg [B_ADDR_W-1:0] b_wr_addr;
  reg [2*DWORD-1:0] b_wr_data;
  wire [2*DWORD-1:0] b_rd_data;

  sjp_ram_1r1w #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .DEPTH(OPERAND_WORDS),
      .WIDTH(2 * DWORD),
      .ADDRESS_BITS(B_ADDR_W)
  ) u_result_ram (
      .clk(clk),
      .wr_en(b_wr_en),
      .wr_addr(b_wr_addr),
      .wr_data(b_wr_data),
      .rd_en(out_issue),
      .rd_addr(out_issued[B_ADDR_W-1:0]),
      .rd_data(b_rd_data)
  );

  // main sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_state <= ST_IDLE;
      horner_channel <= {CH_W{1'b0}};
      horner_length <= {CH_W{1'b0}};
      horner_cycle <= {CH_W{1'b0}};
      settle_count <= 4'd0;
      top_read_count <= 2'd0;
      divide_count <= 4'd0;
      divide_shifted <= {(XTOP_BITS + 2) {1'b0}};
      divide_remainder <= {(XTOP_BITS + 1) {1'b0}};
      divide_quotient <= {Q_BITS{1'b0}};
      top_low_word <= {DWORD{1'b0}};
      final_count <= {(WORDS_W + 1) {1'b0}};
      final_tail_sent <= 1'b0;
      out_issued <= {(WORDS_W + 1) {1'b0}};
      rec_ks_issued <= {(WORDS_W + 1) {1'b0}};
      rec_ks_received <= {(WORDS_W + 1) {1'b0}};
    end else begin
      if (rec_ks_accept) rec_ks_issued <= rec_ks_issued + 1'b1;
      if (rec_ks_rsp_valid) rec_ks_received <= rec_ks_received + 1'b1;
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
            if ((settle_count >= STEP_GAP) && (rec_scan_state == SC_DONE)) begin
              rec_state <= ST_TOP_READ;
              top_read_count <= 2'd0;
            end
          end
          ST_TOP_READ: begin
            top_read_count <= top_read_count + 2'd1;
            if (top_read_count == 2'd2) top_low_word <= rec_r_rd_data;
            if (top_read_count == 2'd3) begin
              rec_state <= ST_DIVIDE;
              divide_remainder <= {1'b0, top_window_bits};
              divide_quotient <= {Q_BITS{1'b0}};
              divide_count <= Q_BITS - 1;
              divide_shifted <= {{(XTOP_BITS + 2 - D_W) {1'b0}}, scan_divisor} << (Q_BITS - 1);
            end
          end
          ST_DIVIDE: begin
            if (!divide_trial[XTOP_BITS+1]) divide_remainder <= divide_trial[XTOP_BITS:0];
            divide_quotient <= {divide_quotient[Q_BITS-2:0], !divide_trial[XTOP_BITS+1]};
            divide_count <= divide_count - 4'd1;
            divide_shifted <= divide_shifted >> 1;
            if (divide_count == 4'd0) begin
              rec_state <= ST_FINAL;
              final_count <= {(WORDS_W + 1) {1'b0}};
              final_tail_sent <= 1'b0;
              rec_ks_issued <= {(WORDS_W + 1) {1'b0}};
              rec_ks_received <= {(WORDS_W + 1) {1'b0}};
            end
          end
          ST_FINAL: begin
            if (final_event) final_count <= final_count + 1'b1;
            if (final_tail) final_tail_sent <= 1'b1;
            if (final_done) begin
              rec_state  <= ST_OUTPUT;
              out_issued <= {(WORDS_W + 1) {1'b0}};
            end
          end
          ST_OUTPUT: begin
            if (out_issue) out_issued <= out_issued + 1'b1;
            if ((out_issued == {1'b0, rec_w}) && (out_count == 3'd0) && (out_inflight == 3'd0))
              rec_state <= ST_IDLE;
          end
          default: rec_state <= ST_IDLE;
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
  reg [31:0] horner_previous_high;
  reg [13:0] horner_carry;

  // carry into the next word
  // The carry loop is too slow through a 78-bit add. Only the low 14 bits see
  // the carry itself, and the bits above move by at most one, so the top part
  // is picked from two flags of the middle bits.
  wire [13:0] horner_carry_in_h7 = horner_first_h7 ? 14'd0 : horner_carry;
  wire [15:0] horner_low_sum_h7 = {2'b00, horner_difference_h7[13:0]} +
      {{2{horner_carry_in_h7[13]}}, horner_carry_in_h7};
  wire [49:0] horner_middle_h7 = horner_difference_h7[63:14] +
      {{48{horner_low_sum_h7[15]}}, horner_low_sum_h7[15:14]};
  wire horner_middle_ones_h7 = &horner_difference_h7[63:14];
  wire horner_middle_zero_h7 = ~|horner_difference_h7[63:14];
  wire [13:0] horner_top_h7 = horner_difference_h7[77:64];
  wire [13:0] horner_carry_next_h7 =
      (horner_low_sum_h7[15] && horner_middle_zero_h7) ? horner_top_h7 - 14'd1 :
      ((horner_low_sum_h7[15:14] == 2'b01) && horner_middle_ones_h7) ? horner_top_h7 + 14'd1 :
      horner_top_h7;
  wire [77:0] horner_sum_h7 = {horner_carry_next_h7, horner_middle_h7, horner_low_sum_h7[13:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horner_valid_h1 <= 1'b0;
      horner_valid_h2 <= 1'b0;
      horner_valid_h3 <= 1'b0;
      horner_valid_h4 <= 1'b0;
      horner_valid_h5 <= 1'b0;
      horner_valid_h6 <= 1'b0;
      horner_valid_h7 <= 1'b0;
      r_wr_en <= 1'b0;
    end else begin
      horner_valid_h1 <= horner_issue;
      horner_valid_h2 <= horner_valid_h1;
      horner_valid_h3 <= horner_valid_h2;
      horner_valid_h4 <= horner_valid_h3;
      horner_valid_h5 <= horner_valid_h4;
      horner_valid_h6 <= horner_valid_h5;
      horner_valid_h7 <= horner_valid_h6;
      r_wr_en <= horner_valid_h7;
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
    if (horner_valid_h7) horner_carry <= horner_sum_h7[77:64];
    r_wr_addr <= horner_addr_h7;
    r_wr_data <= horner_sum_h7[DWORD-1:0];
  end

  // final pass pipeline
  reg final_valid_g1;
  reg final_tail_g1;
  reg [B_ADDR_W-1:0] final_index_g1;
  reg [DWORD-1:0] final_n_g1;
  reg final_valid_g2;
  reg final_tail_g2;
  reg [B_ADDR_W-1:0] final_index_g2;
  reg [DWORD-1:0] final_n_g2;
  reg final_valid_g3;
  reg final_tail_g3;
  reg final_first_g3;
  reg [B_ADDR_W-1:0] final_index_g3;
  reg [DWORD-1:0] final_n_g3;
  reg [DWORD-1:0] final_x_g3;
  reg [39:0] final_multiple_low_g3;
  reg [39:0] final_multiple_high_g3;
  reg final_valid_g4;
  reg final_tail_g4;
  reg final_first_g4;
  reg [B_ADDR_W-1:0] final_index_g4;
  reg [DWORD-1:0] final_n_g4;
  reg [DWORD-1:0] final_x_g4;
  reg [71:0] final_multiple_g4;
  reg final_valid_g5;
  reg final_tail_g5;
  reg final_first_g5;
  reg [B_ADDR_W-1:0] final_index_g5;
  reg [DWORD-1:0] final_n_g5;
  reg [73:0] final_low_g5;
  reg final_valid_g6;
  reg final_tail_g6;
  reg final_first_g6;
  reg [B_ADDR_W-1:0] final_index_g6;
  reg [73:0] final_low_g6;
  reg [73:0] final_high_g6;
  reg [9:0] final_low_borrow;
  reg [9:0] final_high_borrow;
  reg final_first_g1;
  reg final_first_g2;

  // borrow into the next word, looked ahead as in the Horner pass
  function [73:0] add_borrow;
    input [73:0] difference;
    input [9:0] borrow;
    reg [11:0] low_sum;
    reg [53:0] middle;
    begin
      low_sum = {2'b00, difference[9:0]} + {{2{borrow[9]}}, borrow};
      middle  = difference[63:10] + {{52{low_sum[11]}}, low_sum[11:10]};
      if (low_sum[11] && (difference[63:10] == {54{1'b0}}))
        add_borrow = {difference[73:64] - 10'd1, middle, low_sum[9:0]};
      else if ((low_sum[11:10] == 2'b01) && (difference[63:10] == {54{1'b1}}))
        add_borrow = {difference[73:64] + 10'd1, middle, low_sum[9:0]};
      else add_borrow = {difference[73:64], middle, low_sum[9:0]};
    end
  endfunction

  wire [73:0] final_low_sum_g6 = add_borrow(
      final_low_g6, final_first_g6 ? 10'd0 : final_low_borrow
  );
  wire [73:0] final_high_sum_g6 = add_borrow(
      final_high_g6, final_first_g6 ? 10'd0 : final_high_borrow
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_g1 <= 1'b0;
      final_valid_g2 <= 1'b0;
      final_valid_g3 <= 1'b0;
      final_valid_g4 <= 1'b0;
      final_valid_g5 <= 1'b0;
      final_valid_g6 <= 1'b0;
      final_done <= 1'b0;
      final_select_high <= 1'b0;
      b_wr_en <= 1'b0;
    end else begin
      final_valid_g1 <= final_event;
      final_valid_g2 <= final_valid_g1;
      final_valid_g3 <= final_valid_g2;
      final_valid_g4 <= final_valid_g3;
      final_valid_g5 <= final_valid_g4;
      final_valid_g6 <= final_valid_g5;
      b_wr_en <= final_valid_g6 && !final_tail_g6;
      if (rec_state != ST_FINAL) final_done <= 1'b0;
      else if (final_valid_g6 && final_tail_g6) begin
        final_done <= 1'b1;
        final_select_high <= !final_high_sum_g6[73];
      end
    end
  end

  always @(posedge clk) begin
    final_tail_g1 <= final_tail;
    final_first_g1 <= (final_count == {(WORDS_W + 1) {1'b0}});
    final_index_g1 <= final_count[B_ADDR_W-1:0];
    final_n_g1 <= final_tail ? {DWORD{1'b0}} : rec_ks_rsp_data;

    final_tail_g2 <= final_tail_g1;
    final_first_g2 <= final_first_g1;
    final_index_g2 <= final_index_g1;
    final_n_g2 <= final_n_g1;

    final_tail_g3 <= final_tail_g2;
    final_first_g3 <= final_first_g2;
    final_index_g3 <= final_index_g2;
    final_n_g3 <= final_n_g2;
    final_x_g3 <= rec_r_rd_data;
    final_multiple_low_g3 <= {8'd0, final_n_g2[31:0]} * {32'd0, divide_quotient};
    final_multiple_high_g3 <= {8'd0, final_n_g2[63:32]} * {32'd0, divide_quotient};

    final_tail_g4 <= final_tail_g3;
    final_first_g4 <= final_first_g3;
    final_index_g4 <= final_index_g3;
    final_n_g4 <= final_n_g3;
    final_x_g4 <= final_x_g3;
    final_multiple_g4 <= {32'd0, final_multiple_low_g3} + {final_multiple_high_g3, 32'd0};

    final_tail_g5 <= final_tail_g4;
    final_first_g5 <= final_first_g4;
    final_index_g5 <= final_index_g4;
    final_n_g5 <= final_n_g4;
    final_low_g5 <= {10'd0, final_x_g4} - {2'b00, final_multiple_g4};

    final_tail_g6 <= final_tail_g5;
    final_first_g6 <= final_first_g5;
    final_index_g6 <= final_index_g5;
    final_low_g6 <= final_low_g5;
    final_high_g6 <= final_low_g5 - {10'd0, final_n_g5};

    if (final_valid_g6) begin
      final_low_borrow  <= final_low_sum_g6[73:64];
      final_high_borrow <= final_high_sum_g6[73:64];
    end
    b_wr_addr <= final_index_g6;
    b_wr_data <= {final_low_sum_g6[DWORD-1:0], final_high_sum_g6[DWORD-1:0]};
  end

  // output FIFO
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_read_s1 <= 1'b0;
      out_read_s2 <= 1'b0;
      out_count <= 3'd0;
      out_head <= 2'd0;
      out_tail <= 2'd0;
    end else begin
      out_read_s1 <= out_issue;
      out_read_s2 <= out_read_s1;
      if (out_read_s2) out_tail <= out_tail + 2'd1;
      if (out_pop) out_head <= out_head + 2'd1;
      if (out_read_s2 && !out_pop) out_count <= out_count + 3'd1;
      else if (!out_read_s2 && out_pop) out_count <= out_count - 3'd1;
    end
  end

  always @(posedge clk) begin
    if (out_read_s2)
      out_fifo[out_tail] <= final_select_high ? b_rd_data[DWORD-1:0] : b_rd_data[2*DWORD-1:DWORD];
  end

  assign rec_out_valid = (out_count != 3'd0);
  assign rec_out_data = out_fifo[out_head];
  assign rec_result_ready = (rec_state == ST_OUTPUT);
  assign rec_busy = (rec_state != ST_IDLE) || (rec_scan_state == SC_READ) || rec_ks_held ||
      (rec_scan_state == SC_NORMALIZE) || (rec_ks_pending != 4'd0) || horner_valid_h1 ||
      horner_valid_h2 || horner_valid_h3 || horner_valid_h4 || horner_valid_h5 || horner_valid_h6 ||
      horner_valid_h7 || r_wr_en || final_valid_g1 ||
      final_valid_g2 || final_valid_g3 || final_valid_g4 || final_valid_g5 ||
      final_valid_g6 || b_wr_en;

endmodule
