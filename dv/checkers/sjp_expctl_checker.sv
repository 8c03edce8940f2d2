// Bound assertions of the exponentiation controller
module sjp_expctl_checker (
    clk,
    rst_n,
    job_valid,
    job_ready,
    job_done,
    job_status,
    job_abort,
    prod_valid,
    prod_desc,
    prod_ready,
    prod_done,
    fc_req_valid,
    fc_req_src,
    fc_req_words,
    fc_req_class,
    fc_req_vec,
    fc_req_cmp_addr,
    fc_req_ready,
    fc_done,
    rc_req_valid,
    rc_req_vec,
    rc_req_class,
    rc_req_words,
    rc_req_n_addr,
    rc_req_dst,
    rc_req_ready,
    rc_done,
    rc_abort,
    fc_busy,
    fc_owner,
    rc_busy,
    rc_owner,
    exp_abort,
    exp_fc_request,
    exp_fc_grant,
    exp_rc_request,
    exp_rc_grant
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
  input [CONTEXTS-1:0] job_ready;
  input [CONTEXTS-1:0] job_done;
  input [3*CONTEXTS-1:0] job_status;
  input [CONTEXTS-1:0] job_abort;
  input [CONTEXTS-1:0] prod_valid;
  input [PRG_W*CONTEXTS-1:0] prod_desc;
  input [CONTEXTS-1:0] prod_ready;
  input [CONTEXTS-1:0] prod_done;
  input fc_req_valid;
  input [ADDR_W-1:0] fc_req_src;
  input [WORDS_W-1:0] fc_req_words;
  input [CLASS_W-1:0] fc_req_class;
  input [VEC_W-1:0] fc_req_vec;
  input [KS_ADDR_W-1:0] fc_req_cmp_addr;
  input fc_req_ready;
  input fc_done;
  input rc_req_valid;
  input [VEC_W-1:0] rc_req_vec;
  input [CLASS_W-1:0] rc_req_class;
  input [WORDS_W-1:0] rc_req_words;
  input [KS_ADDR_W-1:0] rc_req_n_addr;
  input [ADDR_W-1:0] rc_req_dst;
  input rc_req_ready;
  input rc_done;
  input rc_abort;
  input fc_busy;
  input [CTX_W-1:0] fc_owner;
  input rc_busy;
  input [CTX_W-1:0] rc_owner;
  input [CONTEXTS-1:0] exp_abort;
  input [CONTEXTS-1:0] exp_fc_request;
  input [CONTEXTS-1:0] exp_fc_grant;
  input [CONTEXTS-1:0] exp_rc_request;
  input [CONTEXTS-1:0] exp_rc_grant;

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
      {fc_req_src, fc_req_words, fc_req_class, fc_req_vec, fc_req_cmp_addr}
  ))
  else $error("fc request dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) fc_req_valid |-> fc_busy)
  else $error("fc request outside its grant");

  assert property (@(posedge clk) disable iff (!rst_n) fc_done |-> fc_busy && !fc_req_valid)
  else $error("fc done without an accepted conversion");

  assert property (@(posedge clk) disable iff (!rst_n)
      rc_req_valid && !rc_req_ready |=> rc_req_valid &&
      $stable(
      {rc_req_vec, rc_req_class, rc_req_words, rc_req_n_addr, rc_req_dst}
  ))
  else $error("rc request dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) rc_req_valid |-> rc_busy)
  else $error("rc request outside its grant");

  assert property (@(posedge clk) disable iff (!rst_n) rc_done |-> rc_busy && !rc_req_valid)
  else $error("rc done without an accepted conversion");

  assert property (@(posedge clk) disable iff (!rst_n) rc_abort |-> rc_busy)
  else $error("rc_abort without a conversion");

  wire rc_owner_aborted = rc_busy && !rc_done && exp_abort[rc_owner];

  assert property (@(posedge clk) disable iff (!rst_n) $past(rc_owner_aborted) |-> rc_abort)
  else $error("reverse conversion of an aborted job not stopped");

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
  generate
    for (c = 0; c < CONTEXTS; c = c + 1) begin : gen_context
      logic running;
      logic abort_seen;
      logic hold;
      int outstanding;
      logic [PRG_W-1:0] recent[JOB_SLOTS];
      logic [PRG_W-1:0] last_seen;
      logic reads_every_live;
      wire [PRG_W-1:0] desc = prod_desc[PRG_W*c+:PRG_W];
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
        end else begin
          last_seen <= desc;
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

      assert property (@(posedge clk) disable iff (!rst_n) running && !job_done[c] |-> !job_ready[c])
      else $error("context %0d: ready while a job runs", c);

      assert property (@(posedge clk) disable iff (!rst_n) job_done[c] |-> running)
      else $error("context %0d: done without a job", c);

      assert property (@(posedge clk) disable iff (!rst_n)
          job_done[c] |-> job_status[3*c+:3] inside {ST_OK, ST_ABORTED, ST_INPUT_RANGE,
                                                   ST_BUS_ERROR, ST_BAD_COMMAND})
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

      // A product accepted while others are live either reads the result of
      // every one of them, and so waits for all of them whatever the bits,
      // or it has a single live partner that it does not touch.
      assert property (@(posedge clk) disable iff (!rst_n)
          handshake && live != 0 |-> reads_every_live || (live == 1 && !depends(
          recent[0], desc
      )))
      else $error("context %0d: product offered while an earlier one it may depend on runs", c);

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
    .job_ready(job_ready),
    .job_done(job_done),
    .job_status(job_status),
    .job_abort(job_abort),
    .prod_valid(prod_valid),
    .prod_desc(prod_desc),
    .prod_ready(prod_ready),
    .prod_done(prod_done),
    .fc_req_valid(fc_req_valid),
    .fc_req_src(fc_req_src),
    .fc_req_words(fc_req_words),
    .fc_req_class(fc_req_class),
    .fc_req_vec(fc_req_vec),
    .fc_req_cmp_addr(fc_req_cmp_addr),
    .fc_req_ready(fc_req_ready),
    .fc_done(fc_done),
    .rc_req_valid(rc_req_valid),
    .rc_req_vec(rc_req_vec),
    .rc_req_class(rc_req_class),
    .rc_req_words(rc_req_words),
    .rc_req_n_addr(rc_req_n_addr),
    .rc_req_dst(rc_req_dst),
    .rc_req_ready(rc_req_ready),
    .rc_done(rc_done),
    .rc_abort(rc_abort),
    .fc_busy(fc_busy),
    .fc_owner(fc_owner),
    .rc_busy(rc_busy),
    .rc_owner(rc_owner),
    .exp_abort(exp_abort),
    .exp_fc_request(exp_fc_request),
    .exp_fc_grant(exp_fc_grant),
    .exp_rc_request(exp_rc_request),
    .exp_rc_grant(exp_rc_grant)
);
