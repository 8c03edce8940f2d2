// Key blob fetch for a load: one AXI read request at a time, every beat written
// into the key store through a one-word holding register. We keep and check the
// header fields and e, look at N and at the primes as they pass, and write the
// constant 2^(S/2) while the private fields stream in. On stop the request is
// still completed, but returning beats are dropped and nothing more is written.
module sjp_keysetup_fetch (
    clk,
    rst_n,
    ft_start,
    ft_kind,
    ft_blob_addr,
    ft_ks_base,
    ft_key_words,
    ft_stop,
    ft_done,
    ft_quiet,
    ft_bus_error,
    ft_fault,
    ft_size_bits,
    ft_ebits,
    ft_e,
    ft_header_ok,
    ft_private,
    ft_size_class,
    ft_half_class,
    ft_n_odd,
    ft_n_above_one,
    ft_primes_ok,
    ft_p_low,
    ft_q_low,
    ft_qinv_low,
    rd_req_valid,
    rd_req_addr,
    rd_req_words,
    rd_req_ready,
    rd_data_valid,
    rd_data,
    rd_data_last,
    rd_data_error,
    rd_data_ready,
    ks_req_valid,
    ks_req_write,
    ks_req_addr,
    ks_req_wdata,
    ks_req_ready
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] FETCH_HEADER = 2'd0;
  localparam [1:0] FETCH_BODY = 2'd1;
  localparam [1:0] FETCH_PRIVATE = 2'd2;
  localparam [1:0] FETCH_UNUSED = 2'd3;

  input clk;
  input rst_n;

  input ft_start;
  input [1:0] ft_kind;
  input [31:0] ft_blob_addr;
  input [KS_ADDR_W-1:0] ft_ks_base;
  input [WORDS_W-1:0] ft_key_words;
  input ft_stop;
  output reg ft_done;
  output ft_quiet;
  output reg ft_bus_error;
  output reg ft_fault;
  output reg [15:0] ft_size_bits;
  output reg [7:0] ft_ebits;
  output reg [63:0] ft_e;
  output ft_header_ok;
  output ft_private;
  output [CLASS_W-1:0] ft_size_class;
  output [CLASS_W-1:0] ft_half_class;
  output reg ft_n_odd;
  output reg ft_n_above_one;
  output ft_primes_ok;
  output reg [31:0] ft_p_low;
  output reg [31:0] ft_q_low;
  output reg [31:0] ft_qinv_low;

  output reg rd_req_valid;
  output reg [31:0] rd_req_addr;
  output reg [WORDS_W:0] rd_req_words;
  input rd_req_ready;
  input rd_data_valid;
  input [63:0] rd_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // beats are counted, so the last flag is not needed
  input rd_data_last;
  /* verilator lint_on UNUSEDSIGNAL */
  input rd_data_error;
  output rd_data_ready;

  output ks_req_valid;
  output ks_req_write;
  output [KS_ADDR_W-1:0] ks_req_addr;
  output [63:0] ks_req_wdata;
  input ks_req_ready;

  localparam BEAT_W = WORDS_W + 1;
  localparam CLASS_SHIFT = $clog2(32 * LANES);
  localparam [15:0] MIN_BITS = 16'd1024;

  // private fields in blob order
  localparam [2:0] FIELD_P = 3'd0;
  localparam [2:0] FIELD_Q = 3'd1;
  localparam [2:0] FIELD_QINV = 3'd4;

  reg active;
  reg [1:0] kind;
  reg [BEAT_W-1:0] beat;
  reg [BEAT_W-1:0] beats_left;
  reg hold_valid;
  reg [KS_ADDR_W-1:0] hold_addr;
  reg [63:0] hold_data;
  reg [7:0] key_type;

  // position in the private fields
  reg [2:0] field;
  reg [WORDS_W-1:0] field_offset;
  reg [KS_ADDR_W-1:0] field_addr;
  reg p_odd;
  reg p_top;
  reg q_odd;
  reg q_top;

  // writer of 2^(S/2), S/128 zero words and then the word 1
  reg t_busy;
  reg [WORDS_W-1:0] t_offset;

  wire req_accept = rd_req_valid && rd_req_ready;
  wire beat_accept = rd_data_valid && rd_data_ready;
  wire ks_accept = ks_req_valid && ks_req_ready;
  wire beat_in_n = (beat < {1'b0, ft_key_words});
  wire [KS_ADDR_W-1:0] beat_offset = {{(KS_ADDR_W - BEAT_W) {1'b0}}, beat};
  wire [KS_ADDR_W-1:0] key_words_offset = {{(KS_ADDR_W - WORDS_W) {1'b0}}, ft_key_words};
  wire [WORDS_W-1:0] half_words = {1'b0, ft_key_words[WORDS_W-1:1]};
  wire field_last_word = (field_offset == half_words - 1'b1);
  wire t_last = (t_offset == half_words);

  // The private fields follow R2 and are fetched on their own, so that a
  // request stays within the length field.
  reg [31:0] fetch_addr;
  reg [WORDS_W:0] fetch_words;

  always @(*) begin
    case (ft_kind)
      FETCH_BODY: begin
        fetch_addr  = ft_blob_addr + 32'd16;
        fetch_words = {ft_key_words, 1'b0};
      end
      FETCH_PRIVATE: begin
        fetch_addr  = ft_blob_addr + 32'd16 + {21'd0, ft_key_words, 4'd0};
        fetch_words = {1'b0, half_words} * 3'd7;
      end
      default: begin
        fetch_addr  = ft_blob_addr;
        fetch_words = 8'd2;
      end
    endcase
  end

  assign ft_quiet = !rd_req_valid && (beats_left == {BEAT_W{1'b0}}) && !hold_valid && !t_busy;

  // header checks
  wire [6:0] e_shift = ft_ebits[6:0] - 7'd1;
  wire [63:0] e_top = ft_e >> e_shift;
  wire size_ok = (ft_size_bits[8:0] == 9'd0) && (ft_size_bits >= MIN_BITS) &&
      (ft_size_bits <= MAX_BITS[15:0]);
  wire ebits_ok = (ft_ebits != 8'd0) && (ft_ebits <= 8'd64) && (e_top == 64'd1);
  wire type_ok = (key_type == KEY_TYPE_PUBLIC) || (key_type == KEY_TYPE_PRIVATE);
  assign ft_header_ok = size_ok && type_ok && ebits_ok;
  assign ft_private   = (key_type == KEY_TYPE_PRIVATE);
  assign ft_primes_ok = p_odd && p_top && q_odd && q_top;

  // classes of S and S/2 bits, rounded up
  /* verilator lint_off UNUSEDSIGNAL */
  // only the bits of the rounded-up quotients are taken
  wire [15:0] class_round = ft_size_bits + (16'd32 * LANES[15:0]) - 16'd1;
  wire [15:0] half_round = {1'b0, ft_size_bits[15:1]} + (16'd32 * LANES[15:0]) - 16'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  assign ft_size_class = class_round[CLASS_SHIFT+:CLASS_W];
  assign ft_half_class = half_round[CLASS_SHIFT+:CLASS_W];

  // Key store writes stop at once on a stop. Blob words go ahead of 2^(S/2).
  wire t_write = t_busy && !hold_valid;
  assign ks_req_valid = (hold_valid || t_busy) && !ft_stop;
  assign ks_req_write = 1'b1;
  assign ks_req_addr = hold_valid ? hold_addr :
      KS_T_BASE[KS_ADDR_W-1:0] + {{(KS_ADDR_W - WORDS_W) {1'b0}}, t_offset};
  assign ks_req_wdata = hold_valid ? hold_data : {63'd0, t_last};
  assign rd_data_ready = !hold_valid || ft_stop;

  // request and beat count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      kind <= FETCH_HEADER;
      rd_req_valid <= 1'b0;
      rd_req_addr <= 32'd0;
      rd_req_words <= {BEAT_W{1'b0}};
      beats_left <= {BEAT_W{1'b0}};
      ft_done <= 1'b0;
      t_busy <= 1'b0;
      t_offset <= {WORDS_W{1'b0}};
    end else begin
      ft_done <= 1'b0;
      if (ft_start) begin
        active <= 1'b1;
        kind <= ft_kind;
        rd_req_valid <= 1'b1;
        rd_req_addr <= fetch_addr;
        rd_req_words <= fetch_words;
      end
      if (req_accept) rd_req_valid <= 1'b0;
      beats_left <= beats_left + (req_accept ? rd_req_words : {BEAT_W{1'b0}}) -
          (beat_accept ? {{(BEAT_W - 1) {1'b0}}, 1'b1} : {BEAT_W{1'b0}});
      if (active && !ft_start && ft_quiet) begin
        active  <= 1'b0;
        ft_done <= 1'b1;
      end

      if (ft_start && ft_kind == FETCH_PRIVATE) begin
        t_busy   <= 1'b1;
        t_offset <= {WORDS_W{1'b0}};
      end else if (ft_stop) begin
        t_busy <= 1'b0;
      end else if (t_write && ks_req_ready) begin
        t_offset <= t_offset + 1'b1;
        if (t_last) t_busy <= 1'b0;
      end
    end
  end

  // holding register, header fields and field checks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= {BEAT_W{1'b0}};
      hold_valid <= 1'b0;
      hold_addr <= {KS_ADDR_W{1'b0}};
      hold_data <= 64'd0;
      ft_bus_error <= 1'b0;
      ft_fault <= 1'b0;
      ft_size_bits <= 16'd0;
      key_type <= 8'd0;
      ft_ebits <= 8'd0;
      ft_e <= 64'd0;
      ft_n_odd <= 1'b0;
      ft_n_above_one <= 1'b0;
      field <= FIELD_P;
      field_offset <= {WORDS_W{1'b0}};
      field_addr <= {KS_ADDR_W{1'b0}};
      p_odd <= 1'b0;
      p_top <= 1'b0;
      q_odd <= 1'b0;
      q_top <= 1'b0;
      ft_p_low <= 32'd0;
      ft_q_low <= 32'd0;
      ft_qinv_low <= 32'd0;
    end else begin
      if (ft_start) begin
        beat <= {BEAT_W{1'b0}};
        ft_bus_error <= 1'b0;
        ft_fault <= 1'b0;
        if (ft_kind == FETCH_BODY) begin
          ft_n_odd <= 1'b0;
          ft_n_above_one <= 1'b0;
        end
        if (ft_kind == FETCH_PRIVATE) begin
          field <= FIELD_P;
          field_offset <= {WORDS_W{1'b0}};
          field_addr <= ft_ks_base + KS_P[KS_ADDR_W-1:0];
          p_odd <= 1'b0;
          p_top <= 1'b0;
          q_odd <= 1'b0;
          q_top <= 1'b0;
        end
      end
      if (ft_stop || (ks_accept && hold_valid)) hold_valid <= 1'b0;

      if (beat_accept) begin
        beat <= beat + 1'b1;
        if (rd_data_error) ft_bus_error <= 1'b1;
        if (!ft_stop) begin
          hold_valid <= 1'b1;
          hold_data  <= rd_data;
          case (kind)
            FETCH_HEADER: begin
              hold_addr <= ft_ks_base + KS_HEADER[KS_ADDR_W-1:0] + beat_offset;
              if (beat == {BEAT_W{1'b0}}) begin
                ft_size_bits <= rd_data[15:0];
                key_type <= rd_data[23:16];
                ft_ebits <= rd_data[39:32];
              end else begin
                ft_e <= rd_data;
              end
            end

            FETCH_BODY: begin
              if (beat_in_n) begin
                hold_addr <= ft_ks_base + KS_N[KS_ADDR_W-1:0] + beat_offset;
                if (beat == {BEAT_W{1'b0}}) begin
                  ft_n_odd <= rd_data[0];
                  if (rd_data[63:1] != 63'd0) ft_n_above_one <= 1'b1;
                end else if (rd_data != 64'd0) begin
                  ft_n_above_one <= 1'b1;
                end
              end else begin
                hold_addr <= ft_ks_base + KS_R2[KS_ADDR_W-1:0] + beat_offset - key_words_offset;
              end
            end

            // The fourth kind can only come from a fault. We write the beat
            // nowhere and report the fault, so the load ends as invalid.
            FETCH_UNUSED: begin
              hold_valid <= 1'b0;
              ft_fault   <= 1'b1;
            end

            // p and q are odd with the top bit S/2 - 1 set, which is bit 63 of their last word
            default: begin
              hold_addr <= field_addr + {{(KS_ADDR_W - WORDS_W) {1'b0}}, field_offset};
              if (field_last_word) begin
                field_offset <= {WORDS_W{1'b0}};
                field <= field + 3'd1;
                field_addr <= field_addr + HALF_WORDS[KS_ADDR_W-1:0];
              end else begin
                field_offset <= field_offset + 1'b1;
              end
              if (field_offset == {WORDS_W{1'b0}}) begin
                if (field == FIELD_P) begin
                  p_odd <= rd_data[0];
                  ft_p_low <= rd_data[31:0];
                end
                if (field == FIELD_Q) begin
                  q_odd <= rd_data[0];
                  ft_q_low <= rd_data[31:0];
                end
                if (field == FIELD_QINV) ft_qinv_low <= rd_data[31:0];
              end
              if (field_last_word) begin
                if (field == FIELD_P) p_top <= rd_data[63];
                if (field == FIELD_Q) q_top <= rd_data[63];
              end
            end
          endcase
        end
      end
    end
  end

endmodule
