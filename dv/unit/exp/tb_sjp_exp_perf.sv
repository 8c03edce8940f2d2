// Cycle count of RSA_PRIVATE on the controller, the lane arbiter, the
// sequencer, the lane array, the converters and the key store
`timescale 1ns / 1ps

module tb_sjp_exp_perf;
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The lanes compute on whatever their RAMs hold, which does not change
  // their timing. Memory answers a read after READ_LATENCY cycles and then
  // one beat per cycle, and acknowledges a write WRITE_LATENCY cycles after
  // its last beat. The sequencer runs every program kind as a product.
  localparam READ_LATENCY = 40;
  localparam WRITE_LATENCY = 20;
  localparam SIZE = 2048;
  localparam TARGET = (LANES >= 32) ? 450000 : 1600000;
  localparam LIMIT = 4 * TARGET;

  logic clk;
  logic rst_n;
  int passed;
  int failed;
  longint cycle;
  longint busy_cycles;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // controller
  logic [CONTEXTS-1:0] job_valid;
  logic [4*CONTEXTS-1:0] job_op;
  logic [BANK_W*CONTEXTS-1:0] job_bank;
  logic [CONTEXTS-1:0] job_private;
  logic [ADDR_W*CONTEXTS-1:0] job_src;
  logic [ADDR_W*CONTEXTS-1:0] job_dst;
  logic [WORDS_W*CONTEXTS-1:0] job_words;
  logic [CLASS_W*CONTEXTS-1:0] job_class;
  logic [7*CONTEXTS-1:0] job_ebits;
  logic [64*CONTEXTS-1:0] job_e;
  wire [CONTEXTS-1:0] job_ready;
  wire [CONTEXTS-1:0] job_done;
  wire [3*CONTEXTS-1:0] job_status;
  wire [CONTEXTS-1:0] prod_valid;
  wire [PRG_W*CONTEXTS-1:0] prod_desc;
  wire [CONTEXTS-1:0] prod_ready;
  wire [CONTEXTS-1:0] prod_done;
  wire [JOB_SLOTS-1:0] prg_valid;
  wire [JOB_SLOTS*PRG_W-1:0] prg_desc;
  wire [JOB_SLOTS-1:0] prg_ready;
  wire [JOB_SLOTS-1:0] prg_done;

  // converters
  wire [1:0] fc_req_valid;
  wire [1:0] fc_req_src_ks;
  wire [2*ADDR_W-1:0] fc_req_src;
  wire [2*WORDS_W-1:0] fc_req_words;
  wire [2*CLASS_W-1:0] fc_req_class;
  wire [2*VEC_W-1:0] fc_req_vec;
  wire [2*RS_W-1:0] fc_req_rs;
  wire [1:0] fc_req_cmp;
  wire [2*KS_ADDR_W-1:0] fc_req_cmp_addr;
  wire [1:0] fc_req_ready;
  wire [1:0] fc_done;
  wire [1:0] fc_below;
  wire [1:0] fc_bus_error;
  wire rc_req_valid;
  wire [VEC_W-1:0] rc_req_vec;
  wire [CLASS_W-1:0] rc_req_class;
  wire [WORDS_W-1:0] rc_req_words;
  wire [KS_ADDR_W-1:0] rc_req_n_addr;
  wire [ADDR_W-1:0] rc_req_dst;
  wire rc_req_ready;
  wire rc_done;
  wire rc_bus_error;
  wire rc_abort;
  /* verilator lint_off UNUSEDSIGNAL */
  wire fc_req_clear;
  wire rc_req_sink_ks;
  wire rc_req_exact;
  /* verilator lint_on UNUSEDSIGNAL */

  // key store clients: 0 the testbench, 1 forward converter, 2 reverse
  // converter, 3 controller
  wire [3:0] ks_req_valid;
  wire [3:0] ks_req_write;
  wire [4*KS_ADDR_W-1:0] ks_req_addr;
  wire [4*64-1:0] ks_req_wdata;
  wire [3:0] ks_req_ready;
  logic tb_ks_valid;
  logic [KS_ADDR_W-1:0] tb_ks_addr;
  wire [3:0] ks_rsp_valid;
  wire [4*64-1:0] ks_rsp_data;

  // sequencer and lanes
  wire op_valid;
  wire [LOP_W-1:0] op;
  wire fence_valid;
  wire [1:0] fence_slot;
  wire fence_long_valid;
  wire [1:0] fence_long_slot;
  wire tree_valid;
  wire [1:0] tree_slot;
  wire tree_tag;
  wire [31:0] tree_value;
  wire [SLOTS-1:0] check_fail;
  wire svc_prg_ready;
  wire svc_prg_done;
  wire svc_op_ready;
  wire svc_fence;
  wire ks_rs_ready;

  // wipe of the job's vectors
  wire wipe_req_valid;
  wire [CTX_W-1:0] wipe_req_ctx;
  wire wipe_busy;
  wire wipe_req_ready = !wipe_busy;
  wire wipe_done;
  wire wipe_op_valid;
  wire [LOP_W-1:0] wipe_op;
  wire wipe_rs_valid;
  wire [RS_W-1:0] wipe_rs_addr;
  wire wipe_ks_valid;
  wire [KS_ADDR_W-1:0] wipe_ks_addr;
  wire [SLOTS-1:0] slot_hold;
  wire [JOB_SLOTS-1:0] slot_grant;
  wire [SLOTS-1:0] slot_scrub;
  wire [31:0] wipe_ctx_full = 32'(wipe_req_ctx);
  wire [LANES-1:0] fc_wr_valid;
  wire [LANES*WADDR_W-1:0] fc_wr_addr;
  wire [LANES*32-1:0] fc_wr_data;
  wire [LANES-1:0] fc_wr_ready;
  wire fc_rs_valid;
  wire [RS_W-1:0] fc_rs_addr;
  wire [31:0] fc_rs_data;
  wire fc_rs_ready;
  wire rc_rd_valid;
  wire [WADDR_W-1:0] rc_rd_addr;
  wire rc_rd_ready;
  wire rc_rd_data_valid;
  wire [LANES*32-1:0] rc_rd_data;

  // memory clients
  wire fc_rd_req_valid;
  wire [ADDR_W-1:0] fc_rd_req_addr;
  wire [WORDS_W:0] fc_rd_req_words;
  logic fc_rd_req_ready;
  logic fc_rd_data_valid;
  logic [63:0] fc_rd_data;
  logic fc_rd_data_last;
  wire fc_rd_data_ready;
  wire rc_wr_req_valid;
  wire [ADDR_W-1:0] rc_wr_req_addr;
  wire [WORDS_W:0] rc_wr_req_words;
  logic rc_wr_req_ready;
  wire rc_wr_data_valid;
  wire [63:0] rc_wr_data;
  wire rc_wr_data_strobe_off;
  logic rc_wr_data_ready;
  logic rc_wr_done;

  sjp_expctl #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_expctl (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_op(job_op),
      .job_bank(job_bank),
      .job_private(job_private),
      .job_src(job_src),
      .job_dst(job_dst),
      .job_words(job_words),
      .job_class(job_class),
      .job_ebits(job_ebits),
      .job_e(job_e),
      .job_ready(job_ready),
      .job_done(job_done),
      .job_status(job_status),
      .job_abort('0),
      .prod_valid(prod_valid),
      .prod_desc(prod_desc),
      .prod_ready(prod_ready),
      .prod_done(prod_done),
      .prod_fail('0),
      .fc_req_valid(fc_req_valid[0]),
      .fc_req_src_ks(fc_req_src_ks[0]),
      .fc_req_src(fc_req_src[0+:ADDR_W]),
      .fc_req_words(fc_req_words[0+:WORDS_W]),
      .fc_req_class(fc_req_class[0+:CLASS_W]),
      .fc_req_vec(fc_req_vec[0+:VEC_W]),
      .fc_req_rs(fc_req_rs[0+:RS_W]),
      .fc_req_cmp(fc_req_cmp[0]),
      .fc_req_cmp_addr(fc_req_cmp_addr[0+:KS_ADDR_W]),
      .fc_req_clear(fc_req_clear),
      .fc_req_ready(fc_req_ready[0]),
      .fc_done(fc_done[0]),
      .fc_below(fc_below[0]),
      .fc_bus_error(fc_bus_error[0]),
      .rc_req_valid(rc_req_valid),
      .rc_req_vec(rc_req_vec),
      .rc_req_class(rc_req_class),
      .rc_req_words(rc_req_words),
      .rc_req_n_addr(rc_req_n_addr),
      .rc_req_dst(rc_req_dst),
      .rc_req_sink_ks(rc_req_sink_ks),
      .rc_req_exact(rc_req_exact),
      .rc_req_ready(rc_req_ready),
      .rc_done(rc_done),
      .rc_bus_error(rc_bus_error),
      .rc_abort(rc_abort),
      .ks_req_valid(ks_req_valid[3]),
      .ks_req_addr(ks_req_addr[3*KS_ADDR_W+:KS_ADDR_W]),
      .ks_req_ready(ks_req_ready[3]),
      .ks_rsp_valid(ks_rsp_valid[3]),
      .ks_rsp_data(ks_rsp_data[192+:64]),
      .wipe_req_valid(wipe_req_valid),
      .wipe_req_ctx(wipe_req_ctx),
      .wipe_req_ready(wipe_req_ready),
      .wipe_done(wipe_done)
  );

  // Key setup's wipe engine alone, so that the figure includes the wipe.

  sjp_keysetup_wipe #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_wipe (
      .clk(clk),
      .rst_n(rst_n),
      .wp_start(wipe_req_valid && wipe_req_ready),
      .wp_wram_first(WADDR_W'(wipe_ctx_full * CTX_VECS * VEC_WORDS)),
      .wp_wram_last(WADDR_W'((wipe_ctx_full + 1) * CTX_VECS * VEC_WORDS - 1)),
      .wp_rs_enable(1'b1),
      .wp_rs_first(RS_W'(wipe_ctx_full * CTX_VECS)),
      .wp_rs_last(RS_W'((wipe_ctx_full + 1) * CTX_VECS - 1)),
      .wp_ks_enable(1'b1),
      .wp_ks_first(KS_ADDR_W'(KS_SCRATCH_BASE + wipe_ctx_full * KS_SCRATCH_WORDS)),
      .wp_ks_last(KS_ADDR_W'(KS_SCRATCH_BASE + (wipe_ctx_full + 1) * KS_SCRATCH_WORDS - 1)),
      .wp_slots({1'b0, {JOB_SLOTS{1'b1}}}),
      .wp_busy(wipe_busy),
      .wp_done(wipe_done),
      .wp_op_valid(wipe_op_valid),
      .wp_op(wipe_op),
      .wp_op_ready(svc_op_ready),
      .wp_fence(svc_fence),
      .wp_rs_valid(wipe_rs_valid),
      .wp_rs_addr(wipe_rs_addr),
      .wp_rs_ready(ks_rs_ready),
      .wp_ks_valid(wipe_ks_valid),
      .wp_ks_addr(wipe_ks_addr),
      .wp_ks_ready(ks_req_ready[0] && !tb_ks_valid),
      .slot_hold(slot_hold),
      .slot_grant({1'b0, slot_grant}),
      .slot_scrub(slot_scrub)
  );

  assign fc_req_valid[1] = 1'b0;
  assign fc_req_src_ks[1] = 1'b0;
  assign fc_req_src[ADDR_W+:ADDR_W] = '0;
  assign fc_req_words[WORDS_W+:WORDS_W] = '0;
  assign fc_req_class[CLASS_W+:CLASS_W] = '0;
  assign fc_req_vec[VEC_W+:VEC_W] = '0;
  assign fc_req_rs[RS_W+:RS_W] = '0;
  assign fc_req_cmp[1] = 1'b0;
  assign fc_req_cmp_addr[KS_ADDR_W+:KS_ADDR_W] = '0;

  sjp_ctx_lane_arb #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_lane_arb (
      .clk(clk),
      .rst_n(rst_n),
      .prod_valid(prod_valid),
      .prod_desc(prod_desc),
      .prod_ready(prod_ready),
      .prod_done(prod_done),
      .job_prg_valid(prg_valid),
      .job_prg_desc(prg_desc),
      .job_prg_ready(prg_ready),
      .job_prg_done(prg_done),
      .job_hold_request(slot_hold[JOB_SLOTS-1:0]),
      .job_hold_grant(slot_grant)
  );

  sjp_seq #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .job_prg_valid(prg_valid),
      .job_prg_desc(prg_desc),
      .job_prg_ready(prg_ready),
      .job_prg_done(prg_done),
      .svc_prg_valid(1'b0),
      .svc_prg_desc('0),
      .svc_prg_ready(svc_prg_ready),
      .svc_prg_done(svc_prg_done),
      .svc_op_valid(wipe_op_valid),
      .svc_op(wipe_op),
      .svc_op_ready(svc_op_ready),
      .svc_fence(svc_fence),
      .slot_scrub(slot_scrub),
      .op_valid(op_valid),
      .op(op),
      .fence_valid(fence_valid),
      .fence_slot(fence_slot),
      .fence_long_valid(fence_long_valid),
      .fence_long_slot(fence_long_slot),
      .tree_valid(tree_valid),
      .tree_slot(tree_slot),
      .tree_tag(tree_tag),
      .tree_value(tree_value),
      .fc_rs_valid(fc_rs_valid),
      .fc_rs_addr(fc_rs_addr),
      .fc_rs_data(fc_rs_data),
      .fc_rs_ready(fc_rs_ready),
      .ks_rs_valid(wipe_rs_valid),
      .ks_rs_addr(wipe_rs_addr),
      .ks_rs_data('0),
      .ks_rs_ready(ks_rs_ready)
  );

  sjp_lane_array #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_lanes (
      .clk(clk),
      .rst_n(rst_n),
      .op_valid(op_valid),
      .op(op),
      .fence_valid(fence_valid),
      .fence_slot(fence_slot),
      .fence_long_valid(fence_long_valid),
      .fence_long_slot(fence_long_slot),
      .tree_valid(tree_valid),
      .tree_slot(tree_slot),
      .tree_tag(tree_tag),
      .tree_value(tree_value),
      .check_fail(check_fail),
      .fc_wr_valid(fc_wr_valid),
      .fc_wr_addr(fc_wr_addr),
      .fc_wr_data(fc_wr_data),
      .fc_wr_ready(fc_wr_ready),
      .rc_rd_valid(rc_rd_valid),
      .rc_rd_addr(rc_rd_addr),
      .rc_rd_ready(rc_rd_ready),
      .rc_rd_data_valid(rc_rd_data_valid),
      .rc_rd_data(rc_rd_data)
  );

  sjp_fwdconv #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_fwdconv (
      .clk(clk),
      .rst_n(rst_n),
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
      .fc_bus_error(fc_bus_error),
      .fc_rd_req_valid(fc_rd_req_valid),
      .fc_rd_req_addr(fc_rd_req_addr),
      .fc_rd_req_words(fc_rd_req_words),
      .fc_rd_req_ready(fc_rd_req_ready),
      .fc_rd_data_valid(fc_rd_data_valid),
      .fc_rd_data(fc_rd_data),
      .fc_rd_data_last(fc_rd_data_last),
      .fc_rd_data_error(1'b0),
      .fc_rd_data_ready(fc_rd_data_ready),
      .fc_ks_req_valid(ks_req_valid[1]),
      .fc_ks_req_write(ks_req_write[1]),
      .fc_ks_req_addr(ks_req_addr[KS_ADDR_W+:KS_ADDR_W]),
      .fc_ks_req_wdata(ks_req_wdata[64+:64]),
      .fc_ks_req_ready(ks_req_ready[1]),
      .fc_ks_rsp_valid(ks_rsp_valid[1]),
      .fc_ks_rsp_data(ks_rsp_data[64+:64]),
      .fc_wr_valid(fc_wr_valid),
      .fc_wr_addr(fc_wr_addr),
      .fc_wr_data(fc_wr_data),
      .fc_wr_ready(fc_wr_ready),
      .fc_rs_valid(fc_rs_valid),
      .fc_rs_addr(fc_rs_addr),
      .fc_rs_data(fc_rs_data),
      .fc_rs_ready(fc_rs_ready)
  );

  sjp_revconv #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_revconv (
      .clk(clk),
      .rst_n(rst_n),
      .rc_req_valid(rc_req_valid),
      .rc_req_vec(rc_req_vec),
      .rc_req_class(rc_req_class),
      .rc_req_words(rc_req_words),
      .rc_req_n_addr(rc_req_n_addr),
      .rc_req_dst(rc_req_dst),
      .rc_req_ready(rc_req_ready),
      .rc_done(rc_done),
      .rc_bus_error(rc_bus_error),
      .rc_abort(rc_abort),
      .rc_rd_valid(rc_rd_valid),
      .rc_rd_addr(rc_rd_addr),
      .rc_rd_ready(rc_rd_ready),
      .rc_rd_data_valid(rc_rd_data_valid),
      .rc_rd_data(rc_rd_data),
      .rc_ks_req_valid(ks_req_valid[2]),
      .rc_ks_req_write(ks_req_write[2]),
      .rc_ks_req_addr(ks_req_addr[2*KS_ADDR_W+:KS_ADDR_W]),
      .rc_ks_req_wdata(ks_req_wdata[128+:64]),
      .rc_ks_req_ready(ks_req_ready[2]),
      .rc_ks_rsp_valid(ks_rsp_valid[2]),
      .rc_ks_rsp_data(ks_rsp_data[128+:64]),
      .rc_wr_req_valid(rc_wr_req_valid),
      .rc_wr_req_addr(rc_wr_req_addr),
      .rc_wr_req_words(rc_wr_req_words),
      .rc_wr_req_ready(rc_wr_req_ready),
      .rc_wr_data_valid(rc_wr_data_valid),
      .rc_wr_data(rc_wr_data),
      .rc_wr_data_strobe_off(rc_wr_data_strobe_off),
      .rc_wr_data_ready(rc_wr_data_ready),
      .rc_wr_done(rc_wr_done),
      .rc_wr_error(1'b0)
  );

  sjp_keystore #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_keystore (
      .clk(clk),
      .rst_n(rst_n),
      .ks_req_valid(ks_req_valid),
      .ks_req_write(ks_req_write),
      .ks_req_addr(ks_req_addr),
      .ks_req_wdata(ks_req_wdata),
      .ks_req_ready(ks_req_ready),
      .ks_rsp_valid(ks_rsp_valid),
      .ks_rsp_data(ks_rsp_data)
  );

  assign ks_req_valid[0] = tb_ks_valid || wipe_ks_valid;
  assign ks_req_write[0] = 1'b1;
  assign ks_req_addr[0+:KS_ADDR_W] = tb_ks_valid ? tb_ks_addr : wipe_ks_addr;
  assign ks_req_wdata[0+:64] = tb_ks_valid ? '1 : '0;
  assign ks_req_write[3] = 1'b0;
  assign ks_req_wdata[192+:64] = '0;

  // Memory, one read and one write at a time. A handshake is a valid seen
  // now with a ready driven now, both sampled at the next rising edge.
  int read_wait;
  int read_left;
  int write_left;
  int write_wait;
  bit write_open;

  always @(negedge clk) begin
    if (!rst_n) begin
      fc_rd_req_ready = 1'b0;
      fc_rd_data_valid = 1'b0;
      fc_rd_data_last = 1'b0;
      rc_wr_req_ready = 1'b0;
      rc_wr_data_ready = 1'b0;
      rc_wr_done = 1'b0;
      read_left = 0;
      read_wait = 0;
      write_left = 0;
      write_wait = 0;
      write_open = 0;
    end else begin
      fc_rd_req_ready = (read_left == 0) && fc_rd_req_valid;
      if (fc_rd_req_ready) begin
        read_left = int'(fc_rd_req_words);
        read_wait = READ_LATENCY;
      end else if (read_wait > 0) read_wait--;
      fc_rd_data_valid = (read_left != 0) && (read_wait == 0) && !fc_rd_req_ready &&
          fc_rd_data_ready;
      fc_rd_data_last = (read_left == 1);
      fc_rd_data = {$urandom, $urandom} & 64'h7fff_ffff_ffff_ffff;
      if (fc_rd_data_valid && fc_rd_data_ready) read_left--;

      rc_wr_done = 1'b0;
      if (write_open && write_left == 0) begin
        if (write_wait == 0) begin
          rc_wr_done = 1'b1;
          write_open = 0;
        end else write_wait--;
      end
      rc_wr_req_ready = !write_open && !rc_wr_done && rc_wr_req_valid;
      if (rc_wr_req_ready) begin
        write_open = 1;
        write_left = int'(rc_wr_req_words);
      end
      rc_wr_data_ready = write_open && (write_left != 0) && !rc_wr_req_ready;
      if (rc_wr_data_valid && rc_wr_data_ready) begin
        write_left--;
        if (write_left == 0) write_wait = WRITE_LATENCY;
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (op_valid) busy_cycles <= busy_cycles + 1;
  end

  // key store words of N all ones, so that every input is below it
  task automatic write_modulus(int bank, int words);
    for (int i = 0; i < words; i++) begin
      @(negedge clk);
      tb_ks_valid = 1'b1;
      tb_ks_addr  = KS_ADDR_W'(bank * KS_BANK_WORDS + KS_N + i);
      #1;
      while (!ks_req_ready[0]) begin
        @(negedge clk);
        #1;
      end
    end
    @(negedge clk);
    tb_ks_valid = 1'b0;
  endtask

  task automatic run_private(int bits, int target);
    longint start;
    longint busy_start;
    longint cycles;
    int words;
    words = bits / 64;
    write_modulus(0, words);
    @(negedge clk);
    job_valid[0] = 1'b1;
    job_op[0+:4] = OP_RSA_PRIVATE;
    job_bank[0+:BANK_W] = '0;
    job_private[0] = 1'b1;
    job_src[0+:ADDR_W] = 32'h1000_0000;
    job_dst[0+:ADDR_W] = 32'h2000_0000;
    job_words[0+:WORDS_W] = WORDS_W'(words);
    job_class[0+:CLASS_W] = CLASS_W'((bits + 32 * LANES - 1) / (32 * LANES));
    job_ebits[0+:7] = 7'd17;
    job_e[0+:64] = 64'h1_0001;
    while (!job_ready[0]) @(negedge clk);
    start = cycle;
    busy_start = busy_cycles;
    @(negedge clk);
    job_valid[0] = 1'b0;
    while (!job_done[0] && cycle - start < LIMIT) @(negedge clk);
    cycles = cycle - start;
    $display("MEASURE rsa_private_%0d_cycles=%0d lanes_busy=%0d%%", bits, cycles,
             100 * (busy_cycles - busy_start) / cycles);
    if (job_done[0] && job_status[2:0] == ST_OK && cycles <= target) passed++;
    else begin
      failed++;
      $display("FAIL RSA_PRIVATE %0d: status %0d after %0d cycles, target %0d", bits,
               job_status[2:0], cycles, target);
    end
    repeat (10) @(posedge clk);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    busy_cycles = 0;
    rst_n = 1'b0;
    job_valid = '0;
    job_op = '0;
    job_bank = '0;
    job_private = '0;
    job_src = '0;
    job_dst = '0;
    job_words = '0;
    job_class = '0;
    job_ebits = '0;
    job_e = '0;
    tb_ks_valid = 1'b0;
    tb_ks_addr = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    run_private(1024, TARGET);
    run_private(SIZE, TARGET);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
