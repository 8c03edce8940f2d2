// Public key load into one bank. We fetch the blob header, check it, fetch N
// and R2 into the key store, convert both into setup vectors, invert N in
// every left channel by Fermat on the lanes, write the bank constants, and
// check the bank (N times its inverse, and a round trip of 3 through
// Montgomery form). The engine reports finish only once every read, conversion,
// program and lane op it started has drained, so the caller may zeroize at once.
// The words of each step are formed in sjp_keysetup_load_ops.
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
  output [LOP_W-1:0] ld_op;
  input ld_op_ready;
  input ld_fence;
  output ld_prg_valid;
  output [PRG_W-1:0] ld_prg_desc;
  input ld_prg_ready;
  input ld_prg_done;
  output ld_rs_valid;
  output [RS_W-1:0] ld_rs_addr;
  output [31:0] ld_rs_data;
  input ld_rs_ready;
  input ld_check_fail;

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

  localparam [2:0] CONST_FIRST = 3'd0;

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
  /* verilator lint_off UNUSEDSIGNAL */
  // a header that passes has a whole number of words and e of at most 64 bits
  wire [15:0] size_bits;
  wire [7:0] header_ebits;
  /* verilator lint_on UNUSEDSIGNAL */
  wire header_ok;
  wire [CLASS_W-1:0] size_class;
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
      .ft_ebits(header_ebits),
      .ft_e(ld_e),
      .ft_header_ok(header_ok),
      .ft_size_class(size_class),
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

  wire [ROW_W-1:0] last_row = ld_class[ROW_W-1:0];
  wire row_last = (row == last_row);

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

  // conversions
  wire convert_r2 = (state == ST_CONV_R2);
  assign fc_req_valid = (state == ST_CONV_N) || convert_r2;
  assign fc_req_src_ks = 1'b1;
  assign fc_req_src = {
    {(32 - KS_ADDR_W) {1'b0}}, ks_base + (convert_r2 ? KS_R2[KS_ADDR_W-1:0] : KS_N[KS_ADDR_W-1:0])
  };
  assign fc_req_words = ld_words;
  assign fc_req_class = ld_class;
  assign fc_req_rs = rs_bank_base + (convert_r2 ? BS_R2[RS_W-1:0] : BS_N[RS_W-1:0]);
  assign fc_req_cmp = convert_r2;
  assign fc_req_cmp_addr = ks_base + KS_N[KS_ADDR_W-1:0];

  // step selects
  wire fm_active = (state == ST_FERMAT);
  wire step_const_word = (state == ST_CONST_WORD);
  wire step_const_write = (state == ST_CONST_WRITE);
  wire step_check_inv = (state == ST_CHECK_INV);
  wire step_test_vec = (state == ST_TEST_VEC);
  wire step_trip_sub = (state == ST_CHECK_TRIP_SUB);
  wire step_trip = (state == ST_CHECK_TRIP);
  wire step_drain_fence = (state == ST_DRAIN_FENCE);
  wire step_leave = (state == ST_LEAVE);

  // request words and the Fermat engine
  wire fm_done;
  wire fm_op_valid;
  wire const_r2_next;
  wire const_last;

  sjp_keysetup_load_ops #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) ops (
      .clk(clk),
      .rst_n(rst_n),
      .lo_fermat(fm_active),
      .lo_fermat_start(fm_start),
      .lo_fermat_done(fm_done),
      .lo_stop(stopping),
      .lo_const_word(step_const_word),
      .lo_const_write(step_const_write),
      .lo_check_inv(step_check_inv),
      .lo_test_vec(step_test_vec),
      .lo_trip_sub(step_trip_sub),
      .lo_trip(step_trip),
      .lo_drain_fence(step_drain_fence),
      .lo_leave(step_leave),
      .lo_convert_r2(convert_r2),
      .lo_bank(bank),
      .lo_class(ld_class),
      .lo_row(row),
      .lo_row_last(row_last),
      .lo_const_kind(const_kind),
      .lo_const_r2_next(const_r2_next),
      .lo_const_last(const_last),
      .lo_test_base(test_base),
      .lo_cram_class_base(cram_class_base),
      .lo_cram_bank_base(cram_bank_base),
      .lo_fermat_valid(fm_op_valid),
      .lo_op(ld_op),
      .lo_op_ready(ld_op_ready),
      .lo_fence(ld_fence),
      .lo_prg_desc(ld_prg_desc),
      .lo_convert_vec(fc_req_vec),
      .lo_rs_addr(ld_rs_addr),
      .lo_rs_data(ld_rs_data)
  );

  assign ld_rs_valid = rs_valid;
  assign ld_prg_valid = (state == ST_ENTER) || step_leave;
  assign ld_busy = (state != ST_IDLE);
  assign ld_op_valid = fm_active ? fm_op_valid : !waiting && (
      step_const_word || step_const_write || step_check_inv || step_test_vec ||
      step_trip_sub || step_trip || step_drain_fence);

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
      const_kind <= CONST_FIRST;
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
                const_kind <= CONST_FIRST;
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
                if (const_r2_next) state <= ST_R2_WAIT;
                else if (const_last) state <= ST_CHECK_INV;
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

endmodule
