// Exponent bits of the two CRT ladders. We read dp and dq one 64-bit key
// store word at a time, most significant word first, and shift both by one
// bit per ladder step. Each register has one bit more than a word, so the
// next word can land below the last bit of the current one and is fetched a
// whole step before it is needed.
module sjp_exp_bits (
    clk,
    rst_n,
    bits_start,
    bits_words,
    bits_dp_addr,
    bits_dq_addr,
    bits_shift,
    bits_clear,
    bits_p,
    bits_q,
    bits_p_next,
    bits_q_next,
    bits_valid_next,
    bits_busy,
    ks_req_valid,
    ks_req_addr,
    ks_req_grant,
    ks_rsp_valid,
    ks_rsp_data
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  // Each module uses only part of the shared parameter set.
  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD = 64;
  localparam LEFT_W = 7;

  input clk;
  input rst_n;

  // ladder side
  input bits_start;
  input [WORDS_W-1:0] bits_words;
  input [KS_ADDR_W-1:0] bits_dp_addr;
  input [KS_ADDR_W-1:0] bits_dq_addr;
  input bits_shift;
  input bits_clear;
  output bits_p;
  output bits_q;
  output bits_p_next;
  output bits_q_next;
  output bits_valid_next;
  output bits_busy;

  // key store reads through the controller
  output ks_req_valid;
  output [KS_ADDR_W-1:0] ks_req_addr;
  input ks_req_grant;
  input ks_rsp_valid;
  input [WORD-1:0] ks_rsp_data;

  reg [WORD:0] bits_p_word;
  reg [WORD:0] bits_q_word;
  reg [LEFT_W-1:0] bits_left;
  reg [WORDS_W-1:0] fetch_index;
  reg [WORDS_W-1:0] fetch_count;
  reg need_p;
  reg need_q;
  reg [1:0] pending;
  reg response_q;

  // requests, dp before dq of the same word
  wire grant_p = ks_req_grant && need_p;
  wire grant_q = ks_req_grant && !need_p;
  wire [KS_ADDR_W-1:0] fetch_offset = {{(KS_ADDR_W - WORDS_W) {1'b0}}, fetch_index};

  assign ks_req_valid = need_p || need_q;
  assign ks_req_addr  = (need_p ? bits_dp_addr : bits_dq_addr) + fetch_offset;
  assign bits_busy    = need_p || need_q || (pending != 2'd0);

  // A response lands right below the bits still unused, which are at most
  // one, because a word is fetched only once a single bit of the last one
  // is left and the ladder cannot step past an empty register.
  wire [LEFT_W-1:0] left_shifted = bits_left - {{(LEFT_W - 1) {1'b0}}, bits_shift};
  wire [WORD:0] shifted_p = bits_shift ? {bits_p_word[WORD-1:0], 1'b0} : bits_p_word;
  wire [WORD:0] shifted_q = bits_shift ? {bits_q_word[WORD-1:0], 1'b0} : bits_q_word;
  wire [WORD:0] arriving = left_shifted[0] ? {1'b0, ks_rsp_data} : {ks_rsp_data, 1'b0};
  wire arrive_p = ks_rsp_valid && !response_q;
  wire arrive_q = ks_rsp_valid && response_q;

  reg [WORD:0] p_next;
  reg [WORD:0] q_next;
  reg [LEFT_W-1:0] left_next;
  reg refill;

  always @(*) begin
    p_next = arrive_p ? (shifted_p | arriving) : shifted_p;
    q_next = arrive_q ? (shifted_q | arriving) : shifted_q;
    left_next = arrive_q ? left_shifted + 7'd64 : left_shifted;
    refill = bits_shift && (left_shifted == 7'd1) && (fetch_count != {WORDS_W{1'b0}});
    if (bits_clear) begin
      p_next = {(WORD + 1) {1'b0}};
      q_next = {(WORD + 1) {1'b0}};
      left_next = {LEFT_W{1'b0}};
    end
  end

  assign bits_p = bits_p_word[WORD];
  assign bits_q = bits_q_word[WORD];
  assign bits_p_next = p_next[WORD];
  assign bits_q_next = q_next[WORD];
  assign bits_valid_next = (left_next != {LEFT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits_p_word <= {(WORD + 1) {1'b0}};
      bits_q_word <= {(WORD + 1) {1'b0}};
      bits_left <= {LEFT_W{1'b0}};
      fetch_index <= {WORDS_W{1'b0}};
      fetch_count <= {WORDS_W{1'b0}};
      need_p <= 1'b0;
      need_q <= 1'b0;
      pending <= 2'd0;
      response_q <= 1'b0;
    end else begin
      bits_p_word <= p_next;
      bits_q_word <= q_next;
      bits_left <= left_next;
      pending <= pending + {1'b0, ks_req_grant} - {1'b0, ks_rsp_valid};
      if (ks_rsp_valid) response_q <= !response_q;

      if (bits_start) begin
        fetch_index <= bits_words - 1'b1;
        fetch_count <= bits_words;
        need_p <= 1'b1;
        need_q <= 1'b1;
        response_q <= 1'b0;
      end else if (bits_clear) begin
        fetch_count <= {WORDS_W{1'b0}};
      end else begin
        if (grant_p) need_p <= 1'b0;
        if (grant_q) begin
          need_q <= 1'b0;
          fetch_index <= fetch_index - 1'b1;
          fetch_count <= fetch_count - 1'b1;
        end
        if (refill) begin
          need_p <= 1'b1;
          need_q <= 1'b1;
        end
      end
    end
  end

endmodule
