// Exponentiation controller: one job engine per context and the shared
// front ends to the forward converter (port 0), the reverse converter and a
// key store read client. Each converter front end grants one conversion at a
// time, round-robin across the contexts that ask, holds the owner until the
// converter's done and routes that done back. The key store front end passes
// one read per cycle and routes each response to its engine in order, and the
// wipe front end passes one private job's wipe at a time to key setup. Product
// requests go straight from each engine to the lane arbiter of the context
// manager.
module sjp_expctl (
    clk,
    rst_n,
    job_valid,
    job_op,
    job_bank,
    job_private,
    job_src,
    job_dst,
    job_words,
    job_class,
    job_ebits,
    job_e,
    job_ready,
    job_done,
    job_status,
    job_abort,
    prod_valid,
    prod_desc,
    prod_ready,
    prod_done,
    prod_fail,
    fc_req_valid,
    fc_req_src_ks,
    fc_req_src,
    fc_req_words,
    fc_req_class,
    fc_req_vec,
    fc_req_rs,
    fc_req_cmp,
    fc_req_cmp_addr,
    fc_req_clear,
    fc_req_ready,
    fc_done,
    fc_below,
    fc_bus_error,
    rc_req_valid,
    rc_req_vec,
    rc_req_class,
    rc_req_words,
    rc_req_n_addr,
    rc_req_dst,
    rc_req_sink_ks,
    rc_req_exact,
    rc_req_ready,
    rc_done,
    rc_bus_error,
    rc_abort,
    ks_req_valid,
    ks_req_addr,
    ks_req_ready,
    ks_rsp_valid,
    ks_rsp_data,
    wipe_req_valid,
    wipe_req_ctx,
    wipe_req_ready,
    wipe_done
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  // Each module uses only part of the shared parameter set.
  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // jobs
  input [CONTEXTS-1:0] job_valid;
  input [4*CONTEXTS-1:0] job_op;
  input [BANK_W*CONTEXTS-1:0] job_bank;
  input [CONTEXTS-1:0] job_private;
  input [ADDR_W*CONTEXTS-1:0] job_src;
  input [ADDR_W*CONTEXTS-1:0] job_dst;
  input [WORDS_W*CONTEXTS-1:0] job_words;
  input [CLASS_W*CONTEXTS-1:0] job_class;
  input [7*CONTEXTS-1:0] job_ebits;
  input [64*CONTEXTS-1:0] job_e;
  output [CONTEXTS-1:0] job_ready;
  output [CONTEXTS-1:0] job_done;
  output [3*CONTEXTS-1:0] job_status;
  input [CONTEXTS-1:0] job_abort;

  // products
  output [CONTEXTS-1:0] prod_valid;
  output [PRG_W*CONTEXTS-1:0] prod_desc;
  input [CONTEXTS-1:0] prod_ready;
  input [CONTEXTS-1:0] prod_done;
  input [CONTEXTS-1:0] prod_fail;

  // forward converter port 0
  output reg fc_req_valid;
  output reg fc_req_src_ks;
  output reg [ADDR_W-1:0] fc_req_src;
  output reg [WORDS_W-1:0] fc_req_words;
  output reg [CLASS_W-1:0] fc_req_class;
  output reg [VEC_W-1:0] fc_req_vec;
  output [RS_W-1:0] fc_req_rs;
  output reg fc_req_cmp;
  output reg [KS_ADDR_W-1:0] fc_req_cmp_addr;
  output reg fc_req_clear;
  input fc_req_ready;
  input fc_done;
  input fc_below;
  input fc_bus_error;

  // reverse converter
  output reg rc_req_valid;
  output reg [VEC_W-1:0] rc_req_vec;
  output reg [CLASS_W-1:0] rc_req_class;
  output reg [WORDS_W-1:0] rc_req_words;
  output reg [KS_ADDR_W-1:0] rc_req_n_addr;
  output reg [ADDR_W-1:0] rc_req_dst;
  output reg rc_req_sink_ks;
  output reg rc_req_exact;
  input rc_req_ready;
  input rc_done;
  input rc_bus_error;
  output reg rc_abort;

  // key store reads
  output reg ks_req_valid;
  output reg [KS_ADDR_W-1:0] ks_req_addr;
  input ks_req_ready;
  input ks_rsp_valid;
  input [63:0] ks_rsp_data;

  // wipes of private jobs
  output reg wipe_req_valid;
  output reg [CTX_W-1:0] wipe_req_ctx;
  input wipe_req_ready;
  input wipe_done;

  // engine side of the front ends
  wire [CONTEXTS-1:0] exp_rc_stop;
  wire [CONTEXTS-1:0] exp_fc_request;
  wire [CONTEXTS-1:0] exp_rc_request;
  wire [CONTEXTS-1:0] exp_ks_request;
  wire [CONTEXTS-1:0] exp_fc_grant;
  wire [CONTEXTS-1:0] exp_rc_grant;
  wire [CONTEXTS-1:0] exp_ks_grant;
  wire [CONTEXTS-1:0] exp_fc_done;
  wire [CONTEXTS-1:0] exp_rc_done;
  wire [CONTEXTS-1:0] exp_ks_rsp_valid;
  wire [ADDR_W*CONTEXTS-1:0] exp_fc_src;
  wire [CONTEXTS-1:0] exp_fc_src_ks;
  wire [WORDS_W*CONTEXTS-1:0] exp_fc_words;
  wire [CLASS_W*CONTEXTS-1:0] exp_fc_class;
  wire [VEC_W*CONTEXTS-1:0] exp_fc_vec;
  wire [CONTEXTS-1:0] exp_fc_cmp;
  wire [CONTEXTS-1:0] exp_fc_clear;
  wire [KS_ADDR_W*CONTEXTS-1:0] exp_n_addr;
  wire [VEC_W*CONTEXTS-1:0] exp_rc_vec;
  wire [CLASS_W*CONTEXTS-1:0] exp_rc_class;
  wire [WORDS_W*CONTEXTS-1:0] exp_rc_words;
  wire [KS_ADDR_W*CONTEXTS-1:0] exp_rc_n_addr;
  wire [ADDR_W*CONTEXTS-1:0] exp_rc_dst;
  wire [CONTEXTS-1:0] exp_rc_sink_ks;
  wire [CONTEXTS-1:0] exp_rc_exact;
  wire [KS_ADDR_W*CONTEXTS-1:0] exp_ks_addr;
  wire [CONTEXTS-1:0] exp_wipe_request;
  wire [CONTEXTS-1:0] exp_wipe_grant;
  wire [CONTEXTS-1:0] exp_wipe_done;

  // job engines
  genvar c;
  generate
    for (c = 0; c < CONTEXTS; c = c + 1) begin : gen_context
      sjp_exp_job #(
          .LANES(LANES),
          .CONTEXTS(CONTEXTS),
          .MAX_BITS(MAX_BITS),
          .CONTEXT(c)
      ) u_job (
          .clk(clk),
          .rst_n(rst_n),
          .job_valid(job_valid[c]),
          .job_op(job_op[4*c+:4]),
          .job_bank(job_bank[BANK_W*c+:BANK_W]),
          .job_private(job_private[c]),
          .job_src(job_src[ADDR_W*c+:ADDR_W]),
          .job_dst(job_dst[ADDR_W*c+:ADDR_W]),
          .job_words(job_words[WORDS_W*c+:WORDS_W]),
          .job_class(job_class[CLASS_W*c+:CLASS_W]),
          .job_ebits(job_ebits[7*c+:7]),
          .job_e(job_e[64*c+:64]),
          .job_ready(job_ready[c]),
          .job_done(job_done[c]),
          .job_status(job_status[3*c+:3]),
          .job_abort(job_abort[c]),
          .exp_rc_stop(exp_rc_stop[c]),
          .prod_valid(prod_valid[c]),
          .prod_desc(prod_desc[PRG_W*c+:PRG_W]),
          .prod_ready(prod_ready[c]),
          .prod_done(prod_done[c]),
          .prod_fail(prod_fail[c]),
          .exp_fc_request(exp_fc_request[c]),
          .exp_fc_grant(exp_fc_grant[c]),
          .exp_fc_done(exp_fc_done[c]),
          .exp_fc_below(fc_below),
          .exp_fc_bus_error(fc_bus_error),
          .exp_fc_src(exp_fc_src[ADDR_W*c+:ADDR_W]),
          .exp_fc_src_ks(exp_fc_src_ks[c]),
          .exp_fc_words(exp_fc_words[WORDS_W*c+:WORDS_W]),
          .exp_fc_class(exp_fc_class[CLASS_W*c+:CLASS_W]),
          .exp_fc_vec(exp_fc_vec[VEC_W*c+:VEC_W]),
          .exp_fc_cmp(exp_fc_cmp[c]),
          .exp_fc_clear(exp_fc_clear[c]),
          .exp_n_addr(exp_n_addr[KS_ADDR_W*c+:KS_ADDR_W]),
          .exp_rc_request(exp_rc_request[c]),
          .exp_rc_grant(exp_rc_grant[c]),
          .exp_rc_done(exp_rc_done[c]),
          .exp_rc_bus_error(rc_bus_error),
          .exp_rc_vec(exp_rc_vec[VEC_W*c+:VEC_W]),
          .exp_rc_class(exp_rc_class[CLASS_W*c+:CLASS_W]),
          .exp_rc_words(exp_rc_words[WORDS_W*c+:WORDS_W]),
          .exp_rc_n_addr(exp_rc_n_addr[KS_ADDR_W*c+:KS_ADDR_W]),
          .exp_rc_dst(exp_rc_dst[ADDR_W*c+:ADDR_W]),
          .exp_rc_sink_ks(exp_rc_sink_ks[c]),
          .exp_rc_exact(exp_rc_exact[c]),
          .exp_ks_request(exp_ks_request[c]),
          .exp_ks_addr(exp_ks_addr[KS_ADDR_W*c+:KS_ADDR_W]),
          .exp_ks_grant(exp_ks_grant[c]),
          .exp_ks_rsp_valid(exp_ks_rsp_valid[c]),
          .exp_ks_rsp_data(ks_rsp_data),
          .exp_wipe_request(exp_wipe_request[c]),
          .exp_wipe_grant(exp_wipe_grant[c]),
          .exp_wipe_done(exp_wipe_done[c])
      );
    end
  endgenerate

  // forward converter front end
  reg fc_busy;
  reg [CTX_W-1:0] fc_owner;
  wire fc_free = !fc_busy || fc_done;
  wire fc_grant_valid;
  wire [CTX_W-1:0] fc_grant_index;
  wire [CONTEXTS-1:0] fc_grant;
  wire fc_take = fc_free && fc_grant_valid;

  sjp_rr_arbiter #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .REQUESTERS(CONTEXTS)
  ) u_fc_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(exp_fc_request),
      .advance(fc_take),
      .grant(fc_grant),
      .grant_valid(fc_grant_valid),
      .grant_index(fc_grant_index)
  );

  assign exp_fc_grant = fc_take ? fc_grant : {CONTEXTS{1'b0}};
  assign exp_fc_done = (fc_busy && fc_done) ? ({{(CONTEXTS - 1) {1'b0}}, 1'b1} << fc_owner) :
      {CONTEXTS{1'b0}};
  assign fc_req_rs = {{(RS_W - VEC_W) {1'b0}}, fc_req_vec};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_busy <= 1'b0;
      fc_owner <= {CTX_W{1'b0}};
      fc_req_valid <= 1'b0;
      fc_req_src_ks <= 1'b0;
      fc_req_src <= {ADDR_W{1'b0}};
      fc_req_words <= {WORDS_W{1'b0}};
      fc_req_class <= {CLASS_W{1'b0}};
      fc_req_vec <= {VEC_W{1'b0}};
      fc_req_cmp <= 1'b0;
      fc_req_cmp_addr <= {KS_ADDR_W{1'b0}};
      fc_req_clear <= 1'b0;
    end else if (fc_take) begin
      fc_busy <= 1'b1;
      fc_owner <= fc_grant_index;
      fc_req_valid <= 1'b1;
      fc_req_src_ks <= exp_fc_src_ks[fc_grant_index];
      fc_req_src <= exp_fc_src[ADDR_W*fc_grant_index+:ADDR_W];
      fc_req_words <= exp_fc_words[WORDS_W*fc_grant_index+:WORDS_W];
      fc_req_class <= exp_fc_class[CLASS_W*fc_grant_index+:CLASS_W];
      fc_req_vec <= exp_fc_vec[VEC_W*fc_grant_index+:VEC_W];
      fc_req_cmp <= exp_fc_cmp[fc_grant_index];
      fc_req_cmp_addr <= exp_n_addr[KS_ADDR_W*fc_grant_index+:KS_ADDR_W];
      fc_req_clear <= exp_fc_clear[fc_grant_index];
    end else begin
      if (fc_done) fc_busy <= 1'b0;
      if (fc_req_ready) fc_req_valid <= 1'b0;
    end
  end

  // reverse converter front end
  reg rc_busy;
  reg [CTX_W-1:0] rc_owner;
  wire rc_free = !rc_busy || rc_done;
  wire rc_grant_valid;
  wire [CTX_W-1:0] rc_grant_index;
  wire [CONTEXTS-1:0] rc_grant;
  wire rc_take = rc_free && rc_grant_valid;

  sjp_rr_arbiter #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .REQUESTERS(CONTEXTS)
  ) u_rc_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(exp_rc_request),
      .advance(rc_take),
      .grant(rc_grant),
      .grant_valid(rc_grant_valid),
      .grant_index(rc_grant_index)
  );

  assign exp_rc_grant = rc_take ? rc_grant : {CONTEXTS{1'b0}};
  assign exp_rc_done = (rc_busy && rc_done) ? ({{(CONTEXTS - 1) {1'b0}}, 1'b1} << rc_owner) :
      {CONTEXTS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_busy <= 1'b0;
      rc_owner <= {CTX_W{1'b0}};
      rc_req_valid <= 1'b0;
      rc_req_vec <= {VEC_W{1'b0}};
      rc_req_class <= {CLASS_W{1'b0}};
      rc_req_words <= {WORDS_W{1'b0}};
      rc_req_n_addr <= {KS_ADDR_W{1'b0}};
      rc_req_dst <= {ADDR_W{1'b0}};
      rc_req_sink_ks <= 1'b0;
      rc_req_exact <= 1'b0;
    end else if (rc_take) begin
      rc_busy <= 1'b1;
      rc_owner <= rc_grant_index;
      rc_req_valid <= 1'b1;
      rc_req_vec <= exp_rc_vec[VEC_W*rc_grant_index+:VEC_W];
      rc_req_class <= exp_rc_class[CLASS_W*rc_grant_index+:CLASS_W];
      rc_req_words <= exp_rc_words[WORDS_W*rc_grant_index+:WORDS_W];
      rc_req_n_addr <= exp_rc_n_addr[KS_ADDR_W*rc_grant_index+:KS_ADDR_W];
      rc_req_dst <= exp_rc_dst[ADDR_W*rc_grant_index+:ADDR_W];
      rc_req_sink_ks <= exp_rc_sink_ks[rc_grant_index];
      rc_req_exact <= exp_rc_exact[rc_grant_index];
    end else begin
      if (rc_done) rc_busy <= 1'b0;
      if (rc_req_ready) rc_req_valid <= 1'b0;
    end
  end

  // The abort is registered so that rc_abort has no path from job_abort.
  // A granted engine was not aborted at its grant, so the cycle of delay
  // only postpones the stop of a conversion that is already running. The
  // scratch conversions of a private job are never stopped.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rc_abort <= 1'b0;
    else rc_abort <= rc_busy && !rc_done && exp_rc_stop[rc_owner];
  end

  // wipe front end
  reg wipe_busy;
  reg [CTX_W-1:0] wipe_owner;
  wire wipe_free = !wipe_busy || wipe_done;
  wire wipe_grant_valid;
  wire [CTX_W-1:0] wipe_grant_index;
  wire [CONTEXTS-1:0] wipe_grant;
  wire wipe_take = wipe_free && wipe_grant_valid;

  sjp_rr_arbiter #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .REQUESTERS(CONTEXTS)
  ) u_wipe_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(exp_wipe_request),
      .advance(wipe_take),
      .grant(wipe_grant),
      .grant_valid(wipe_grant_valid),
      .grant_index(wipe_grant_index)
  );

  assign exp_wipe_grant = wipe_take ? wipe_grant : {CONTEXTS{1'b0}};
  assign exp_wipe_done = (wipe_busy && wipe_done) ?
      ({{(CONTEXTS - 1) {1'b0}}, 1'b1} << wipe_owner) : {CONTEXTS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_busy <= 1'b0;
      wipe_owner <= {CTX_W{1'b0}};
      wipe_req_valid <= 1'b0;
      wipe_req_ctx <= {CTX_W{1'b0}};
    end else if (wipe_take) begin
      wipe_busy <= 1'b1;
      wipe_owner <= wipe_grant_index;
      wipe_req_valid <= 1'b1;
      wipe_req_ctx <= wipe_grant_index;
    end else begin
      if (wipe_done) wipe_busy <= 1'b0;
      if (wipe_req_ready) wipe_req_valid <= 1'b0;
    end
  end

  // key store front end
  localparam KS_OWNERS = 4;
  localparam KS_COUNT_W = 3;

  wire ks_grant_valid;
  wire [CTX_W-1:0] ks_grant_index;
  wire [CONTEXTS-1:0] ks_grant;
  // the queue never fills, which the checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  wire ks_owner_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ks_owner_valid;
  wire [CTX_W-1:0] ks_owner_head;
  wire [KS_COUNT_W-1:0] ks_owner_count;
  reg [CTX_W-1:0] ks_req_owner;

  // A read is taken only while the owner queue has room for it and for the
  // one still offered, so that no response can arrive without its owner.
  wire ks_room = (ks_owner_count <= KS_OWNERS[KS_COUNT_W-1:0] - 3'd2);
  wire ks_accept = ks_req_valid && ks_req_ready;
  wire ks_take = (!ks_req_valid || ks_req_ready) && ks_room && ks_grant_valid;

  sjp_rr_arbiter #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .REQUESTERS(CONTEXTS)
  ) u_ks_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(exp_ks_request),
      .advance(ks_take),
      .grant(ks_grant),
      .grant_valid(ks_grant_valid),
      .grant_index(ks_grant_index)
  );

  assign exp_ks_grant = ks_take ? ks_grant : {CONTEXTS{1'b0}};
  assign exp_ks_rsp_valid = (ks_rsp_valid && ks_owner_valid) ?
      ({{(CONTEXTS - 1) {1'b0}}, 1'b1} << ks_owner_head) : {CONTEXTS{1'b0}};

  sjp_fifo #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .WIDTH(CTX_W),
      .DEPTH(KS_OWNERS),
      .COUNT_W(KS_COUNT_W)
  ) u_ks_owners (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(ks_accept),
      .push_ready(ks_owner_ready),
      .push_data(ks_req_owner),
      .pop_valid(ks_owner_valid),
      .pop_ready(ks_rsp_valid),
      .pop_data(ks_owner_head),
      .count(ks_owner_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ks_req_valid <= 1'b0;
      ks_req_addr  <= {KS_ADDR_W{1'b0}};
      ks_req_owner <= {CTX_W{1'b0}};
    end else if (ks_take) begin
      ks_req_valid <= 1'b1;
      ks_req_addr  <= exp_ks_addr[KS_ADDR_W*ks_grant_index+:KS_ADDR_W];
      ks_req_owner <= ks_grant_index;
    end else if (ks_req_ready) begin
      ks_req_valid <= 1'b0;
    end
  end

endmodule
