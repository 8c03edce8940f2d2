// Key load into one bank. We fetch the blob into the key store and check its
// fields, convert N and R2 (and the private fields) into setup vectors, invert
// N (and p and q) in every left channel by Fermat on the lanes, and write N's
// bank constants. The bank check and the private key steps then run in
// sjp_keysetup_steps. The engine reports finish only once every read,
// conversion, program and lane op it started has drained, so the caller may
// zeroize at once. The words of our own steps are formed in
// sjp_keysetup_load_ops.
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
    ld_private,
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
    ld_rs_copy,
    ld_rs_src,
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
  `include "sjp_setup.vh"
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
  output reg ld_private;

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
  output ld_rs_copy;
  output [RS_W-1:0] ld_rs_src;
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
  localparam [4:0] ST_PRIV_REQ = 5'd7;
  localparam [4:0] ST_PRIV_DATA = 5'd8;
  localparam [4:0] ST_PRIV_CHECK = 5'd9;
  localparam [4:0] ST_CONV_WAIT = 5'd10;
  localparam [4:0] ST_FERMAT = 5'd11;
  localparam [4:0] ST_CONST_WORD = 5'd12;
  localparam [4:0] ST_CONST_WRITE = 5'd13;
  localparam [4:0] ST_R2_WAIT = 5'd14;
  localparam [4:0] ST_STEPS = 5'd15;
  localparam [4:0] ST_DRAIN = 5'd16;
  localparam [4:0] ST_DRAIN_FENCE = 5'd17;
  localparam [4:0] ST_FINISH = 5'd18;

  localparam [1:0] FETCH_HEADER = 2'd0;
  localparam [1:0] FETCH_BODY = 2'd1;
  localparam [1:0] FETCH_PRIVATE = 2'd2;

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
  reg private_key;
  reg [CLASS_W-1:0] half_class;
  reg primes_ready;
  reg conv_start;
  reg steps_start;
  reg prg_pending;
  reg [1:0] fences_pending;
  reg [2:0] const_kind;
  reg [ROW_W-1:0] row;
  reg fm_start;

  // blob fetch
  wire stopping = ld_abort || abort_seen;
  wire fetch_start = (state == ST_HDR_REQ) || (state == ST_BODY_REQ) || (state == ST_PRIV_REQ);
  wire [1:0] fetch_kind = (state == ST_PRIV_REQ) ? FETCH_PRIVATE :
      (state == ST_BODY_REQ) ? FETCH_BODY : FETCH_HEADER;
  wire fetch_done;
  wire fetch_quiet;
  wire bus_failed;
  wire fetch_fault;
  /* verilator lint_off UNUSEDSIGNAL */
  // a header that passes has a whole number of words and e of at most 64 bits
  wire [15:0] size_bits;
  wire [7:0] header_ebits;
  /* verilator lint_on UNUSEDSIGNAL */
  wire header_ok;
  wire header_private;
  wire [CLASS_W-1:0] size_class;
  wire [CLASS_W-1:0] size_half_class;
  wire n_odd;
  wire n_above_one;
  wire primes_ok;
  wire [31:0] p_low;
  wire [31:0] q_low;
  wire [31:0] qinv_low;

  sjp_keysetup_fetch #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) fetch (
      .clk(clk),
      .rst_n(rst_n),
      .ft_start(fetch_start),
      .ft_kind(fetch_kind),
      .ft_blob_addr(blob_addr),
      .ft_ks_base(ks_base),
      .ft_key_words(ld_words),
      .ft_stop(stopping),
      .ft_done(fetch_done),
      .ft_quiet(fetch_quiet),
      .ft_bus_error(bus_failed),
      .ft_fault(fetch_fault),
      .ft_size_bits(size_bits),
      .ft_ebits(header_ebits),
      .ft_e(ld_e),
      .ft_header_ok(header_ok),
      .ft_private(header_private),
      .ft_size_class(size_class),
      .ft_half_class(size_half_class),
      .ft_n_odd(n_odd),
      .ft_n_above_one(n_above_one),
      .ft_primes_ok(primes_ok),
      .ft_p_low(p_low),
      .ft_q_low(q_low),
      .ft_qinv_low(qinv_low),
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
  wire prg_accept = ld_prg_valid && ld_prg_ready;
  wire running = (state != ST_IDLE) && (state != ST_DRAIN) && (state != ST_DRAIN_FENCE) &&
      (state != ST_FINISH);
  wire fm_active = (state == ST_FERMAT);
  wire handshake_open = (ld_op_valid && !ld_op_ready) || fm_active || (state == ST_STEPS);
  wire conv_quiet;
  wire drained = fetch_quiet && conv_quiet && !prg_pending && (fences_pending == 2'd0) && !waiting;

  // conversion list
  wire [2:0] conv_entry;
  wire [7:0] conv_done;
  wire conv_invalid;
  wire t_release;
  wire primes_converted = !private_key || (conv_done[ENTRY_P] && conv_done[ENTRY_Q]);

  sjp_keysetup_convert #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) convert (
      .clk(clk),
      .rst_n(rst_n),
      .cv_start(conv_start),
      .cv_private(private_key),
      .cv_primes_ready(primes_ready),
      .cv_t_release(t_release),
      .cv_halt(stopping || !running),
      .cv_entry(conv_entry),
      .cv_cmp(fc_req_cmp),
      .cv_done(conv_done),
      .cv_invalid(conv_invalid),
      .cv_quiet(conv_quiet),
      .fc_req_valid(fc_req_valid),
      .fc_req_ready(fc_req_ready),
      .fc_done(fc_done),
      .fc_below(fc_below)
  );

  assign fc_req_src_ks = 1'b1;

  // request words of our own steps, and the Fermat engine
  wire step_const_word = (state == ST_CONST_WORD);
  wire step_const_write = (state == ST_CONST_WRITE);
  wire step_drain_fence = (state == ST_DRAIN_FENCE);
  wire fm_done;
  wire fm_fault;
  wire fm_op_valid;
  wire const_r2_next;
  wire [2:0] const_next;
  wire const_last;
  wire [LOP_W-1:0] load_op;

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
      .lo_fermat_fault(fm_fault),
      .lo_stop(stopping),
      .lo_const_word(step_const_word),
      .lo_const_write(step_const_write),
      .lo_drain_fence(step_drain_fence),
      .lo_private(private_key),
      .lo_class(ld_class),
      .lo_row(row),
      .lo_row_last(row_last),
      .lo_const_kind(const_kind),
      .lo_const_r2_next(const_r2_next),
      .lo_const_next(const_next),
      .lo_const_last(const_last),
      .lo_cram_class_base(cram_class_base),
      .lo_cram_bank_base(cram_bank_base),
      .lo_ks_base(ks_base),
      .lo_rs_bank_base(rs_bank_base),
      .lo_words(ld_words),
      .lo_half_class(half_class),
      .lo_convert_entry(conv_entry),
      .lo_fermat_valid(fm_op_valid),
      .lo_op(load_op),
      .lo_op_ready(ld_op_ready),
      .lo_fence(ld_fence),
      .lo_fc_src(fc_req_src),
      .lo_fc_words(fc_req_words),
      .lo_fc_class(fc_req_class),
      .lo_fc_vec(fc_req_vec),
      .lo_fc_rs(fc_req_rs),
      .lo_fc_cmp(fc_req_cmp),
      .lo_fc_cmp_addr(fc_req_cmp_addr)
  );

  // bank check and private key steps, which own the ports while they run
  wire steps_busy;
  wire steps_done;
  wire [2:0] steps_status;
  wire steps_op_valid;
  wire [LOP_W-1:0] steps_op;

  sjp_keysetup_steps #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) steps (
      .clk(clk),
      .rst_n(rst_n),
      .sp_start(steps_start),
      .sp_private(private_key),
      .sp_stop(stopping),
      .sp_busy(steps_busy),
      .sp_done(steps_done),
      .sp_status(steps_status),
      .sp_bank(bank),
      .sp_class(ld_class),
      .sp_half_class(half_class),
      .sp_cram_bank_base(cram_bank_base),
      .sp_rs_bank_base(rs_bank_base),
      .sp_p_low(p_low),
      .sp_q_low(q_low),
      .sp_qinv_low(qinv_low),
      .sp_conv_done(conv_done),
      .sp_conv_invalid(conv_invalid),
      .sp_t_release(t_release),
      .sp_op_valid(steps_op_valid),
      .sp_op(steps_op),
      .sp_op_ready(ld_op_ready),
      .sp_fence(ld_fence),
      .sp_prg_valid(ld_prg_valid),
      .sp_prg_desc(ld_prg_desc),
      .sp_prg_ready(ld_prg_ready),
      .sp_prg_done(ld_prg_done),
      .sp_rs_valid(ld_rs_valid),
      .sp_rs_addr(ld_rs_addr),
      .sp_rs_data(ld_rs_data),
      .sp_rs_copy(ld_rs_copy),
      .sp_rs_src(ld_rs_src),
      .sp_rs_ready(ld_rs_ready),
      .sp_check_fail(ld_check_fail)
  );

  wire load_op_valid = fm_active ? fm_op_valid :
      !waiting && (step_const_word || step_const_write || step_drain_fence);
  assign ld_op_valid = steps_busy ? steps_op_valid : load_op_valid;
  assign ld_op = steps_busy ? steps_op : load_op;
  assign ld_busy = (state != ST_IDLE);

  // outstanding work, tracked apart from the state so that a drain sees it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prg_pending <= 1'b0;
      fences_pending <= 2'd0;
    end else begin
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
      private_key <= 1'b0;
      half_class <= {CLASS_W{1'b0}};
      primes_ready <= 1'b0;
      conv_start <= 1'b0;
      steps_start <= 1'b0;
      const_kind <= CONST_FIRST;
      row <= {ROW_W{1'b0}};
      fm_start <= 1'b0;
      ld_finish <= 1'b0;
      ld_status <= ST_OK;
      ld_words <= {WORDS_W{1'b0}};
      ld_class <= {CLASS_W{1'b0}};
      ld_ebits <= 7'd0;
      ld_private <= 1'b0;
    end else begin
      fm_start <= 1'b0;
      ld_finish <= 1'b0;
      conv_start <= 1'b0;
      steps_start <= 1'b0;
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
              private_key <= 1'b0;
              primes_ready <= 1'b0;
              ld_private <= 1'b0;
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
            private_key <= header_private;
            half_class <= size_half_class;
            cram_class_base <= CRAM_CLASS[CADDR_W-1:0] +
                {{(CADDR_W - CLASS_W) {1'b0}}, size_class - 1'b1} * CLASS_STRIDE[CADDR_W-1:0];
            if (bus_failed) begin
              ld_status <= ST_BUS_ERROR;
              state <= ST_DRAIN;
            end else if (!header_ok || fetch_fault) begin
              ld_status <= ST_KEY_INVALID;
              state <= ST_DRAIN;
            end else begin
              state <= ST_BODY_REQ;
            end
          end

          // N and R2, then the conversions start
          ST_BODY_REQ:  state <= ST_BODY_DATA;
          ST_BODY_DATA: if (fetch_done) state <= ST_BODY_CHECK;
          ST_BODY_CHECK: begin
            if (bus_failed) begin
              ld_status <= ST_BUS_ERROR;
              state <= ST_DRAIN;
            end else if (!n_odd || !n_above_one || fetch_fault) begin
              ld_status <= ST_KEY_INVALID;
              state <= ST_DRAIN;
            end else begin
              state <= private_key ? ST_PRIV_REQ : ST_CONV_WAIT;
              conv_start <= 1'b1;
            end
          end

          // p, q, dp, dq, qinv, R2p and R2q while N converts
          ST_PRIV_REQ:  state <= ST_PRIV_DATA;
          ST_PRIV_DATA: if (fetch_done) state <= ST_PRIV_CHECK;
          ST_PRIV_CHECK: begin
            if (bus_failed) begin
              ld_status <= ST_BUS_ERROR;
              state <= ST_DRAIN;
            end else if (!primes_ok || fetch_fault) begin
              ld_status <= ST_KEY_INVALID;
              state <= ST_DRAIN;
            end else begin
              primes_ready <= 1'b1;
              state <= ST_CONV_WAIT;
            end
          end

          // the inversion starts on N (and p and q), R2 and the rest overlap it
          ST_CONV_WAIT: begin
            if (conv_done[ENTRY_N] && primes_converted) begin
              state <= ST_FERMAT;
              fm_start <= 1'b1;
            end
          end
          ST_FERMAT: begin
            if (fm_done) begin
              if (stopping) begin
                ld_status <= ST_ABORTED;
                state <= ST_DRAIN;
              end else if (fm_fault) begin
                ld_status <= ST_KEY_INVALID;
                state <= ST_DRAIN;
              end else begin
                state <= ST_CONST_WORD;
                const_kind <= CONST_FIRST;
                row <= {ROW_W{1'b0}};
              end
            end
          end

          // N's bank constants through the CWREG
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
                const_kind <= const_next;
                if (const_r2_next) begin
                  state <= ST_R2_WAIT;
                end else if (const_last) begin
                  state <= ST_STEPS;
                  steps_start <= 1'b1;
                end else begin
                  state <= ST_CONST_WORD;
                end
              end
            end
          end
          ST_R2_WAIT: begin
            if (conv_done[ENTRY_R2]) begin
              if (conv_invalid) begin
                ld_status <= ST_KEY_INVALID;
                state <= ST_DRAIN;
              end else begin
                state <= ST_CONST_WORD;
              end
            end
          end

          ST_STEPS: begin
            if (steps_done) begin
              ld_status <= steps_status;
              state <= ST_DRAIN;
            end
          end

          // Wait for every read, conversion and program, then let one fenced
          // op pass so that nothing of this load is left in the lanes.
          ST_DRAIN: if (drained) state <= ST_DRAIN_FENCE;
          ST_DRAIN_FENCE: begin
            if (op_accept) begin
              waiting <= 1'b1;
              resume  <= ST_FINISH;
            end
          end
          ST_FINISH: begin
            if (stopping) ld_status <= ST_ABORTED;
            ld_private <= private_key && !stopping && (ld_status == ST_OK);
            ld_finish <= 1'b1;
            state <= ST_IDLE;
          end

          // An unused encoding can only come from a fault. We end the load as
          // invalid through the drain, so key setup zeroizes its bank.
          default: begin
            ld_status <= ST_KEY_INVALID;
            state <= ST_DRAIN;
          end
        endcase
      end
    end
  end

endmodule
