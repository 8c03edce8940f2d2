// Key blob fetch for a load: one AXI read request, every beat written into the
// key store through a one-word holding register. We keep and check the header
// fields and e of the header request, and look at N as it passes. On stop the
// request is still completed, but returning beats are dropped and nothing more
// is written.
module sjp_keysetup_fetch (
    clk,
    rst_n,
    ft_start,
    ft_body,
    ft_addr,
    ft_words,
    ft_ks_base,
    ft_key_words,
    ft_stop,
    ft_done,
    ft_quiet,
    ft_bus_error,
    ft_size_bits,
    ft_ebits,
    ft_e,
    ft_header_ok,
    ft_size_class,
    ft_n_odd,
    ft_n_above_one,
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

  input clk;
  input rst_n;

  input ft_start;
  input ft_body;
  input [31:0] ft_addr;
  input [WORDS_W:0] ft_words;
  input [KS_ADDR_W-1:0] ft_ks_base;
  input [WORDS_W-1:0] ft_key_words;
  input ft_stop;
  output reg ft_done;
  output ft_quiet;
  output reg ft_bus_error;
  output reg [15:0] ft_size_bits;
  output reg [7:0] ft_ebits;
  output reg [63:0] ft_e;
  output ft_header_ok;
  output [CLASS_W-1:0] ft_size_class;
  output reg ft_n_odd;
  output reg ft_n_above_one;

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

  reg active;
  reg body;
  reg [BEAT_W-1:0] beat;
  reg [BEAT_W-1:0] beats_left;
  reg hold_valid;
  reg [KS_ADDR_W-1:0] hold_addr;
  reg [63:0] hold_data;
  reg [7:0] key_type;

  wire req_accept = rd_req_valid && rd_req_ready;
  wire beat_accept = rd_data_valid && rd_data_ready;
  wire ks_accept = ks_req_valid && ks_req_ready;
  wire beat_in_n = (beat < {1'b0, ft_key_words});
  wire [KS_ADDR_W-1:0] beat_offset = {{(KS_ADDR_W - BEAT_W) {1'b0}}, beat};
  wire [KS_ADDR_W-1:0] key_words_offset = {{(KS_ADDR_W - WORDS_W) {1'b0}}, ft_key_words};

  assign ft_quiet = !rd_req_valid && (beats_left == {BEAT_W{1'b0}}) && !hold_valid;

  // header checks
  wire [6:0] e_shift = ft_ebits[6:0] - 7'd1;
  wire [63:0] e_top = ft_e >> e_shift;
  wire size_ok = (ft_size_bits[8:0] == 9'd0) && (ft_size_bits >= MIN_BITS) &&
      (ft_size_bits <= MAX_BITS[15:0]);
  wire ebits_ok = (ft_ebits != 8'd0) && (ft_ebits <= 8'd64) && (e_top == 64'd1);
  assign ft_header_ok = size_ok && (key_type == KEY_TYPE_PUBLIC) && ebits_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the bits of the rounded-up quotient are taken
  wire [15:0] class_round = ft_size_bits + (16'd32 * LANES[15:0]) - 16'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  assign ft_size_class = class_round[CLASS_SHIFT+:CLASS_W];

  // key store writes, blocked at once on stop
  assign ks_req_valid  = hold_valid && !ft_stop;
  assign ks_req_write  = 1'b1;
  assign ks_req_addr   = hold_addr;
  assign ks_req_wdata  = hold_data;
  assign rd_data_ready = !hold_valid || ft_stop;

  // request and beat count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      body <= 1'b0;
      rd_req_valid <= 1'b0;
      rd_req_addr <= 32'd0;
      rd_req_words <= {BEAT_W{1'b0}};
      beats_left <= {BEAT_W{1'b0}};
      ft_done <= 1'b0;
    end else begin
      ft_done <= 1'b0;
      if (ft_start) begin
        active <= 1'b1;
        body <= ft_body;
        rd_req_valid <= 1'b1;
        rd_req_addr <= ft_addr;
        rd_req_words <= ft_words;
      end
      if (req_accept) rd_req_valid <= 1'b0;
      beats_left <= beats_left + (req_accept ? rd_req_words : {BEAT_W{1'b0}}) -
          (beat_accept ? {{(BEAT_W - 1) {1'b0}}, 1'b1} : {BEAT_W{1'b0}});
      if (active && !ft_start && ft_quiet) begin
        active  <= 1'b0;
        ft_done <= 1'b1;
      end
    end
  end

  // holding register and header fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= {BEAT_W{1'b0}};
      hold_valid <= 1'b0;
      hold_addr <= {KS_ADDR_W{1'b0}};
      hold_data <= 64'd0;
      ft_bus_error <= 1'b0;
      ft_size_bits <= 16'd0;
      key_type <= 8'd0;
      ft_ebits <= 8'd0;
      ft_e <= 64'd0;
      ft_n_odd <= 1'b0;
      ft_n_above_one <= 1'b0;
    end else begin
      if (ft_start) begin
        beat <= {BEAT_W{1'b0}};
        ft_bus_error <= 1'b0;
        if (ft_body) begin
          ft_n_odd <= 1'b0;
          ft_n_above_one <= 1'b0;
        end
      end
      if (ft_stop || ks_accept) hold_valid <= 1'b0;
      if (beat_accept) begin
        beat <= beat + 1'b1;
        if (rd_data_error) ft_bus_error <= 1'b1;
        if (!ft_stop) begin
          hold_valid <= 1'b1;
          hold_data  <= rd_data;
          if (!body) begin
            hold_addr <= ft_ks_base + KS_HEADER[KS_ADDR_W-1:0] + beat_offset;
            if (beat == {BEAT_W{1'b0}}) begin
              ft_size_bits <= rd_data[15:0];
              key_type <= rd_data[23:16];
              ft_ebits <= rd_data[39:32];
            end else begin
              ft_e <= rd_data;
            end
          end else if (beat_in_n) begin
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
      end
    end
  end

endmodule
