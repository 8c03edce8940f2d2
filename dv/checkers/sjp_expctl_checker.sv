// Bound assertions of the exponentiation controller
module sjp_expctl_checker (
    clk,
    rst_n,
    job_valid,
    job_op,
    job_bank,
    job_private,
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
    fc_req_cmp,
    fc_req_cmp_addr,
    fc_req_clear,
    fc_req_ready,
    fc_done,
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
    rc_abort,
    ks_req_valid,
    ks_req_addr,
    ks_req_ready,
    ks_rsp_valid,
    fc_busy,
    fc_owner,
    rc_busy,
    rc_owner,
    exp_rc_stop,
    exp_fc_request,
    exp_fc_grant,
    exp_rc_request,
    exp_rc_grant,
    exp_ks_request,
    exp_ks_addr,
    exp_ks_grant,
    exp_ks_rsp_valid,
    ks_owner_valid,
    ks_owner_ready,
    wipe_req_valid,
    wipe_req_ctx,
    wipe_req_ready,
    wipe_done,
    wipe_busy,
    wipe_owner,
    exp_wipe_request,
    exp_wipe_grant,
    exp_wipe_done
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input [CONTEXTS-1:0] job_valid;
  input [4*CONTEXTS-1:0] job_op;
  input [BANK_W*CONTEXTS-1:0] job_bank;
  input [CONTEXTS-1:0] job_private;
  input [CONTEXTS-1:0] job_ready;
  input [CONTEXTS-1:0] job_done;
  input [3*CONTEXTS-1:0] job_status;
  input [CONTEXTS-1:0] job_abort;
  input [CONTEXTS-1:0] prod_valid;
  input [PRG_W*CONTEXTS-1:0] prod_desc;
  input [CONTEXTS-1:0] prod_ready;
  input [CONTEXTS-1:0] prod_done;
  input [CONTEXTS-1:0] prod_fail;
  input fc_req_valid;
  input fc_req_src_ks;
  input [ADDR_W-1:0] fc_req_src;
  input [WORDS_W-1:0] fc_req_words;
  input [CLASS_W-1:0] fc_req_class;
  input [VEC_W-1:0] fc_req_vec;
  input fc_req_cmp;
  input [KS_ADDR_W-1:0] fc_req_cmp_addr;
  input fc_req_clear;
  input fc_req_ready;
  input fc_done;
  input rc_req_valid;
  input [VEC_W-1:0] rc_req_vec;
  input [CLASS_W-1:0] rc_req_class;
  input [WORDS_W-1:0] rc_req_words;
  input [KS_ADDR_W-1:0] rc_req_n_addr;
  input [ADDR_W-1:0] rc_req_dst;
  input rc_req_sink_ks;
  input rc_req_exact;
  input rc_req_ready;
  input rc_done;
  input rc_abort;
  input ks_req_valid;
  input [KS_ADDR_W-1:0] ks_req_addr;
  input ks_req_ready;
  input ks_rsp_valid;
  input fc_busy;
  input [CTX_W-1:0] fc_owner;
  input rc_busy;
  input [CTX_W-1:0] rc_owner;
  input [CONTEXTS-1:0] exp_rc_stop;
  input [CONTEXTS-1:0] exp_fc_request;
  input [CONTEXTS-1:0] exp_fc_grant;
  input [CONTEXTS-1:0] exp_rc_request;
  input [CONTEXTS-1:0] exp_rc_grant;
  input [CONTEXTS-1:0] exp_ks_request;
  input [KS_ADDR_W*CONTEXTS-1:0] exp_ks_addr;
  input [CONTEXTS-1:0] exp_ks_grant;
  input [CONTEXTS-1:0] exp_ks_rsp_valid;
  input ks_owner_valid;
  input ks_owner_ready;
  input wipe_req_valid;
  input [CTX_W-1:0] wipe_req_ctx;
  input wipe_req_ready;
  input wipe_done;
  input wipe_busy;
  input [CTX_W-1:0] wipe_owner;
  input [CONTEXTS-1:0] exp_wipe_request;
  input [CONTEXTS-1:0] exp_wipe_grant;
  input [CONTEXTS-1:0] exp_wipe_done;

  // The fault-injection test fails products and forces unused encodings on
  // purpose, so it turns off the assertions that say normal work never does.
  bit fault_inject;
  initial fault_inject = $test$plusargs("FAULT_INJECT");

  // True when product b reads or writes a vector that product a writes,
  // or writes a vector that product a reads. Only the source and vector
  // fields of a descriptor matter here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic reads_result(input logic [PRG_W-1:0] a, input logic [PRG_W-1:0] b);
    reads_result = (b[PRG_X_SRC+:2] == SRC_WRAM && b[PRG_X+:VEC_W] == a[PRG_Z+:VEC_W]) ||
        (b[PRG_Y_SRC+:2] == SRC_WRAM && b[PRG_Y+:VEC_W] == a[PRG_Z+:VEC_W]);
  endfunction

  function automatic logic depends(input logic [PRG_W-1:0] a, input logic [PRG_W-1:0] b);
    logic [VEC_W-1:0] a_z, b_z;
    logic a_reads_x, a_reads_y, b_reads_x, b_reads_y;
    a_z = a[PRG_Z+:VEC_W];
    b_z = b[PRG_Z+:VEC_W];
    a_reads_x = (a[PRG_X_SRC+:2] == SRC_WRAM);
    a_reads_y = (a[PRG_Y_SRC+:2] == SRC_WRAM);
    b_reads_x = (b[PRG_X_SRC+:2] == SRC_WRAM);
    b_reads_y = (b[PRG_Y_SRC+:2] == SRC_WRAM);
    depends = (a_z == b_z) ||
        (b_reads_x && b[PRG_X+:VEC_W] == a_z) || (b_reads_y && b[PRG_Y+:VEC_W] == a_z) ||
        (a_reads_x && a[PRG_X+:VEC_W] == b_z) || (a_reads_y && a[PRG_Y+:VEC_W] == b_z);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // converter handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
      fc_req_valid && !fc_req_ready |=> fc_req_valid &&
      $stable(
      {fc_req_src_ks, fc_req_src, fc_req_words, fc_req_class, fc_req_vec, fc_req_cmp,
       fc_req_cmp_addr, fc_req_clear}
  ))
  else $error("fc request dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) fc_req_valid |-> fc_busy)
  else $error("fc request outside its grant");

  assert property (@(posedge clk) disable iff (!rst_n) fc_done |-> fc_busy && !fc_req_valid)
  else $error("fc done without an accepted conversion");

  assert property (@(posedge clk) disable iff (!rst_n)
      rc_req_valid && !rc_req_ready |=> rc_req_valid &&
      $stable(
      {rc_req_vec, rc_req_class, rc_req_words, rc_req_n_addr, rc_req_dst, rc_req_sink_ks,
       rc_req_exact}
  ))
  else $error("rc request dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) rc_req_valid |-> rc_busy)
  else $error("rc request outside its grant");

  assert property (@(posedge clk) disable iff (!rst_n) rc_done |-> rc_busy && !rc_req_valid)
  else $error("rc done without an accepted conversion");

  assert property (@(posedge clk) disable iff (!rst_n) rc_abort |-> rc_busy)
  else $error("rc_abort without a conversion");

  wire rc_owner_aborted = rc_busy && !rc_done && exp_rc_stop[rc_owner];

  assert property (@(posedge clk) disable iff (!rst_n) $past(rc_owner_aborted) |-> rc_abort)
  else $error("reverse conversion of an aborted job not stopped");

  // the scratch stage of a private job is never cut short
  assert property (@(posedge clk) disable iff (!rst_n) rc_abort |-> !rc_req_sink_ks)
  else $error("rc_abort on a conversion into the key store");

  // conversions through the key store touch only the owner's scratch area
  function automatic logic in_scratch(input logic [ADDR_W-1:0] address, input int owner,
                                      input int words);
    int base;
    base = KS_SCRATCH_BASE + owner * KS_SCRATCH_WORDS;
    return address >= base && address + words <= base + KS_SCRATCH_WORDS;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_req_valid && fc_req_src_ks |-> fc_req_clear && !fc_req_cmp &&
      in_scratch(
      fc_req_src, int'(fc_owner), int'(fc_req_words)
  ))
  else $error("forward conversion from the key store outside the owner's scratch area");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_req_valid && fc_req_clear |-> fc_req_src_ks)
  else $error("clear on read of a memory operand");

  assert property (@(posedge clk) disable iff (!rst_n)
      rc_req_valid && rc_req_sink_ks |->
      in_scratch(
      rc_req_dst, int'(rc_owner), int'(rc_req_words)
  ))
  else $error("reverse conversion into the key store outside the owner's scratch area");

  assert property (@(posedge clk) disable iff (!rst_n) rc_req_valid && rc_req_exact |-> rc_req_sink_ks)
  else $error("exact reverse conversion into memory");

  // key store reads: the request holds, every response has an owner, and the
  // owner queue never fills
  assert property (@(posedge clk) disable iff (!rst_n)
      ks_req_valid && !ks_req_ready |=> ks_req_valid && $stable(
      ks_req_addr
  ))
  else $error("key store read dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) ks_rsp_valid |-> ks_owner_valid)
  else $error("key store response without a read");

  assert property (@(posedge clk) disable iff (!rst_n) ks_req_valid && ks_req_ready |-> ks_owner_ready)
  else $error("key store owner queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      exp_ks_grant
  ) && (exp_ks_grant & ~exp_ks_request) == '0)
  else $error("key store grant not one-hot among requests");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(exp_ks_rsp_valid))
  else $error("key store response routed to two engines");

  // a verify result comes with a product's done
  assert property (@(posedge clk) disable iff (!rst_n) (prod_fail & ~prod_done) == '0)
  else $error("prod_fail without prod_done");

  // one grant at a time, only to a requester
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      exp_fc_grant
  ) && (exp_fc_grant & ~exp_fc_request) == '0)
  else $error("forward converter grant not one-hot among requests");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      exp_rc_grant
  ) && (exp_rc_grant & ~exp_rc_request) == '0)
  else $error("reverse converter grant not one-hot among requests");

  // per context
  genvar c;
  // wipe front end: one wipe at a time, its done only to its owner
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(exp_wipe_grant))
  else $error("two wipes granted at once");

  assert property (@(posedge clk) disable iff (!rst_n)
      wipe_req_valid |-> wipe_busy && wipe_req_ctx == wipe_owner)
  else $error("wipe request without its owner");

  assert property (@(posedge clk) disable iff (!rst_n)
      wipe_req_valid && !wipe_req_ready |=> wipe_req_valid && $stable(
      wipe_req_ctx
  ))
  else $error("wipe request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) |exp_wipe_done |-> wipe_busy && wipe_done)
  else $error("wipe done without a wipe");

  generate
    for (c = 0; c < CONTEXTS; c = c + 1) begin : gen_context
      logic running;
      logic abort_seen;
      logic hold;
      int outstanding;
      logic [PRG_W-1:0] recent[JOB_SLOTS];
      logic [PRG_W-1:0] last_seen;
      logic reads_every_live;
      logic private_job;
      logic took;
      logic private_key;
      logic [BANK_W-1:0] bank;
      int sink_conversions;
      int clear_conversions;
      logic wipe_open;
      logic wiped;
      wire [PRG_W-1:0] desc = prod_desc[PRG_W*c+:PRG_W];
      wire take = job_valid[c] && job_ready[c];
      wire [2:0] status = job_status[3*c+:3];
      wire handshake = prod_valid[c] && prod_ready[c];
      wire [31:0] live = outstanding - int'(prod_done[c]);
      wire new_request = prod_valid[c] && !hold;

      // The live products are taken to be the most recently accepted ones,
      // which is how the job counts them.
      always_comb begin
        reads_every_live = 1'b1;
        for (int i = 0; i < JOB_SLOTS; i++) begin
          if (i < live && !reads_result(recent[i], desc)) reads_every_live = 1'b0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          running <= 1'b0;
          abort_seen <= 1'b0;
          hold <= 1'b0;
          outstanding <= 0;
          for (int i = 0; i < JOB_SLOTS; i++) recent[i] <= '0;
          last_seen <= '0;
          private_job <= 1'b0;
          took <= 1'b0;
          private_key <= 1'b0;
          bank <= '0;
          sink_conversions <= 0;
          clear_conversions <= 0;
          wipe_open <= 1'b0;
          wiped <= 1'b0;
        end else begin
          last_seen <= desc;
          if (exp_wipe_grant[c]) wipe_open <= 1'b1;
          else if (exp_wipe_done[c]) wipe_open <= 1'b0;
          if (take) wiped <= 1'b0;
          else if (exp_wipe_done[c]) wiped <= 1'b1;
          took <= take;
          if (take) begin
            private_job <= (job_op[4*c+:4] == OP_RSA_PRIVATE);
            private_key <= job_private[c];
            bank <= job_bank[BANK_W*c+:BANK_W];
          end
          if (job_done[c]) begin
            sink_conversions  <= 0;
            clear_conversions <= 0;
          end else begin
            if (rc_req_valid && rc_req_ready && rc_owner == c && rc_req_sink_ks)
              sink_conversions <= sink_conversions + 1;
            if (fc_req_valid && fc_req_ready && fc_owner == c && fc_req_clear)
              clear_conversions <= clear_conversions + 1;
          end
          if (job_valid[c] && job_ready[c]) running <= 1'b1;
          else if (job_done[c]) running <= 1'b0;
          if (job_done[c]) abort_seen <= 1'b0;
          else if (running && job_abort[c]) abort_seen <= 1'b1;
          hold <= prod_valid[c] && !prod_ready[c];
          outstanding <= outstanding + int'(handshake) - int'(prod_done[c]);
          if (handshake) begin
            recent[0] <= desc;
            for (int i = 1; i < JOB_SLOTS; i++) recent[i] <= recent[i-1];
          end
        end
      end

      assert property (@(posedge clk) disable iff (!rst_n)
          job_valid[c] && job_ready[c] |-> !running || job_done[c])
      else $error("context %0d: second job accepted", c);

      assert property (@(posedge clk) disable iff (!rst_n)
          job_valid[c] |-> job_op[4*c+:4] inside {OP_RSA_PUBLIC, OP_RSA_PRIVATE})
      else $error("context %0d: job with opcode %0d", c, job_op[4*c+:4]);

      assert property (@(posedge clk) disable iff (!rst_n) running && !job_done[c] |-> !job_ready[c])
      else $error("context %0d: ready while a job runs", c);

      assert property (@(posedge clk) disable iff (!rst_n) job_done[c] |-> running)
      else $error("context %0d: done without a job", c);

      assert property (@(posedge clk) disable iff (!rst_n)
          job_done[c] |-> job_status[3*c+:3] inside {ST_OK, ST_ABORTED, ST_NO_KEY, ST_INPUT_RANGE,
                                                   ST_VERIFY_FAIL, ST_BUS_ERROR})
      else $error("context %0d: status %0d", c, job_status[3*c+:3]);

      assert property (@(posedge clk) disable iff (!rst_n)
          job_done[c] |-> outstanding == 0 && !prod_valid[c] &&
          !(fc_busy && fc_owner == c) && !(rc_busy && rc_owner == c))
      else $error("context %0d: done with work outstanding", c);

      // products
      assert property (@(posedge clk) disable iff (!rst_n) prod_valid[c] |-> running)
      else $error("context %0d: product request without a job", c);

      // The simulator mixed up the $stable history of this slice between
      // generate instances, so we keep the previous descriptor by hand.
      assert property (@(posedge clk) disable iff (!rst_n)
          hold |-> prod_valid[c] && desc == last_seen)
      else $error("context %0d: product request dropped or changed before ready", c);

      assert property (@(posedge clk) disable iff (!rst_n) new_request |-> !abort_seen)
      else $error("context %0d: product requested after abort", c);

      assert property (@(posedge clk) disable iff (!rst_n) prod_done[c] |-> outstanding != 0)
      else $error("context %0d: product done without a request", c);

      assert property (@(posedge clk) disable iff (!rst_n) outstanding <= JOB_SLOTS)
      else $error("context %0d: more than %0d products outstanding", c, JOB_SLOTS);

      // A public ladder product accepted while others are live either reads
      // the result of every one of them, and so waits for all of them
      // whatever the bits, or it has a single live partner that it does not
      // touch. The CRT ladders place their vectors so that no such rule is
      // needed, and the testbench compares their timing across exponents.
      assert property (@(posedge clk) disable iff (!rst_n)
          handshake && live != 0 && !private_job |-> reads_every_live || (live == 1 && !depends(
          recent[0], desc
      )))
      else $error("context %0d: product offered while an earlier one it may depend on runs", c);

      // private statuses, and NO_KEY without any work
      assert property (@(posedge clk) disable iff (!rst_n)
          job_done[c] && status == ST_NO_KEY |-> took && private_job && !private_key)
      else $error("context %0d: NO_KEY for a job that may run", c);

      assert property (@(posedge clk) disable iff (!rst_n)
          take && job_op[4*c+:4] == OP_RSA_PRIVATE && !job_private[c] |=> job_done[c] &&
          status == ST_NO_KEY)
      else $error("context %0d: private job on a public key not ended NO_KEY", c);

      assert property (@(posedge clk) disable iff (!rst_n)
          job_done[c] && status == ST_VERIFY_FAIL |-> private_job)
      else $error("context %0d: VERIFY_FAIL of a public job", c);

      // Only the verdict of a private job's VERIFY, its last product, ends
      // failed. Any other failed product takes the fault ending.
      assert property (@(posedge clk) disable iff (!rst_n || fault_inject)
          prod_fail[c] |-> private_job && outstanding == 1 &&
          recent[0][PRG_KIND+:2] == PRG_VERIFY)
      else $error("context %0d: product other than a VERIFY ended failed", c);

      // Once a private job has written its scratch area, it ends only after
      // both scratch conversions and both clearing reads. A fault can cut the
      // scratch stage, and the wipe then clears the words.
      assert property (@(posedge clk) disable iff (!rst_n || fault_inject)
          job_done[c] |-> (sink_conversions == 0 && clear_conversions == 0) ||
          (sink_conversions == 2 && clear_conversions == 2))
      else
        $error(
            "context %0d: job ended with %0d scratch writes and %0d clearing reads",
            c,
            sink_conversions,
            clear_conversions
        );

      assert property (@(posedge clk) disable iff (!rst_n)
          job_done[c] && private_job && status inside {ST_OK, ST_VERIFY_FAIL} |->
          sink_conversions == 2)
      else $error("context %0d: private result without the scratch stage", c);

      // dp and dq reads stay in the pinned bank and belong to a private job
      assert property (@(posedge clk) disable iff (!rst_n) exp_ks_request[c] |-> running && private_job)
      else $error("context %0d: key store read outside a private job", c);

      assert property (@(posedge clk) disable iff (!rst_n)
          exp_ks_grant[c] |-> int'(exp_ks_addr[KS_ADDR_W*c+:KS_ADDR_W]) >=
          int'(bank) * KS_BANK_WORDS + KS_DP && int'(exp_ks_addr[KS_ADDR_W*c+:KS_ADDR_W]) <
          int'(bank) * KS_BANK_WORDS + KS_DQ + HALF_WORDS)
      else $error("context %0d: key store read outside dp and dq of its bank", c);

      assert property (@(posedge clk) disable iff (!rst_n)
          prod_valid[c] |-> int'(desc[PRG_X+:VEC_W]) / CTX_VECS == c &&
          int'(desc[PRG_Z+:VEC_W]) / CTX_VECS == c)
      else $error("context %0d: product outside the context's vectors", c);

      // converters, round-robin
      int fc_passed;
      int rc_passed;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fc_passed <= 0;
          rc_passed <= 0;
        end else begin
          if (!exp_fc_request[c] || exp_fc_grant[c]) fc_passed <= 0;
          else if (|exp_fc_grant) fc_passed <= fc_passed + 1;
          if (!exp_rc_request[c] || exp_rc_grant[c]) rc_passed <= 0;
          else if (|exp_rc_grant) rc_passed <= rc_passed + 1;
        end
      end

      assert property (@(posedge clk) disable iff (!rst_n) fc_passed < CONTEXTS)
      else $error("context %0d: passed over by the forward converter arbiter", c);

      assert property (@(posedge clk) disable iff (!rst_n) rc_passed < CONTEXTS)
      else $error("context %0d: passed over by the reverse converter arbiter", c);

      // wipes of private jobs
      assert property (@(posedge clk) disable iff (!rst_n)
          job_done[c] && private_job && private_key |-> wiped && !wipe_open)
      else $error("context %0d: private job reported before its wipe", c);

      assert property (@(posedge clk) disable iff (!rst_n)
          exp_wipe_request[c] |-> running && private_job && private_key && outstanding == 0 &&
          !prod_valid[c] && !(fc_busy && fc_owner == c) && !(rc_busy && rc_owner == c))
      else $error("context %0d: wipe asked with work outstanding", c);

      assert property (@(posedge clk) disable iff (!rst_n)
          exp_wipe_request[c] && !exp_wipe_grant[c] |=> exp_wipe_request[c])
      else $error("context %0d: wipe request withdrawn", c);

      assert property (@(posedge clk) disable iff (!rst_n) wipe_open |-> !job_done[c])
      else $error("context %0d: done while its wipe runs", c);

      assert property (@(posedge clk) disable iff (!rst_n) fc_busy && fc_owner == c |-> running)
      else $error("context %0d: forward conversion without a job", c);

      assert property (@(posedge clk) disable iff (!rst_n) rc_busy && rc_owner == c |-> running)
      else $error("context %0d: reverse conversion without a job", c);
    end
  endgenerate

endmodule

bind sjp_expctl sjp_expctl_checker #(
    .LANES(LANES),
    .CONTEXTS(CONTEXTS),
    .MAX_BITS(MAX_BITS)
) u_sjp_expctl_checker (
    .clk(clk),
    .rst_n(rst_n),
    .job_valid(job_valid),
    .job_op(job_op),
    .job_bank(job_bank),
    .job_private(job_private),
    .job_ready(job_ready),
    .job_done(job_done),
    .job_status(job_status),
    .job_abort(job_abort),
    .prod_valid(prod_valid),
    .prod_desc(prod_desc),
    .prod_ready(prod_ready),
    .prod_done(prod_done),
    .prod_fail(prod_fail),
    .fc_req_valid(fc_req_valid),
    .fc_req_src_ks(fc_req_src_ks),
    .fc_req_src(fc_req_src),
    .fc_req_words(fc_req_words),
    .fc_req_class(fc_req_class),
    .fc_req_vec(fc_req_vec),
    .fc_req_cmp(fc_req_cmp),
    .fc_req_cmp_addr(fc_req_cmp_addr),
    .fc_req_clear(fc_req_clear),
    .fc_req_ready(fc_req_ready),
    .fc_done(fc_done),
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
    .rc_abort(rc_abort),
    .ks_req_valid(ks_req_valid),
    .ks_req_addr(ks_req_addr),
    .ks_req_ready(ks_req_ready),
    .ks_rsp_valid(ks_rsp_valid),
    .fc_busy(fc_busy),
    .fc_owner(fc_owner),
    .rc_busy(rc_busy),
    .rc_owner(rc_owner),
    .exp_rc_stop(exp_rc_stop),
    .exp_fc_request(exp_fc_request),
    .exp_fc_grant(exp_fc_grant),
    .exp_rc_request(exp_rc_request),
    .exp_rc_grant(exp_rc_grant),
    .exp_ks_request(exp_ks_request),
    .exp_ks_addr(exp_ks_addr),
    .exp_ks_grant(exp_ks_grant),
    .exp_ks_rsp_valid(exp_ks_rsp_valid),
    .ks_owner_valid(ks_owner_valid),
    .ks_owner_ready(ks_owner_ready),
    .wipe_req_valid(wipe_req_valid),
    .wipe_req_ctx(wipe_req_ctx),
    .wipe_req_ready(wipe_req_ready),
    .wipe_done(wipe_done),
    .wipe_busy(wipe_busy),
    .wipe_owner(wipe_owner),
    .exp_wipe_request(exp_wipe_request),
    .exp_wipe_grant(exp_wipe_grant),
    .exp_wipe_done(exp_wipe_done)
);

// Assertions of one context's job and product sequence, bound into every
// instance of sjp_exp_job and sjp_exp_products.
module sjp_exp_job_checker (
    clk,
    rst_n,
    conv_named,
    rev_named
);
  input logic clk;
  input logic rst_n;
  input logic conv_named;
  input logic rev_named;

  bit fault_inject;
  initial fault_inject = $test$plusargs("FAULT_INJECT");

  // an unused conversion index ends the job with BUS_ERROR
  assert property (@(posedge clk) disable iff (!rst_n || fault_inject) conv_named && rev_named)
  else $error("conversion index in an unused encoding");

endmodule

bind sjp_exp_job sjp_exp_job_checker u_sjp_exp_job_checker (
    .clk(clk),
    .rst_n(rst_n),
    .conv_named(exp_conv <= CONV_A),
    .rev_named(exp_rev <= REV_H)
);

module sjp_exp_products_checker (
    clk,
    rst_n,
    active,
    step_named,
    fault
);
  input logic clk;
  input logic rst_n;
  input logic active;
  input logic step_named;
  input logic fault;

  bit fault_inject;
  initial fault_inject = $test$plusargs("FAULT_INJECT");

  // The unused step encodings and a failed product outside the verdict end
  // the job with BUS_ERROR, and neither is reached in normal operation.
  assert property (@(posedge clk) disable iff (!rst_n || fault_inject) active |-> step_named)
  else $error("product step in an unused encoding");

  assert property (@(posedge clk) disable iff (!rst_n || fault_inject) !fault)
  else $error("product fault latched");

endmodule

bind sjp_exp_products sjp_exp_products_checker u_sjp_exp_products_checker (
    .clk(clk),
    .rst_n(rst_n),
    .active(prd_active),
    .step_named(prd_step <= STEP_VERIFY),
    .fault(prd_faulted)
);
