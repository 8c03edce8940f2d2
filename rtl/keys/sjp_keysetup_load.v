// Public key load into one bank. We fetch the blob header, check it, fetch N
// and R2 into the key store, convert both into setup vectors, invert N in
// every left channel by Fermat on the lanes, write the bank constants, and
// check the bank (N times its inverse, and a round trip of 3 through
// Montgomery form). The engine reports finish only once every read, conversion,
// program and lane op it started has drained, so the caller may zeroize at once.
module sjp_keysetup_load (
    clk,
    rst_n,
    ld_start,
    ld_bank,
    ld_addr,
    ld_abort,
    ld_busy,
    ld_finish,
    ld_status,
    ld_words,
    ld_class,
    ld_ebits,
    ld_e,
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
    ks_req_ready,
    fc_req_valid,
    fc_req_src_ks,
    fc_req_src,
    fc_req_words,
    fc_req_class,
    fc_req_vec,
    fc_req_rs,
    fc_req_cmp,
    fc_req_cmp_addr,
    fc_req_ready,
    fc_done,
    fc_below,
    fc_bus_error,
    ld_op_valid,
    ld_op,
    ld_op_ready,
    ld_fence,
    ld_prg_valid,
    ld_prg_desc,
    ld_prg_ready,
    ld_prg_done,
    ld_rs_valid,
    ld_rs_addr,
    ld_rs_data,
    ld_rs_ready,
    ld_check_fail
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

  input ld_start;
  input [BANK_W-1:0] ld_bank;
  input [31:0] ld_addr;
  input ld_abort;
  output ld_busy;
  output reg ld_finish;
  output reg [2:0] ld_status;
  output reg [WORDS_W-1:0] ld_words;
  output reg [CLASS_W-1:0] ld_class;
  output reg [6:0] ld_ebits;
  output [63:0] ld_e;

  output rd_req_valid;
  output [31:0] rd_req_addr;
  output [WORDS_W:0] rd_req_words;
  input rd_req_ready;
  input rd_data_valid;
  input [63:0] rd_data;
  input rd_data_last;
  input rd_data_error;
  output rd_data_ready;

  output ks_req_valid;
  output ks_req_write;
  output [KS_ADDR_W-1:0] ks_req_addr;
  output [63:0] ks_req_wdata;
  input ks_req_ready;

  output fc_req_valid;
  output fc_req_src_ks;
  output [31:0] fc_req_src;
  output [WORDS_W-1:0] fc_req_words;
  output [CLASS_W-1:0] fc_req_class;
  output [VEC_W-1:0] fc_req_vec;
  output [RS_W-1:0] fc_req_rs;
  output fc_req_cmp;
  output [KS_ADDR_W-1:0] fc_req_cmp_addr;
  input fc_req_ready;
  input fc_done;
  input fc_below;
  input fc_bus_error;

  output ld_op_valid;
  output reg [LOP_W-1:0] ld_op;
  input ld_op_ready;
  input ld_fence;
  output ld_prg_valid;
  output reg [PRG_W-1:0] ld_prg_desc;
  input ld_prg_ready;
  input ld_prg_done;
  output ld_rs_valid;
  output [RS_W-1:0] ld_rs_addr;
  output [31:0] ld_rs_data;
  input ld_rs_ready;
  input ld_check_fail;

  // setup vectors
  localparam integer VEC_N_ID = VEC_SETUP_BASE;
  localparam integer VEC_R2_ID = VEC_SETUP_BASE + 1;
  localparam integer VEC_NINV_ID = VEC_SETUP_BASE + 2;
  localparam integer VEC_TEST_ID = VEC_SETUP_BASE + 3;
  localparam integer VEC_ENTER_ID = VEC_SETUP_BASE + 4;
  localparam integer VEC_LEAVE_ID = VEC_SETUP_BASE + 5;
  localparam [VEC_W-1:0] VEC_N = VEC_N_ID[VEC_W-1:0];
  localparam [VEC_W-1:0] VEC_R2 = VEC_R2_ID[VEC_W-1:0];
  localparam [VEC_W-1:0] VEC_NINV = VEC_NINV_ID[VEC_W-1:0];
  localparam [VEC_W-1:0] VEC_TEST = VEC_TEST_ID[VEC_W-1:0];
  localparam [VEC_W-1:0] VEC_ENTER = VEC_ENTER_ID[VEC_W-1:0];
  localparam [VEC_W-1:0] VEC_LEAVE = VEC_LEAVE_ID[VEC_W-1:0];
  localparam [31:0] TEST_VALUE = 32'd3;
  localparam CLASS_SHIFT = $clog2(32 * LANES);
  localparam [15:0] MIN_BITS = 16'd1024;
  localparam CLASS_STRIDE = 5 * ROWS;

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_HDR_REQ = 5'd1;
  localparam [4:0] ST_HDR_DATA = 5'd2;
  localparam [4:0] ST_HDR_CHECK = 5'd3;
  localparam [4:0] ST_BODY_REQ = 5'd4;
  localparam [4:0] ST_BODY_DATA = 5'd5;
  localparam [4:0] ST_BODY_CHECK = 5'd6;
  localparam [4:0] ST_CONV_N = 5'd7;
  localparam [4:0] ST_CONV_N_WAIT = 5'd8;
  localparam [4:0] ST_CONV_R2 = 5'd9;
  localparam [4:0] ST_FERMAT = 5'd10;
  localparam [4:0] ST_CONST_WORD = 5'd11;
  localparam [4:0] ST_CONST_WRITE = 5'd12;
  localparam [4:0] ST_R2_WAIT = 5'd13;
  localparam [4:0] ST_CHECK_INV = 5'd14;
  localparam [4:0] ST_CHECK_INV_TEST = 5'd15;
  localparam [4:0] ST_TEST_VEC = 5'd16;
  localparam [4:0] ST_TEST_RS = 5'd17;
  localparam [4:0] ST_ENTER = 5'd18;
  localparam [4:0] ST_LEAVE = 5'd19;
  localparam [4:0] ST_CHECK_TRIP_SUB = 5'd20;
  localparam [4:0] ST_CHECK_TRIP = 5'd21;
  localparam [4:0] ST_CHECK_TRIP_TEST = 5'd22;
  localparam [4:0] ST_DRAIN = 5'd23;
  localparam [4:0] ST_DRAIN_FENCE = 5'd24;
  localparam [4:0] ST_FINISH = 5'd25;
  localparam [4:0] ST_PRG_WAIT = 5'd26;

  // constant kinds in write order, the R2 pair last
  localparam [2:0] CONST_C = 3'd0;
  localparam [2:0] CONST_B = 3'd1;
  localparam [2:0] CONST_NINV = 3'd2;
  localparam [2:0] CONST_R2_LEFT = 3'd3;
  localparam [2:0] CONST_R2_RIGHT = 3'd4;

  reg [4:0] state;
  reg [4:0] resume;
  reg waiting;
  reg abort_seen;
  reg [BANK_W-1:0] bank;
  reg [31:0] blob_addr;
  reg [KS_ADDR_W-1:0] ks_base;
  reg [CADDR_W-1:0] cram_bank_base;
  reg [CADDR_W-1:0] cram_class_base;
  reg [RS_W-1:0] rs_bank_base;
  reg fc_pending;
  reg r2_below;
  reg r2_converting;
  reg fc_failed;
  reg prg_pending;
  reg [1:0] fences_pending;
  reg [2:0] const_kind;
  reg [ROW_W-1:0] row;
  reg test_base;
  reg second_program;
  reg rs_valid;
  reg fm_start;

  // blob fetch
  wire stopping = ld_abort || abort_seen;
  wire fetch_start = (state == ST_HDR_REQ) || (state == ST_BODY_REQ);
  wire fetch_body = (state == ST_BODY_REQ);
  wire fetch_done;
  wire fetch_quiet;
  wire bus_failed;
  wire [15:0] size_bits;
  wire [7:0] key_type;
  wire [7:0] header_ebits;
  wire n_odd;
  wire n_above_one;

  sjp_keysetup_fetch #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) fetch (
      .clk(clk),
      .rst_n(rst_n),
      .ft_start(fetch_start),
      .ft_body(fetch_body),
      .ft_addr(fetch_body ? blob_addr + 32'd16 : blob_addr),
      .ft_words(fetch_body ? {ld_words, 1'b0} : 8'd2),
      .ft_ks_base(ks_base),
      .ft_key_words(ld_words),
      .ft_stop(stopping),
      .ft_done(fetch_done),
      .ft_quiet(fetch_quiet),
      .ft_bus_error(bus_failed),
      .ft_size_bits(size_bits),
      .ft_key_type(key_type),
      .ft_ebits(header_ebits),
      .ft_e(ld_e),
      .ft_n_odd(n_odd),
      .ft_n_above_one(n_above_one),
      .rd_req_valid(rd_req_valid),
      .rd_req_addr(rd_req_addr),
      .rd_req_words(rd_req_words),
      .rd_req_ready(rd_req_ready),
      .rd_data_valid(rd_data_valid),
      .rd_data(rd_data),
      .rd_data_last(rd_data_last),
      .rd_data_error(rd_data_error),
      .rd_data_ready(rd_data_ready),
      .ks_req_valid(ks_req_valid),
      .ks_req_write(ks_req_write),
      .ks_req_addr(ks_req_addr),
      .ks_req_wdata(ks_req_wdata),
      .ks_req_ready(ks_req_ready)
  );

  // header fields
  wire [6:0] e_shift = header_ebits[6:0] - 7'd1;
  wire [63:0] e_top = ld_e >> e_shift;
  wire size_ok = (size_bits[8:0] == 9'd0) && (size_bits >= MIN_BITS) &&
      (size_bits <= MAX_BITS[15:0]);
  wire ebits_ok = (header_ebits != 8'd0) && (header_ebits <= 8'd64) && (e_top == 64'd1);
  wire header_ok = size_ok && (key_type == KEY_TYPE_PUBLIC) && ebits_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the bits of the rounded-up quotient are taken
  wire [15:0] class_round = size_bits + (16'd32 * LANES[15:0]) - 16'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CLASS_W-1:0] size_class = class_round[CLASS_SHIFT+:CLASS_W];

  wire [ROW_W-1:0] last_row = ld_class[ROW_W-1:0];
  wire row_last = (row == last_row);
  wire [31:0] class_k_plus_one = LANES[31:0] * {{(32 - CLASS_W) {1'b0}}, ld_class} + 32'd2;

  // handshakes
  wire op_accept = ld_op_valid && ld_op_ready;
  wire fc_accept = fc_req_valid && fc_req_ready;
  wire prg_accept = ld_prg_valid && ld_prg_ready;
  wire rs_accept = rs_valid && ld_rs_ready;
  wire running = (state != ST_IDLE) && (state != ST_DRAIN) && (state != ST_DRAIN_FENCE) &&
      (state != ST_FINISH);
  wire handshake_open = (ld_op_valid && !ld_op_ready) ||
      (fc_req_valid && !fc_req_ready) || (ld_prg_valid && !ld_prg_ready) ||
      (rs_valid && !ld_rs_ready) || (state == ST_FERMAT);
  wire drained = fetch_quiet && !fc_pending && !prg_pending && (fences_pending == 2'd0) && !waiting;

  // working RAM addresses
  function [WADDR_W-1:0] vector_word;
    input [VEC_W-1:0] vector;
    input base;
    input [ROW_W-1:0] vector_row;
    begin
      vector_word = vector * VEC_WORDS[WADDR_W-1:0] + (base ? ROWS[WADDR_W-1:0] : {WADDR_W{1'b0}}) +
          {{(WADDR_W - ROW_W) {1'b0}}, vector_row};
    end
  endfunction

  // Fermat engine
  wire fm_done;
  wire [3:0] fm_row;
  wire fm_op_valid;
  wire [LOP_W-1:0] fm_op;
  wire fm_active = (state == ST_FERMAT);

  sjp_keysetup_fermat #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) fermat (
      .clk(clk),
      .rst_n(rst_n),
      .fm_start(fm_start),
      .fm_groups(5'd1),
      .fm_rows(last_row + 4'd1),
      .fm_abort(stopping),
      /* verilator lint_off PINCONNECTEMPTY */
      // one group, addressed by row alone
      .fm_busy(),
      .fm_done(fm_done),
      .fm_chain(),
      .fm_group(),
      /* verilator lint_on PINCONNECTEMPTY */
      .fm_row(fm_row),
      .fm_base(1'b0),
      .fm_mod_bcast(1'b0),
      .fm_mod_c(12'd0),
      .fm_cond_bcast(1'b0),
      .fm_exponent(32'd0),
      .fm_x_addr(vector_word(VEC_N, 1'b0, fm_row[ROW_W-1:0])),
      .fm_r_addr(vector_word(VEC_NINV, 1'b0, fm_row[ROW_W-1:0])),
      .fm_op_valid(fm_op_valid),
      .fm_op(fm_op),
      .fm_op_ready(ld_op_ready && fm_active),
      .fm_fence(ld_fence && fm_active)
  );

  // conversions
  wire convert_r2 = (state == ST_CONV_R2);
  assign fc_req_valid = (state == ST_CONV_N) || convert_r2;
  assign fc_req_src_ks = 1'b1;
  assign fc_req_src = {
    {(32 - KS_ADDR_W) {1'b0}}, ks_base + (convert_r2 ? KS_R2[KS_ADDR_W-1:0] : KS_N[KS_ADDR_W-1:0])
  };
  assign fc_req_words = ld_words;
  assign fc_req_class = ld_class;
  assign fc_req_vec = convert_r2 ? VEC_R2 : VEC_N;
  assign fc_req_rs = rs_bank_base + (convert_r2 ? BS_R2[RS_W-1:0] : BS_N[RS_W-1:0]);
  assign fc_req_cmp = convert_r2;
  assign fc_req_cmp_addr = ks_base + KS_N[KS_ADDR_W-1:0];

  // redundant word of the test vector
  assign ld_rs_valid = rs_valid;
  assign ld_rs_addr = {{(RS_W - VEC_W) {1'b0}}, VEC_TEST};
  assign ld_rs_data = TEST_VALUE;

  assign ld_prg_valid = (state == ST_ENTER) || (state == ST_LEAVE);
  assign ld_busy = (state != ST_IDLE);
  assign ld_op_valid = fm_active ? fm_op_valid : !waiting && (
      state == ST_CONST_WORD || state == ST_CONST_WRITE || state == ST_CHECK_INV ||
      state == ST_TEST_VEC || state == ST_CHECK_TRIP_SUB || state == ST_CHECK_TRIP ||
      state == ST_DRAIN_FENCE);

  // outstanding work, tracked apart from the state so that a drain sees it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_pending <= 1'b0;
      prg_pending <= 1'b0;
      fences_pending <= 2'd0;
    end else begin
      if (fc_accept) fc_pending <= 1'b1;
      else if (fc_done) fc_pending <= 1'b0;
      if (prg_accept) prg_pending <= 1'b1;
      else if (ld_prg_done) prg_pending <= 1'b0;
      fences_pending <= fences_pending + ((op_accept && ld_op[LOP_FENCE]) ? 2'd1 : 2'd0) -
          (ld_fence ? 2'd1 : 2'd0);
    end
  end

  // sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      resume <= ST_IDLE;
      waiting <= 1'b0;
      abort_seen <= 1'b0;
      bank <= {BANK_W{1'b0}};
      blob_addr <= 32'd0;
      ks_base <= {KS_ADDR_W{1'b0}};
      cram_bank_base <= {CADDR_W{1'b0}};
      cram_class_base <= {CADDR_W{1'b0}};
      rs_bank_base <= {RS_W{1'b0}};
      r2_below <= 1'b0;
      r2_converting <= 1'b0;
      fc_failed <= 1'b0;
      const_kind <= CONST_C;
      row <= {ROW_W{1'b0}};
      test_base <= 1'b0;
      second_program <= 1'b0;
      rs_valid <= 1'b0;
      fm_start <= 1'b0;
      ld_finish <= 1'b0;
      ld_status <= ST_OK;
      ld_words <= {WORDS_W{1'b0}};
      ld_class <= {CLASS_W{1'b0}};
      ld_ebits <= 7'd0;
    end else begin
      fm_start  <= 1'b0;
      ld_finish <= 1'b0;
      if (rs_accept) rs_valid <= 1'b0;
      if (fc_done && fc_bus_error) fc_failed <= 1'b1;
      if (fc_accept && convert_r2) r2_converting <= 1'b1;
      if (fc_done && r2_converting) begin
        r2_converting <= 1'b0;
        r2_below <= fc_below;
      end
      if (ld_abort && running) abort_seen <= 1'b1;

      if (waiting) begin
        if (ld_fence) begin
          waiting <= 1'b0;
          state   <= resume;
        end
      end else if (running && stopping && !handshake_open) begin
        ld_status <= ST_ABORTED;
        state <= ST_DRAIN;
      end else begin
        case (state)
          ST_IDLE: begin
            if (ld_start) begin
              state <= ST_HDR_REQ;
              abort_seen <= 1'b0;
              bank <= ld_bank;
              blob_addr <= ld_addr;
              ks_base <= ld_bank * KS_BANK_WORDS[KS_ADDR_W-1:0];
              cram_bank_base <= CRAM_BANK[CADDR_W-1:0] + ld_bank * BANK_WORDS[CADDR_W-1:0];
              rs_bank_base <= RS_BANK_BASE[RS_W-1:0] + ld_bank * BANK_SCALARS[RS_W-1:0];
              fc_failed <= 1'b0;
              r2_below <= 1'b0;
              ld_status <= ST_OK;
            end
          end

          // header and e
          ST_HDR_REQ:  state <= ST_HDR_DATA;
          ST_HDR_DATA: if (fetch_done) state <= ST_HDR_CHECK;
          ST_HDR_CHECK: begin
            ld_words <= size_bits[6+:WORDS_W];
            ld_class <= size_class;
            ld_ebits <= header_ebits[6:0];
            cram_class_base <= CRAM_CLASS[CADDR_W-1:0] +
                {{(CADDR_W - CLASS_W) {1'b0}}, size_class - 1'b1} * CLASS_STRIDE[CADDR_W-1:0];
            if (bus_failed) begin
              ld_status <= ST_BUS_ERROR;
              state <= ST_DRAIN;
            end else if (!header_ok) begin
              ld_status <= ST_KEY_INVALID;
              state <= ST_DRAIN;
            end else begin
              state <= ST_BODY_REQ;
            end
          end

          // N and R2
          ST_BODY_REQ:  state <= ST_BODY_DATA;
          ST_BODY_DATA: if (fetch_done) state <= ST_BODY_CHECK;
          ST_BODY_CHECK: begin
            if (bus_failed) begin
              ld_status <= ST_BUS_ERROR;
              state <= ST_DRAIN;
            end else if (!n_odd || !n_above_one) begin
              ld_status <= ST_KEY_INVALID;
              state <= ST_DRAIN;
            end else begin
              state <= ST_CONV_N;
            end
          end

          // conversions, R2 overlaps the inversion
          ST_CONV_N: if (fc_accept) state <= ST_CONV_N_WAIT;
          ST_CONV_N_WAIT: begin
            if (fc_done) begin
              if (fc_bus_error) begin
                ld_status <= ST_BUS_ERROR;
                state <= ST_DRAIN;
              end else begin
                state <= ST_CONV_R2;
              end
            end
          end
          ST_CONV_R2: begin
            if (fc_accept) begin
              state <= ST_FERMAT;
              fm_start <= 1'b1;
            end
          end
          ST_FERMAT: begin
            if (fm_done) begin
              if (stopping) begin
                ld_status <= ST_ABORTED;
                state <= ST_DRAIN;
              end else begin
                state <= ST_CONST_WORD;
                const_kind <= CONST_C;
                row <= {ROW_W{1'b0}};
              end
            end
          end

          // bank constants through the CWREG
          ST_CONST_WORD: begin
            if (op_accept) begin
              waiting <= 1'b1;
              resume  <= ST_CONST_WRITE;
            end
          end
          ST_CONST_WRITE: begin
            if (op_accept) begin
              if (!row_last) begin
                row   <= row + 1'b1;
                state <= ST_CONST_WORD;
              end else begin
                row <= {ROW_W{1'b0}};
                const_kind <= const_kind + 1'b1;
                if (const_kind == CONST_NINV) state <= ST_R2_WAIT;
                else if (const_kind == CONST_R2_RIGHT) state <= ST_CHECK_INV;
                else state <= ST_CONST_WORD;
              end
            end
          end
          ST_R2_WAIT: begin
            if (!fc_pending) begin
              if (fc_failed) begin
                ld_status <= ST_BUS_ERROR;
                state <= ST_DRAIN;
              end else if (!r2_below) begin
                ld_status <= ST_KEY_INVALID;
                state <= ST_DRAIN;
              end else begin
                state <= ST_CONST_WORD;
              end
            end
          end

          // N times its inverse is 1 in every left channel
          ST_CHECK_INV: begin
            if (op_accept) begin
              if (row_last) begin
                row <= {ROW_W{1'b0}};
                waiting <= 1'b1;
                resume <= ST_CHECK_INV_TEST;
              end else begin
                row <= row + 1'b1;
              end
            end
          end
          ST_CHECK_INV_TEST: begin
            if (ld_check_fail) begin
              ld_status <= ST_KEY_INVALID;
              state <= ST_DRAIN;
            end else begin
              state <= ST_TEST_VEC;
              test_base <= 1'b0;
              rs_valid <= 1'b1;
            end
          end

          // test value 3 in every channel
          ST_TEST_VEC: begin
            if (op_accept) begin
              if (row_last) begin
                row <= {ROW_W{1'b0}};
                test_base <= 1'b1;
                if (test_base) begin
                  waiting <= 1'b1;
                  resume  <= ST_TEST_RS;
                end
              end else begin
                row <= row + 1'b1;
              end
            end
          end
          ST_TEST_RS: begin
            if (!rs_valid) begin
              state <= ST_ENTER;
              second_program <= 1'b0;
            end
          end

          // into and out of Montgomery form
          ST_ENTER: if (prg_accept) state <= ST_PRG_WAIT;
          ST_LEAVE: if (prg_accept) state <= ST_PRG_WAIT;
          ST_PRG_WAIT: begin
            if (!prg_pending) begin
              second_program <= 1'b1;
              state <= second_program ? ST_CHECK_TRIP_SUB : ST_LEAVE;
            end
          end

          // (v - 3) times N^-1 is one small integer in every left channel
          ST_CHECK_TRIP_SUB: if (op_accept) state <= ST_CHECK_TRIP;
          ST_CHECK_TRIP: begin
            if (op_accept) begin
              if (row_last) begin
                row <= {ROW_W{1'b0}};
                waiting <= 1'b1;
                resume <= ST_CHECK_TRIP_TEST;
              end else begin
                row   <= row + 1'b1;
                state <= ST_CHECK_TRIP_SUB;
              end
            end
          end
          ST_CHECK_TRIP_TEST: begin
            if (ld_check_fail) ld_status <= ST_KEY_INVALID;
            state <= ST_DRAIN;
          end

          // Wait for every read, conversion and program, then let one fenced
          // op pass so that nothing of this load is left in the lanes.
          ST_DRAIN: if (drained && !rs_valid) state <= ST_DRAIN_FENCE;
          ST_DRAIN_FENCE: begin
            if (op_accept) begin
              waiting <= 1'b1;
              resume  <= ST_FINISH;
            end
          end
          ST_FINISH: begin
            if (stopping) ld_status <= ST_ABORTED;
            ld_finish <= 1'b1;
            state <= ST_IDLE;
          end

          default: state <= ST_IDLE;
        endcase
      end
    end
  end

  // programs
  always @(*) begin
    ld_prg_desc = {PRG_W{1'b0}};
    ld_prg_desc[PRG_KIND+:2] = PRG_PRODUCT;
    ld_prg_desc[PRG_CLASS+:CLASS_W] = ld_class;
    ld_prg_desc[PRG_BANK+:BANK_W] = bank;
    if (state == ST_LEAVE) begin
      ld_prg_desc[PRG_X_SRC+:2] = SRC_WRAM;
      ld_prg_desc[PRG_Y_SRC+:2] = SRC_ONE;
      ld_prg_desc[PRG_X+:VEC_W] = VEC_ENTER;
      ld_prg_desc[PRG_Z+:VEC_W] = VEC_LEAVE;
    end else begin
      ld_prg_desc[PRG_X_SRC+:2] = SRC_WRAM;
      ld_prg_desc[PRG_Y_SRC+:2] = SRC_BANK_R2;
      ld_prg_desc[PRG_X+:VEC_W] = VEC_TEST;
      ld_prg_desc[PRG_Z+:VEC_W] = VEC_ENTER;
    end
  end

  // lane ops
  reg [VEC_W-1:0] const_source;
  reg const_base;
  reg [2:0] const_class_kind;
  reg const_from_cram;
  reg [2:0] const_bank_kind;

  always @(*) begin
    const_source = VEC_NINV;
    const_base = 1'b0;
    const_class_kind = CK_NEG_D[2:0];
    const_from_cram = 1'b0;
    const_bank_kind = BK_C[2:0];
    case (const_kind)
      CONST_C: begin
        const_from_cram = 1'b1;
      end
      CONST_B: begin
        const_source = VEC_N;
        const_base = 1'b1;
        const_class_kind = CK_DP[2:0];
        const_from_cram = 1'b1;
        const_bank_kind = BK_B[2:0];
      end
      CONST_NINV: const_bank_kind = BK_NINV[2:0];
      CONST_R2_LEFT: begin
        const_source = VEC_R2;
        const_bank_kind = BK_R2[2:0];
      end
      default: begin
        const_source = VEC_R2;
        const_base = 1'b1;
        const_bank_kind = BK_R2[2:0] + 3'd1;
      end
    endcase
  end

  always @(*) begin
    ld_op = {LOP_W{1'b0}};
    ld_op[LOP_SLOT+:2] = SERVICE_SLOT[1:0];
    ld_op[LOP_KIND+:2] = LOP_KIND_MAC;
    ld_op[LOP_CLEAR] = 1'b1;
    ld_op[LOP_LAST] = 1'b1;
    ld_op[LOP_ROW+:ROW_W] = row;
    // the tail row of a class lives in lane 0 only
    ld_op[LOP_ALL_LANES] = !row_last;
    case (state)
      ST_FERMAT: ld_op = fm_op;
      ST_CONST_WORD: begin
        ld_op[LOP_FENCE] = 1'b1;
        ld_op[LOP_BASE] = const_base;
        ld_op[LOP_SEL_A+:2] = SEL_A_WRAM;
        ld_op[LOP_WA0+:WADDR_W] = vector_word(const_source, const_base, row);
        ld_op[LOP_SEL_B+:2] = const_from_cram ? SEL_B_CRAM : SEL_B_ONE;
        ld_op[LOP_CA+:CADDR_W] = cram_class_base + const_class_kind * ROWS[CADDR_W-1:0] +
            {{(CADDR_W - ROW_W) {1'b0}}, row};
        ld_op[LOP_DST_CWREG] = 1'b1;
      end
      ST_CONST_WRITE: begin
        ld_op[LOP_KIND+:2] = LOP_KIND_CWRITE;
        ld_op[LOP_CLEAR] = 1'b0;
        ld_op[LOP_LAST] = 1'b0;
        ld_op[LOP_CWRITE_DATA] = 1'b1;
        ld_op[LOP_CA+:CADDR_W] = cram_bank_base + const_bank_kind * ROWS[CADDR_W-1:0] +
            {{(CADDR_W - ROW_W) {1'b0}}, row};
      end
      ST_CHECK_INV: begin
        ld_op[LOP_FENCE] = row_last;
        ld_op[LOP_SEL_A+:2] = SEL_A_WRAM;
        ld_op[LOP_WA0+:WADDR_W] = vector_word(VEC_N, 1'b0, row);
        ld_op[LOP_SEL_B+:2] = SEL_B_WRAM;
        ld_op[LOP_WA1+:WADDR_W] = vector_word(VEC_NINV, 1'b0, row);
        ld_op[LOP_DST_CHECK] = 1'b1;
        ld_op[LOP_CHECK_CLEAR] = (row == {ROW_W{1'b0}});
        ld_op[LOP_BUS+:32] = 32'd1;
      end
      ST_TEST_VEC: begin
        ld_op[LOP_ALL_LANES] = 1'b1;
        ld_op[LOP_FENCE] = row_last && test_base;
        ld_op[LOP_BASE] = test_base;
        ld_op[LOP_SEL_A+:2] = SEL_A_BUS;
        ld_op[LOP_BUS+:32] = TEST_VALUE;
        ld_op[LOP_SEL_B+:2] = SEL_B_ONE;
        ld_op[LOP_DST_WRAM] = 1'b1;
        ld_op[LOP_WD+:WADDR_W] = vector_word(VEC_TEST, test_base, row);
      end
      ST_CHECK_TRIP_SUB: begin
        ld_op[LOP_LAST] = 1'b0;
        ld_op[LOP_SEL_A+:2] = SEL_A_MSUB;
        ld_op[LOP_BUS+:32] = TEST_VALUE;
        ld_op[LOP_SEL_B+:2] = SEL_B_WRAM;
        ld_op[LOP_WA1+:WADDR_W] = vector_word(VEC_NINV, 1'b0, row);
      end
      ST_CHECK_TRIP: begin
        ld_op[LOP_CLEAR] = 1'b0;
        ld_op[LOP_FENCE] = row_last;
        ld_op[LOP_SEL_A+:2] = SEL_A_WRAM;
        ld_op[LOP_WA0+:WADDR_W] = vector_word(VEC_LEAVE, 1'b0, row);
        ld_op[LOP_SEL_B+:2] = SEL_B_WRAM;
        ld_op[LOP_WA1+:WADDR_W] = vector_word(VEC_NINV, 1'b0, row);
        ld_op[LOP_DST_CHECK] = 1'b1;
        ld_op[LOP_CHECK_SAME] = 1'b1;
        ld_op[LOP_CHECK_CLEAR] = (row == {ROW_W{1'b0}});
        ld_op[LOP_BUS+:32] = class_k_plus_one;
      end
      ST_DRAIN_FENCE: begin
        ld_op[LOP_KIND+:2] = LOP_KIND_NOP;
        ld_op[LOP_CLEAR] = 1'b0;
        ld_op[LOP_LAST] = 1'b0;
        ld_op[LOP_FENCE] = 1'b1;
      end
      default:   ;
    endcase
  end

endmodule
