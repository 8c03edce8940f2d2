// Key setup control. After reset we clear the key store and the bank scalars
// while the table engine clears the constant RAMs and builds the channel
// tables, and report ready when all three are done. Then we serve one request
// at a time, a bank zeroize ahead of a key load, and a load clears its bank
// first and again when it fails or is aborted. All service-slot ops, key store
// writes and redundant-store writes of the unit pass through here.
module sjp_keysetup (
    clk,
    rst_n,
    ready,
    load_valid,
    load_ctx,
    load_bank,
    load_addr,
    load_ready,
    load_done,
    load_status,
    load_words,
    load_class,
    load_ebits,
    load_e,
    load_private,
    load_abort,
    zero_valid,
    zero_bank,
    zero_ready,
    zero_done,
    wipe_valid,
    wipe_ctx,
    wipe_ready,
    wipe_done,
    job_hold_request,
    job_hold_grant,
    slot_scrub,
    svc_prg_valid,
    svc_prg_desc,
    svc_prg_ready,
    svc_prg_done,
    svc_prg_fail,
    svc_op_valid,
    svc_op,
    svc_op_ready,
    svc_fence,
    ks_rs_valid,
    ks_rs_addr,
    ks_rs_data,
    ks_rs_copy,
    ks_rs_src,
    ks_rs_ready,
    check_fail,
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
    ks_req_valid,
    ks_req_write,
    ks_req_addr,
    ks_req_wdata,
    ks_req_ready,
    rd_req_valid,
    rd_req_addr,
    rd_req_words,
    rd_req_ready,
    rd_data_valid,
    rd_data,
    rd_data_last,
    rd_data_error,
    rd_data_ready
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
  output reg ready;

  input load_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // the context manager owns the context, the bank names the slot
  input [CTX_W-1:0] load_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  input [BANK_W-1:0] load_bank;
  input [31:0] load_addr;
  output load_ready;
  output reg load_done;
  output reg [2:0] load_status;
  output [WORDS_W-1:0] load_words;
  output [CLASS_W-1:0] load_class;
  output [6:0] load_ebits;
  output [63:0] load_e;
  output load_private;
  input load_abort;

  input zero_valid;
  input [BANK_W-1:0] zero_bank;
  output zero_ready;
  output reg zero_done;

  input wipe_valid;
  input [CTX_W-1:0] wipe_ctx;
  output wipe_ready;
  output reg wipe_done;
  output [JOB_SLOTS-1:0] job_hold_request;
  input [JOB_SLOTS-1:0] job_hold_grant;
  output [SLOTS-1:0] slot_scrub;

  output svc_prg_valid;
  output [PRG_W-1:0] svc_prg_desc;
  input svc_prg_ready;
  input svc_prg_done;
  input svc_prg_fail;
  output svc_op_valid;
  output reg [LOP_W-1:0] svc_op;
  input svc_op_ready;
  input svc_fence;
  output ks_rs_valid;
  output [RS_W-1:0] ks_rs_addr;
  output [31:0] ks_rs_data;
  output ks_rs_copy;
  output [RS_W-1:0] ks_rs_src;
  input ks_rs_ready;
  input check_fail;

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

  output ks_req_valid;
  output ks_req_write;
  output [KS_ADDR_W-1:0] ks_req_addr;
  output [63:0] ks_req_wdata;
  input ks_req_ready;

  output rd_req_valid;
  output [31:0] rd_req_addr;
  output [WORDS_W:0] rd_req_words;
  input rd_req_ready;
  input rd_data_valid;
  input [63:0] rd_data;
  input rd_data_last;
  input rd_data_error;
  output rd_data_ready;

  localparam [2:0] ST_RESET = 3'd0;
  localparam [2:0] ST_INIT = 3'd1;
  localparam [2:0] ST_IDLE = 3'd2;
  localparam [2:0] ST_LOAD = 3'd3;
  localparam [2:0] ST_LOAD_ZERO = 3'd4;
  localparam [2:0] ST_ZERO = 3'd5;
  localparam [2:0] ST_LOAD_CLEAR = 3'd6;
  localparam [2:0] ST_LOAD_WIPE = 3'd7;

  localparam [1:0] OWNER_TABLE = 2'd0;
  localparam [1:0] OWNER_LOAD = 2'd1;
  localparam [1:0] OWNER_ZERO = 2'd2;

  // wipe requests
  localparam [1:0] WIPE_RESET = 2'd0;
  localparam [1:0] WIPE_TABLE = 2'd1;
  localparam [1:0] WIPE_LOAD = 2'd2;

  // The table build uses the lowest working RAM words as scratch until it is
  // done, so the wipe after reset clears them last.
  localparam TABLE_SCRATCH_MATRIX = CLASSES * K_MAX + CLASSES;
  localparam TABLE_SCRATCH_SPLIT = 4 * (CLASSES + 1) * ROWS;
  localparam TABLE_SCRATCH_WORDS = (TABLE_SCRATCH_MATRIX > TABLE_SCRATCH_SPLIT) ?
      TABLE_SCRATCH_MATRIX : TABLE_SCRATCH_SPLIT;
  localparam [31:0] TABLE_SCRATCH_FULL = TABLE_SCRATCH_WORDS;
  localparam [31:0] WRAM_LAST_FULL = WRAM_DEPTH - 1;
  // a load's vectors follow the service slot's temporaries
  localparam [31:0] SETUP_FIRST_FULL = (VEC_SLOT_BASE + SERVICE_SLOT * SLOT_VECS) * VEC_WORDS;
  localparam [31:0] SETUP_LAST_FULL = NVEC * VEC_WORDS - 1;
  localparam [31:0] SETUP_RS_FIRST_FULL = VEC_SETUP_BASE;
  localparam [31:0] SETUP_RS_LAST_FULL = NVEC - 1;
  localparam [31:0] CONTEXT_WORDS_FULL = CTX_VECS * VEC_WORDS;
  localparam [31:0] CTX_VECS_FULL = CTX_VECS;
  localparam [31:0] SCRATCH_BASE_FULL = KS_SCRATCH_BASE;
  localparam [31:0] SCRATCH_WORDS_FULL = KS_SCRATCH_WORDS;
  localparam [WADDR_W-1:0] TABLE_SCRATCH = TABLE_SCRATCH_FULL[WADDR_W-1:0];
  localparam [WADDR_W-1:0] WRAM_LAST = WRAM_LAST_FULL[WADDR_W-1:0];
  localparam [WADDR_W-1:0] SETUP_FIRST = SETUP_FIRST_FULL[WADDR_W-1:0];
  localparam [WADDR_W-1:0] SETUP_LAST = SETUP_LAST_FULL[WADDR_W-1:0];
  localparam [RS_W-1:0] SETUP_RS_FIRST = SETUP_RS_FIRST_FULL[RS_W-1:0];
  localparam [RS_W-1:0] SETUP_RS_LAST = SETUP_RS_LAST_FULL[RS_W-1:0];
  localparam [WADDR_W-1:0] CONTEXT_WORDS = CONTEXT_WORDS_FULL[WADDR_W-1:0];
  localparam [RS_W-1:0] CONTEXT_ENTRIES = CTX_VECS_FULL[RS_W-1:0];
  localparam [KS_ADDR_W-1:0] SCRATCH_BASE = SCRATCH_BASE_FULL[KS_ADDR_W-1:0];
  localparam [KS_ADDR_W-1:0] SCRATCH_WORDS = SCRATCH_WORDS_FULL[KS_ADDR_W-1:0];

  localparam KS_BANK_BASE_W = KS_ADDR_W + 1;
  localparam RS_END_W = RS_W + 1;

  reg [2:0] state;
  reg [1:0] owner;
  reg service_failed;
  reg [BANK_W-1:0] bank;
  reg [31:0] load_address;
  reg load_aborted;
  reg zero_pending;
  reg zero_landed;
  reg table_finished;
  reg [1:0] fences_open;

  // zeroize engine state
  reg zero_busy;
  reg zero_cram_busy;
  reg zero_cram_wait;
  reg [CADDR_W-1:0] zero_cram_addr;
  reg [CADDR_W-1:0] zero_cram_end;
  reg zero_ks_busy;
  reg [KS_BANK_BASE_W-1:0] zero_ks_addr;
  reg [KS_BANK_BASE_W-1:0] zero_ks_end;
  reg zero_rs_busy;
  reg [RS_END_W-1:0] zero_rs_addr;
  reg [RS_END_W-1:0] zero_rs_end;
  reg zero_start;
  reg zero_with_cram;
  reg [BANK_W-1:0] zero_target;

  wire load_accept = load_valid && load_ready;
  wire zero_accept = zero_valid && zero_ready;
  wire zero_finished = zero_busy && !zero_cram_busy && !zero_cram_wait && !zero_ks_busy &&
      !zero_rs_busy;

  assign zero_ready = (state == ST_IDLE) && ready;
  assign load_ready = (state == ST_IDLE) && ready && !zero_valid;

  // Long fences of the service slot come back in issue order, so a queue of
  // issuers sends each one to the owning engine or to one of the two wipes.
  localparam [1:0] ISSUER_ENGINE = 2'd0;
  localparam [1:0] ISSUER_SETUP = 2'd1;
  localparam [1:0] ISSUER_JOB = 2'd2;

  wire svc_accept;
  reg [1:0] issuer;
  wire [1:0] fence_issuer;
  wire fence_owner_valid;
  wire engine_fence = svc_fence && fence_owner_valid && (fence_issuer == ISSUER_ENGINE);
  wire setup_fence = svc_fence && fence_owner_valid && (fence_issuer == ISSUER_SETUP);
  wire job_fence = svc_fence && fence_owner_valid && (fence_issuer == ISSUER_JOB);
  wire owner_op_valid;
  wire owner_op_ready = svc_op_ready && (issuer == ISSUER_ENGINE);
  /* verilator lint_off UNUSEDSIGNAL */
  // the queue is deeper than the fences that can be open, which the checker asserts
  wire fence_owner_ready;
  wire [2:0] fence_owner_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sjp_fifo #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .WIDTH(2),
      .DEPTH(4),
      .COUNT_W(3)
  ) fence_owners (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(svc_accept && svc_op[LOP_FENCE]),
      .push_ready(fence_owner_ready),
      .push_data(issuer),
      .pop_valid(fence_owner_valid),
      .pop_ready(svc_fence),
      .pop_data(fence_issuer),
      .count(fence_owner_count)
  );

  // table engine
  reg table_start;
  wire table_done;
  wire table_op_valid;
  wire [LOP_W-1:0] table_op;

  sjp_keysetup_table #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) table_engine (
      .clk(clk),
      .rst_n(rst_n),
      .tb_start(table_start),
      /* verilator lint_off PINCONNECTEMPTY */
      // completion is taken from the done pulse
      .tb_busy(),
      /* verilator lint_on PINCONNECTEMPTY */
      .tb_done(table_done),
      .tb_op_valid(table_op_valid),
      .tb_op(table_op),
      .tb_op_ready(owner_op_ready && owner == OWNER_TABLE),
      .tb_fence(engine_fence && owner == OWNER_TABLE)
  );

  // load engine
  reg load_start;
  wire ld_busy;
  wire ld_finish;
  wire [2:0] ld_status;
  wire ld_op_valid;
  wire [LOP_W-1:0] ld_op;
  wire ld_rs_valid;
  wire [RS_W-1:0] ld_rs_addr;
  wire [31:0] ld_rs_data;
  wire ld_rs_copy;
  wire ld_private;
  wire ld_ks_valid;
  wire ld_ks_write;
  wire [KS_ADDR_W-1:0] ld_ks_addr;
  wire [63:0] ld_ks_wdata;
  wire load_owner = (owner == OWNER_LOAD);

  sjp_keysetup_load #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) load_engine (
      .clk(clk),
      .rst_n(rst_n),
      .ld_start(load_start),
      .ld_bank(bank),
      .ld_addr(load_address),
      .ld_abort(load_abort || service_failed),
      .ld_busy(ld_busy),
      .ld_finish(ld_finish),
      .ld_status(ld_status),
      .ld_words(load_words),
      .ld_class(load_class),
      .ld_ebits(load_ebits),
      .ld_e(load_e),
      .ld_private(ld_private),
      .rd_req_valid(rd_req_valid),
      .rd_req_addr(rd_req_addr),
      .rd_req_words(rd_req_words),
      .rd_req_ready(rd_req_ready),
      .rd_data_valid(rd_data_valid),
      .rd_data(rd_data),
      .rd_data_last(rd_data_last),
      .rd_data_error(rd_data_error),
      .rd_data_ready(rd_data_ready),
      .ks_req_valid(ld_ks_valid),
      .ks_req_write(ld_ks_write),
      .ks_req_addr(ld_ks_addr),
      .ks_req_wdata(ld_ks_wdata),
      .ks_req_ready(ks_req_ready && load_owner && !zero_ks_busy),
      .fc_req_valid(fc_req_valid),
      .fc_req_src_ks(fc_req_src_ks),
      .fc_req_src(fc_req_src),
      .fc_req_words(fc_req_words),
      .fc_req_class(fc_req_class),
      .fc_req_vec(fc_req_vec),
      .fc_req_rs(fc_req_rs),
      .fc_req_cmp(fc_req_cmp),
      .fc_req_cmp_addr(fc_req_cmp_addr),
      .fc_req_ready(fc_req_ready),
      .fc_done(fc_done),
      .fc_below(fc_below),
      .ld_op_valid(ld_op_valid),
      .ld_op(ld_op),
      .ld_op_ready(owner_op_ready && load_owner),
      .ld_fence(engine_fence && load_owner),
      .ld_prg_valid(svc_prg_valid),
      .ld_prg_desc(svc_prg_desc),
      .ld_prg_ready(svc_prg_ready),
      .ld_prg_done(svc_prg_done),
      .ld_rs_valid(ld_rs_valid),
      .ld_rs_addr(ld_rs_addr),
      .ld_rs_data(ld_rs_data),
      .ld_rs_copy(ld_rs_copy),
      .ld_rs_src(ks_rs_src),
      .ld_rs_ready(ks_rs_ready && load_owner && !zero_rs_busy),
      .ld_check_fail(check_fail)
  );

  // zeroize ops: CWRITE zeros over the bank region, the last one fenced
  wire zero_cram_last = (zero_cram_addr == zero_cram_end);
  wire zero_op_valid = zero_cram_busy;
  reg [LOP_W-1:0] zero_op;

  always @(*) begin
    zero_op = {LOP_W{1'b0}};
    zero_op[LOP_SLOT+:2] = SERVICE_SLOT[1:0];
    zero_op[LOP_KIND+:2] = LOP_KIND_CWRITE;
    zero_op[LOP_ALL_LANES] = 1'b1;
    zero_op[LOP_FENCE] = zero_cram_last;
    zero_op[LOP_CA+:CADDR_W] = zero_cram_addr;
  end

  // Service port: the owning engine, then the setup wipe, then a job's wipe.
  // An op that is offered stays offered until it is taken.
  reg [LOP_W-1:0] owner_op;
  reg offer_held;
  reg [1:0] offer_issuer;
  wire setup_op_valid;
  wire [LOP_W-1:0] setup_op;
  wire job_op_valid;
  wire [LOP_W-1:0] job_op;
  wire [1:0] issuer_pick = owner_op_valid ? ISSUER_ENGINE :
      setup_op_valid ? ISSUER_SETUP : ISSUER_JOB;
  wire setup_op_ready = svc_op_ready && (issuer == ISSUER_SETUP);
  wire job_op_ready = svc_op_ready && (issuer == ISSUER_JOB);

  assign svc_accept = svc_op_valid && svc_op_ready;
  assign owner_op_valid = (owner == OWNER_TABLE) ? table_op_valid :
      (owner == OWNER_LOAD) ? ld_op_valid : zero_op_valid;
  assign svc_op_valid = owner_op_valid || setup_op_valid || job_op_valid;

  always @(*) begin
    case (owner)
      OWNER_TABLE: owner_op = table_op;
      OWNER_LOAD: owner_op = ld_op;
      default: owner_op = zero_op;
    endcase
    issuer = offer_held ? offer_issuer : issuer_pick;
    case (issuer)
      ISSUER_ENGINE: svc_op = owner_op;
      ISSUER_SETUP: svc_op = setup_op;
      default: svc_op = job_op;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_held   <= 1'b0;
      offer_issuer <= ISSUER_ENGINE;
    end else begin
      offer_held   <= svc_op_valid && !svc_op_ready;
      offer_issuer <= issuer;
    end
  end

  // key store and redundant store writes: zeroize, the load, then the wipes
  wire zero_owner = (owner == OWNER_ZERO);
  wire load_ks = !zero_ks_busy && load_owner && ld_ks_valid;
  wire load_rs = !zero_rs_busy && load_owner && ld_rs_valid;
  wire job_ks_valid;
  wire [KS_ADDR_W-1:0] job_ks_addr;
  wire setup_rs_valid;
  wire [RS_W-1:0] setup_rs_addr;
  wire job_rs_valid;
  wire [RS_W-1:0] job_rs_addr;
  wire ks_engine = zero_ks_busy || load_ks;
  wire rs_engine = zero_rs_busy || load_rs;
  wire setup_rs = !rs_engine && setup_rs_valid;
  wire job_ks_ready = ks_req_ready && !ks_engine;
  wire setup_rs_ready = ks_rs_ready && !rs_engine;
  wire job_rs_ready = ks_rs_ready && !rs_engine && !setup_rs_valid;

  assign ks_req_valid = ks_engine || job_ks_valid;
  assign ks_req_write = load_ks ? ld_ks_write : 1'b1;
  assign ks_req_addr = zero_ks_busy ? zero_ks_addr[KS_ADDR_W-1:0] : load_ks ? ld_ks_addr :
      job_ks_addr;
  assign ks_req_wdata = load_ks ? ld_ks_wdata : 64'd0;
  assign ks_rs_valid = rs_engine || setup_rs_valid || job_rs_valid;
  assign ks_rs_addr = zero_rs_busy ? zero_rs_addr[RS_W-1:0] : load_rs ? ld_rs_addr :
      setup_rs ? setup_rs_addr : job_rs_addr;
  assign ks_rs_data = load_rs ? ld_rs_data : 32'd0;
  assign ks_rs_copy = load_rs && ld_rs_copy;

  // Setup wipe: after reset in two parts beside and after the table build,
  // and at the end of every load, where the load still counts as running.
  reg setup_start;
  reg [1:0] setup_kind;
  reg [WADDR_W-1:0] setup_wram_first;
  reg [WADDR_W-1:0] setup_wram_last;
  reg setup_rs_enable;
  reg setup_table_started;
  reg wipe_reset_done;
  reg wipe_table_done;
  reg wipe_load_done;
  wire setup_busy;
  wire setup_finished;
  /* verilator lint_off UNUSEDSIGNAL */
  // the setup wipe names no job slot
  wire [SLOTS-1:0] setup_hold;
  wire [SLOTS-1:0] setup_scrub;
  /* verilator lint_on UNUSEDSIGNAL */

  sjp_keysetup_wipe #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) setup_wipe (
      .clk(clk),
      .rst_n(rst_n),
      .wp_start(setup_start),
      .wp_wram_first(setup_wram_first),
      .wp_wram_last(setup_wram_last),
      .wp_rs_enable(setup_rs_enable),
      .wp_rs_first(SETUP_RS_FIRST),
      .wp_rs_last(SETUP_RS_LAST),
      .wp_ks_enable(1'b0),
      .wp_ks_first({KS_ADDR_W{1'b0}}),
      .wp_ks_last({KS_ADDR_W{1'b0}}),
      .wp_slots({SLOTS{1'b0}}),
      .wp_busy(setup_busy),
      .wp_done(setup_finished),
      .wp_op_valid(setup_op_valid),
      .wp_op(setup_op),
      .wp_op_ready(setup_op_ready),
      .wp_fence(setup_fence),
      .wp_rs_valid(setup_rs_valid),
      .wp_rs_addr(setup_rs_addr),
      .wp_rs_ready(setup_rs_ready),
      /* verilator lint_off PINCONNECTEMPTY */
      // no key store words in a setup wipe
      .wp_ks_valid(),
      .wp_ks_addr(),
      /* verilator lint_on PINCONNECTEMPTY */
      .wp_ks_ready(1'b0),
      .slot_hold(setup_hold),
      .slot_grant({SLOTS{1'b0}}),
      .slot_scrub(setup_scrub)
  );

  wire setup_idle = !setup_busy && !setup_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_start <= 1'b0;
      setup_kind <= WIPE_RESET;
      setup_wram_first <= {WADDR_W{1'b0}};
      setup_wram_last <= {WADDR_W{1'b0}};
      setup_rs_enable <= 1'b0;
      setup_table_started <= 1'b0;
      wipe_reset_done <= 1'b0;
      wipe_table_done <= 1'b0;
      wipe_load_done <= 1'b0;
    end else begin
      setup_start <= 1'b0;
      if (state == ST_RESET) begin
        setup_start <= 1'b1;
        setup_kind <= WIPE_RESET;
        setup_wram_first <= TABLE_SCRATCH;
        setup_wram_last <= WRAM_LAST;
        setup_rs_enable <= 1'b0;
        setup_table_started <= 1'b0;
        wipe_reset_done <= 1'b0;
        wipe_table_done <= 1'b0;
      end else if (setup_idle && wipe_reset_done && table_finished && !setup_table_started) begin
        setup_start <= 1'b1;
        setup_kind <= WIPE_TABLE;
        setup_wram_first <= {WADDR_W{1'b0}};
        setup_wram_last <= TABLE_SCRATCH - 1'b1;
        setup_table_started <= 1'b1;
      end else if (ld_finish) begin
        setup_start <= 1'b1;
        setup_kind <= WIPE_LOAD;
        setup_wram_first <= SETUP_FIRST;
        setup_wram_last <= SETUP_LAST;
        setup_rs_enable <= 1'b1;
      end

      if (setup_finished) begin
        case (setup_kind)
          WIPE_RESET: wipe_reset_done <= 1'b1;
          WIPE_TABLE: wipe_table_done <= 1'b1;
          default: wipe_load_done <= 1'b1;
        endcase
      end
      if (ld_finish) wipe_load_done <= 1'b0;
    end
  end

  // Job wipe: a private job's vectors, their redundant entries, the context's
  // key store scratch area, then the temporaries of each job slot in turn.
  reg job_start;
  reg [WADDR_W-1:0] job_wram_first;
  reg [RS_W-1:0] job_rs_first;
  reg [KS_ADDR_W-1:0] job_ks_first;
  wire job_busy;
  wire job_finished;
  /* verilator lint_off UNUSEDSIGNAL */
  // the service slot is cleared with the load
  wire [SLOTS-1:0] job_hold;
  wire [SLOTS-1:0] job_scrub;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WADDR_W-1:0] context_first = {{(WADDR_W - CTX_W) {1'b0}}, wipe_ctx} * CONTEXT_WORDS;
  wire [RS_W-1:0] context_rs_first = {{(RS_W - CTX_W) {1'b0}}, wipe_ctx} * CONTEXT_ENTRIES;
  wire [KS_ADDR_W-1:0] context_ks_first = SCRATCH_BASE +
      {{(KS_ADDR_W - CTX_W) {1'b0}}, wipe_ctx} * SCRATCH_WORDS;

  sjp_keysetup_wipe #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) job_wipe (
      .clk(clk),
      .rst_n(rst_n),
      .wp_start(job_start),
      .wp_wram_first(job_wram_first),
      .wp_wram_last(job_wram_first + CONTEXT_WORDS - 1'b1),
      .wp_rs_enable(1'b1),
      .wp_rs_first(job_rs_first),
      .wp_rs_last(job_rs_first + CONTEXT_ENTRIES - 1'b1),
      .wp_ks_enable(1'b1),
      .wp_ks_first(job_ks_first),
      .wp_ks_last(job_ks_first + SCRATCH_WORDS - 1'b1),
      .wp_slots({1'b0, {JOB_SLOTS{1'b1}}}),
      .wp_busy(job_busy),
      .wp_done(job_finished),
      .wp_op_valid(job_op_valid),
      .wp_op(job_op),
      .wp_op_ready(job_op_ready),
      .wp_fence(job_fence),
      .wp_rs_valid(job_rs_valid),
      .wp_rs_addr(job_rs_addr),
      .wp_rs_ready(job_rs_ready),
      .wp_ks_valid(job_ks_valid),
      .wp_ks_addr(job_ks_addr),
      .wp_ks_ready(job_ks_ready),
      .slot_hold(job_hold),
      .slot_grant({1'b0, job_hold_grant}),
      .slot_scrub(job_scrub)
  );

  assign wipe_ready = ready && !job_busy && !job_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_start <= 1'b0;
      job_wram_first <= {WADDR_W{1'b0}};
      job_rs_first <= {RS_W{1'b0}};
      job_ks_first <= {KS_ADDR_W{1'b0}};
      wipe_done <= 1'b0;
    end else begin
      job_start <= wipe_valid && wipe_ready;
      if (wipe_valid && wipe_ready) begin
        job_wram_first <= context_first;
        job_rs_first   <= context_rs_first;
        job_ks_first   <= context_ks_first;
      end
      wipe_done <= job_finished;
    end
  end

  // The service slot is idle while its own load is wiped, so the m_r words
  // of the load's last products are cleared then. A job slot is cleared while
  // the lane arbiter holds it empty for a job's wipe. Every slot is cleared
  // before READY, because script words keep their values through a reset,
  // even one in the middle of a load.
  assign job_hold_request = job_hold[JOB_SLOTS-1:0];
  assign slot_scrub = {
    (setup_busy && (setup_kind == WIPE_LOAD)) || (state == ST_INIT),
    job_scrub[JOB_SLOTS-1:0] | {JOB_SLOTS{state == ST_INIT}}
  };

  // A load aborted while its slot is cleared never starts the engine, so its
  // key type comes from the status.
  assign load_private = ld_private && (load_status == ST_OK);

  // zeroize engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_busy <= 1'b0;
      zero_cram_busy <= 1'b0;
      zero_cram_wait <= 1'b0;
      zero_cram_addr <= {CADDR_W{1'b0}};
      zero_cram_end <= {CADDR_W{1'b0}};
      zero_ks_busy <= 1'b0;
      zero_ks_addr <= {KS_BANK_BASE_W{1'b0}};
      zero_ks_end <= {KS_BANK_BASE_W{1'b0}};
      zero_rs_busy <= 1'b0;
      zero_rs_addr <= {RS_END_W{1'b0}};
      zero_rs_end <= {RS_END_W{1'b0}};
    end else begin
      if (zero_start) begin
        zero_busy <= 1'b1;
        zero_ks_busy <= 1'b1;
        zero_rs_busy <= 1'b1;
        if (zero_with_cram) begin
          zero_cram_busy <= 1'b1;
          zero_cram_addr <= CRAM_BANK[CADDR_W-1:0] + zero_target * BANK_WORDS[CADDR_W-1:0];
          zero_cram_end <= CRAM_BANK[CADDR_W-1:0] + zero_target * BANK_WORDS[CADDR_W-1:0] +
              BANK_WORDS[CADDR_W-1:0] - 1'b1;
          zero_ks_addr <= zero_target * KS_BANK_WORDS[KS_BANK_BASE_W-1:0];
          zero_ks_end <= zero_target * KS_BANK_WORDS[KS_BANK_BASE_W-1:0] +
              KS_BANK_WORDS[KS_BANK_BASE_W-1:0] - 1'b1;
          zero_rs_addr <= RS_BANK_BASE[RS_END_W-1:0] + zero_target * BANK_SCALARS[RS_END_W-1:0];
          zero_rs_end <= RS_BANK_BASE[RS_END_W-1:0] + zero_target * BANK_SCALARS[RS_END_W-1:0] +
              BANK_SCALARS[RS_END_W-1:0] - 1'b1;
        end else begin
          // after reset: every bank of both stores, the table engine clears the RAMs
          zero_ks_addr <= {KS_BANK_BASE_W{1'b0}};
          zero_ks_end  <= KS_DEPTH[KS_BANK_BASE_W-1:0] - 1'b1;
          zero_rs_addr <= {RS_END_W{1'b0}};
          zero_rs_end  <= RS_DEPTH[RS_END_W-1:0] - 1'b1;
        end
      end
      if (zero_finished) zero_busy <= 1'b0;

      if (zero_cram_busy && owner_op_ready && zero_owner) begin
        zero_cram_addr <= zero_cram_addr + 1'b1;
        if (zero_cram_last) begin
          zero_cram_busy <= 1'b0;
          zero_cram_wait <= 1'b1;
        end
      end
      if (zero_cram_wait && engine_fence) zero_cram_wait <= 1'b0;

      if (zero_ks_busy && ks_req_ready) begin
        zero_ks_addr <= zero_ks_addr + 1'b1;
        if (zero_ks_addr == zero_ks_end) zero_ks_busy <= 1'b0;
      end
      if (zero_rs_busy && ks_rs_ready) begin
        zero_rs_addr <= zero_rs_addr + 1'b1;
        if (zero_rs_addr == zero_rs_end) zero_rs_busy <= 1'b0;
      end
    end
  end

  // fences of the owning engines in flight on the service slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fences_open <= 2'd0;
    else
      fences_open <= fences_open + ((owner_op_ready && owner_op[LOP_FENCE]) ? 2'd1 : 2'd0) -
          (engine_fence ? 2'd1 : 2'd0);
  end

  // The service port's owner follows the request state, which names all its
  // encodings, so no upset of a separate owner register can leave the port
  // to nobody.
  always @(*) begin
    case (state)
      ST_LOAD, ST_LOAD_WIPE: owner = OWNER_LOAD;
      ST_LOAD_CLEAR, ST_LOAD_ZERO, ST_ZERO: owner = OWNER_ZERO;
      default: owner = OWNER_TABLE;
    endcase
  end

  // A failed program of the service slot, or an error of a conversion from
  // the key store, comes only from a fault. The request it meets ends with an
  // error, and the flag is cleared as the next request is taken.
  wire fault_seen = (svc_prg_done && svc_prg_fail) || (fc_done && fc_bus_error);
  wire service_fault = service_failed || fault_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) service_failed <= 1'b0;
    else if (state == ST_ZERO && zero_finished) service_failed <= 1'b0;
    else if (fault_seen) service_failed <= 1'b1;
    else if (zero_accept || load_accept) service_failed <= 1'b0;
  end

  // request handling

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_RESET;
      bank <= {BANK_W{1'b0}};
      load_address <= 32'd0;
      load_aborted <= 1'b0;
      zero_pending <= 1'b0;
      zero_landed <= 1'b0;
      ready <= 1'b0;
      table_start <= 1'b0;
      table_finished <= 1'b0;
      load_start <= 1'b0;
      load_done <= 1'b0;
      load_status <= ST_OK;
      zero_done <= 1'b0;
      zero_start <= 1'b0;
      zero_with_cram <= 1'b0;
      zero_target <= {BANK_W{1'b0}};
    end else begin
      table_start <= 1'b0;
      load_start  <= 1'b0;
      load_done   <= 1'b0;
      zero_done   <= 1'b0;
      zero_start  <= 1'b0;
      if (table_done) table_finished <= 1'b1;
      if (load_abort && (state == ST_LOAD_CLEAR || state == ST_LOAD || state == ST_LOAD_ZERO ||
                         state == ST_LOAD_WIPE))
        load_aborted <= 1'b1;

      case (state)
        ST_RESET: begin
          state <= ST_INIT;
          table_start <= 1'b1;
          zero_start <= 1'b1;
          zero_with_cram <= 1'b0;
        end
        ST_INIT: begin
          if (table_finished && !zero_busy && !zero_start && wipe_table_done && !service_fault) begin
            ready <= 1'b1;
            state <= ST_IDLE;
          end
        end

        ST_IDLE: begin
          if (zero_accept) begin
            state <= ST_ZERO;
            zero_target <= zero_bank;
            zero_with_cram <= 1'b1;
            zero_start <= 1'b1;
          end else if (load_accept) begin
            state <= ST_LOAD_CLEAR;
            bank <= load_bank;
            load_address <= load_addr;
            load_aborted <= 1'b0;
            zero_target <= load_bank;
            zero_with_cram <= 1'b1;
            zero_start <= 1'b1;
          end
        end

        // A load may replace a staged key of another size, so we clear the
        // whole bank first and leave nothing of the old key in unused rows.
        ST_LOAD_CLEAR: begin
          if (zero_finished) begin
            if (load_aborted || load_abort) begin
              state <= ST_IDLE;
              load_status <= ST_ABORTED;
              load_done <= 1'b1;
            end else if (service_fault) begin
              state <= ST_IDLE;
              load_status <= ST_KEY_INVALID;
              load_done <= 1'b1;
            end else begin
              state <= ST_LOAD;
              load_start <= 1'b1;
            end
          end
        end

        // The load engine finishes only once its work has drained, and its
        // setup vectors are wiped before the load reports, whatever its status.
        ST_LOAD: begin
          if (ld_finish) begin
            load_status <= service_fault ? ST_KEY_INVALID : ld_status;
            zero_landed <= 1'b0;
            if (ld_status != ST_OK || service_fault) begin
              state <= ST_LOAD_ZERO;
              zero_target <= bank;
              zero_with_cram <= 1'b1;
              zero_pending <= 1'b1;
            end else begin
              state <= ST_LOAD_WIPE;
            end
          end
        end
        ST_LOAD_WIPE: begin
          if (load_aborted || load_abort) begin
            load_status <= ST_ABORTED;
            state <= ST_LOAD_ZERO;
            zero_target <= bank;
            zero_with_cram <= 1'b1;
            zero_pending <= 1'b1;
          end else if (service_fault) begin
            load_status <= ST_KEY_INVALID;
            state <= ST_LOAD_ZERO;
            zero_target <= bank;
            zero_with_cram <= 1'b1;
            zero_pending <= 1'b1;
          end else if (wipe_load_done) begin
            state <= ST_IDLE;
            load_done <= 1'b1;
          end
        end
        // Zeroize only once every earlier write into the bank has landed.
        ST_LOAD_ZERO: begin
          if (zero_pending && !ld_busy && fences_open == 2'd0) begin
            zero_pending <= 1'b0;
            zero_start   <= 1'b1;
          end
          if (load_aborted) load_status <= ST_ABORTED;
          if (zero_finished) zero_landed <= 1'b1;
          if ((zero_finished || zero_landed) && wipe_load_done) begin
            state <= ST_IDLE;
            load_done <= 1'b1;
            if (load_aborted || load_abort) load_status <= ST_ABORTED;
            else if (service_fault) load_status <= ST_KEY_INVALID;
          end
        end

        // A fault of the service slot during the clear stalls its writes but
        // loses none, and we run the clear once more to be sure of the bank.
        ST_ZERO: begin
          if (zero_finished && service_fault) begin
            zero_start <= 1'b1;
          end else if (zero_finished) begin
            state <= ST_IDLE;
            zero_done <= 1'b1;
          end
        end

        default: state <= ST_RESET;
      endcase
    end
  end

endmodule
