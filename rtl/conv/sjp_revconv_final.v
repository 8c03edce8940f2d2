// Final reduction of the reverse converter. With the quotient estimate q from
// the reconstruction, one pass over the words of X and N forms X - q*N and
// X - (q+1)*N together, 64 bits per cycle, with a signed borrow from word to
// word. The pair waits in the result buffer until the sign of the second is
// known at the top word, then the chosen words stream out through a small
// FIFO. An exact pass takes every word of N as zero, so X goes through as is.
module sjp_revconv_final #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    clk,
    rst_n,
    fin_words,
    fin_quotient,
    fin_clear,
    fin_exact,
    fin_pass,
    fin_abort,
    fin_sweep_en,
    fin_sweep_addr,
    fin_rsp_valid,
    fin_rsp_all,
    fin_n_data,
    fin_x_data,
    fin_read_en,
    fin_read_addr,
    fin_done,
    fin_output,
    fin_finished,
    fin_busy,
    fin_out_valid,
    fin_out_data,
    fin_out_ready
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CH_W = 8;
  localparam DWORD = 64;
  localparam R_DEPTH = (K_MAX + 1) / 2;
  localparam R_ADDR_W = $clog2(R_DEPTH);
  localparam B_ADDR_W = $clog2(OPERAND_WORDS);
  localparam Q_BITS = 8;
  localparam OUT_DEPTH = 4;

  input clk;
  input rst_n;
  input [WORDS_W-1:0] fin_words;
  input [Q_BITS-1:0] fin_quotient;
  input fin_clear;
  input fin_exact;
  input fin_pass;
  input fin_abort;
  input fin_sweep_en;
  input [CH_W-1:0] fin_sweep_addr;
  input fin_rsp_valid;
  input fin_rsp_all;
  input [DWORD-1:0] fin_n_data;
  input [DWORD-1:0] fin_x_data;
  output fin_read_en;
  output [R_ADDR_W-1:0] fin_read_addr;
  output reg fin_done;
  input fin_output;
  output fin_finished;
  output fin_busy;
  output fin_out_valid;
  output [DWORD-1:0] fin_out_data;
  input fin_out_ready;

  // pass control: one event per word of N, and one more for the top word of X
  reg [WORDS_W:0] final_count;
  reg final_tail_sent;
  reg final_select_high;
  wire final_response = fin_pass && fin_rsp_valid;
  wire final_tail = fin_pass && !fin_abort && !final_tail_sent && fin_rsp_all;
  wire final_event = final_response || final_tail;

  assign fin_read_en   = final_event;
  assign fin_read_addr = final_count[R_ADDR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_count <= {(WORDS_W + 1) {1'b0}};
      final_tail_sent <= 1'b0;
    end else if (fin_clear) begin
      final_count <= {(WORDS_W + 1) {1'b0}};
      final_tail_sent <= 1'b0;
    end else if (fin_pass && !fin_abort) begin
      if (final_event) final_count <= final_count + 1'b1;
      if (final_tail) final_tail_sent <= 1'b1;
    end
  end

  // output stream
  reg [WORDS_W:0] out_issued;
  reg [2:0] out_count;
  reg [1:0] out_head;
  reg [1:0] out_tail;
  reg out_read_s1;
  reg out_read_s2;
  reg [OUT_DEPTH-1:0] out_write_s2;
  reg [DWORD-1:0] out_fifo[0:OUT_DEPTH-1];
  wire [2:0] out_inflight = {2'b00, out_read_s1} + {2'b00, out_read_s2};
  // No read starts in an abort, so an abort in the first output cycle
  // leaves nothing behind in the FIFO.
  wire out_issue = fin_output && !fin_abort && (out_issued < {1'b0, fin_words}) &&
      (out_count + out_inflight < OUT_DEPTH);
  wire out_pop = fin_out_valid && fin_out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_issued <= {(WORDS_W + 1) {1'b0}};
    else if (fin_done && fin_pass && !fin_abort) out_issued <= {(WORDS_W + 1) {1'b0}};
    else if (out_issue) out_issued <= out_issued + 1'b1;
  end

  assign fin_finished = (out_issued == {1'b0, fin_words}) && (out_count == 3'd0) &&
      (out_inflight == 3'd0);

  // result buffer: {X - qN, X - (q+1)N} per word
  reg b_wr_en;
  reg [B_ADDR_W-1:0] b_wr_addr;
  reg [2*DWORD-1:0] b_wr_data;
  wire [2*DWORD-1:0] b_rd_data;

  // Each word is zeroed in the cycle after the output reads it, and the sweep
  // of an aborted conversion zeroes the rest.
  reg out_clear;
  reg [B_ADDR_W-1:0] out_clear_addr;
  wire b_sweep = fin_sweep_en && (fin_sweep_addr < OPERAND_WORDS[CH_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_clear <= 1'b0;
    else out_clear <= out_issue;
  end

  always @(posedge clk) out_clear_addr <= out_issued[B_ADDR_W-1:0];

  sjp_ram_1r1w #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .DEPTH(OPERAND_WORDS),
      .WIDTH(2 * DWORD),
      .ADDRESS_BITS(B_ADDR_W)
  ) u_result_ram (
      .clk(clk),
      .wr_en(b_wr_en || out_clear || b_sweep),
      .wr_addr(b_wr_en ? b_wr_addr : b_sweep ? fin_sweep_addr[B_ADDR_W-1:0] : out_clear_addr),
      .wr_data(b_wr_en ? b_wr_data : {(2 * DWORD) {1'b0}}),
      .rd_en(out_issue),
      .rd_addr(out_issued[B_ADDR_W-1:0]),
      .rd_data(b_rd_data)
  );

  // final pass pipeline
  reg final_valid_g1;
  reg final_tail_g1;
  reg [B_ADDR_W-1:0] final_index_g1;
  reg [DWORD-1:0] final_n_g1;
  reg final_valid_g2;
  reg final_tail_g2;
  reg [B_ADDR_W-1:0] final_index_g2;
  reg [DWORD-1:0] final_n_g2;
  reg [4*36-1:0] final_parts_g2;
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
  reg final_valid_g7;
  reg final_tail_g7;
  reg [B_ADDR_W-1:0] final_index_g7;
  reg [1:0] final_low_carry_g7;
  reg [1:0] final_high_carry_g7;
  reg [53:0] final_low_middle_g7;
  reg [53:0] final_high_middle_g7;
  reg [9:0] final_low_bits_g7;
  reg [9:0] final_high_bits_g7;
  reg final_first_g1;
  reg final_first_g2;
  reg final_zero_n_g1;

  // Borrow into the next word. Only the low 10 bits see the borrow itself, and
  // the middle bits move by at most one, so the next borrow is picked from two
  // flags of the middle bits. The middle bits take their carry a stage later
  // from a register, which keeps the carry's fanout out of the borrow loop.
  // The result is {next borrow, carry into the middle bits, low bits}.
  function [21:0] borrow_step;
    input [73:0] difference;
    input [9:0] borrow;
    reg [11:0] low_sum;
    reg [ 9:0] top;
    begin
      low_sum = {2'b00, difference[9:0]} + {{2{borrow[9]}}, borrow};
      if (low_sum[11] && (difference[63:10] == {54{1'b0}})) top = difference[73:64] - 10'd1;
      else if ((low_sum[11:10] == 2'b01) && (difference[63:10] == {54{1'b1}}))
        top = difference[73:64] + 10'd1;
      else top = difference[73:64];
      borrow_step = {top, low_sum};
    end
  endfunction

  wire [DWORD-1:0] final_n_word_g1 = final_zero_n_g1 ? {DWORD{1'b0}} : final_n_g1;
  wire [21:0] final_low_step_g6 = borrow_step(
      final_low_g6, final_first_g6 ? 10'd0 : final_low_borrow
  );
  wire [21:0] final_high_step_g6 = borrow_step(
      final_high_g6, final_first_g6 ? 10'd0 : final_high_borrow
  );
  wire [53:0] final_low_sum_g7 = final_low_middle_g7 +
      {{52{final_low_carry_g7[1]}}, final_low_carry_g7};
  wire [53:0] final_high_sum_g7 = final_high_middle_g7 +
      {{52{final_high_carry_g7[1]}}, final_high_carry_g7};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_g1 <= 1'b0;
      final_valid_g2 <= 1'b0;
      final_valid_g3 <= 1'b0;
      final_valid_g4 <= 1'b0;
      final_valid_g5 <= 1'b0;
      final_valid_g6 <= 1'b0;
      final_valid_g7 <= 1'b0;
      fin_done <= 1'b0;
      final_select_high <= 1'b0;
      b_wr_en <= 1'b0;
    end else begin
      final_valid_g1 <= final_event;
      final_valid_g2 <= final_valid_g1;
      final_valid_g3 <= final_valid_g2;
      final_valid_g4 <= final_valid_g3;
      final_valid_g5 <= final_valid_g4;
      final_valid_g6 <= final_valid_g5;
      final_valid_g7 <= final_valid_g6;
      b_wr_en <= final_valid_g7 && !final_tail_g7;
      if (!fin_pass) fin_done <= 1'b0;
      else if (final_valid_g7 && final_tail_g7) begin
        // the borrows hold the top word's, whose sign is that of the whole
        fin_done <= 1'b1;
        final_select_high <= !final_high_borrow[9];
      end
    end
  end

  always @(posedge clk) begin
    final_tail_g1 <= final_tail;
    final_zero_n_g1 <= final_tail || fin_exact;
    final_first_g1 <= (final_count == {(WORDS_W + 1) {1'b0}});
    final_index_g1 <= final_count[B_ADDR_W-1:0];
    final_n_g1 <= fin_n_data;

    // N has no word at the tail or in an exact pass, and a register of its own
    // selects zero there. The multiple q*N starts here as partial products of
    // 32x4 bits.
    final_tail_g2 <= final_tail_g1;
    final_first_g2 <= final_first_g1;
    final_index_g2 <= final_index_g1;
    final_n_g2 <= final_n_word_g1;
    final_parts_g2 <= {
      {4'd0, final_n_word_g1[63:32]} * {32'd0, fin_quotient[7:4]},
      {4'd0, final_n_word_g1[63:32]} * {32'd0, fin_quotient[3:0]},
      {4'd0, final_n_word_g1[31:0]} * {32'd0, fin_quotient[7:4]},
      {4'd0, final_n_word_g1[31:0]} * {32'd0, fin_quotient[3:0]}
    };

    // the word of X arrives from the value RAM two cycles after the event
    final_tail_g3 <= final_tail_g2;
    final_first_g3 <= final_first_g2;
    final_index_g3 <= final_index_g2;
    final_n_g3 <= final_n_g2;
    final_x_g3 <= fin_x_data;
    final_multiple_low_g3 <= {4'd0, final_parts_g2[0+:36]} + {final_parts_g2[36+:36], 4'd0};
    final_multiple_high_g3 <= {4'd0, final_parts_g2[72+:36]} + {final_parts_g2[108+:36], 4'd0};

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

    // signed borrow into the next word
    if (final_valid_g6) begin
      final_low_borrow  <= final_low_step_g6[21:12];
      final_high_borrow <= final_high_step_g6[21:12];
    end
    final_tail_g7 <= final_tail_g6;
    final_index_g7 <= final_index_g6;
    final_low_carry_g7 <= final_low_step_g6[11:10];
    final_high_carry_g7 <= final_high_step_g6[11:10];
    final_low_bits_g7 <= final_low_step_g6[9:0];
    final_high_bits_g7 <= final_high_step_g6[9:0];
    final_low_middle_g7 <= final_low_g6[63:10];
    final_high_middle_g7 <= final_high_g6[63:10];

    b_wr_addr <= final_index_g7;
    b_wr_data <= {final_low_sum_g7, final_low_bits_g7, final_high_sum_g7, final_high_bits_g7};
  end

  // output FIFO
  // The entry a word lands in is decoded a cycle ahead into one register per
  // entry, so no gate drives the enables of a whole 64-bit entry.
  wire [1:0] out_next_tail = out_tail + {1'b0, out_read_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_read_s1 <= 1'b0;
      out_read_s2 <= 1'b0;
      out_write_s2 <= {OUT_DEPTH{1'b0}};
      out_count <= 3'd0;
      out_head <= 2'd0;
      out_tail <= 2'd0;
    end else begin
      out_read_s1  <= out_issue;
      out_read_s2  <= out_read_s1;
      out_write_s2 <= {{(OUT_DEPTH - 1) {1'b0}}, out_read_s1} << out_next_tail;
      if (out_read_s2) out_tail <= out_tail + 2'd1;
      if (out_pop) out_head <= out_head + 2'd1;
      if (out_read_s2 && !out_pop) out_count <= out_count + 3'd1;
      else if (!out_read_s2 && out_pop) out_count <= out_count - 3'd1;
    end
  end

  wire [DWORD-1:0] out_word = final_select_high ? b_rd_data[DWORD-1:0] : b_rd_data[2*DWORD-1:DWORD];
  integer entry;

  // An entry is zeroed in the cycle after it is taken, so no word of a result
  // stays in the FIFO.
  reg [OUT_DEPTH-1:0] out_zero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_zero <= {OUT_DEPTH{1'b0}};
    else out_zero <= {{(OUT_DEPTH - 1) {1'b0}}, out_pop} << out_head;
  end

  always @(posedge clk) begin
    for (entry = 0; entry < OUT_DEPTH; entry = entry + 1) begin
      if (out_write_s2[entry]) out_fifo[entry] <= out_word;
      else if (out_zero[entry]) out_fifo[entry] <= {DWORD{1'b0}};
    end
  end

  assign fin_out_valid = (out_count != 3'd0);
  assign fin_out_data = out_fifo[out_head];
  // Words in the output FIFO or on their way to it count as busy, so the
  // drain after a fault waits until they are taken out.
  assign fin_busy = final_valid_g1 || final_valid_g2 || final_valid_g3 || final_valid_g4 ||
      final_valid_g5 || final_valid_g6 || final_valid_g7 || b_wr_en || out_read_s1 || out_read_s2 ||
      (out_count != 3'd0);

endmodule
