// Formal harness of the lane arbiter with stand-ins for its neighbours.
// A context's request carries its context number in the low bits of the
// descriptor, may be withdrawn before its grant, and keeps its descriptor
// while it stays up. Sequencer slots take an offer only when free and finish
// only what they took, except that a held slot may report anything. Every
// check looks at the ports only.
module sjp_ctx_lane_arb_formal (
    clk,
    prod_valid,
    prod_desc,
    job_prg_ready,
    job_prg_done,
    job_prg_fail,
    job_hold_request
);
  parameter LANES = 8;
  parameter CONTEXTS = 2;
  parameter MAX_BITS = 2048;

  `include "sjp_params.vh"
  `include "sjp_defs.vh"

  input clk;
  input [CONTEXTS-1:0] prod_valid;
  input [CONTEXTS*PRG_W-1:0] prod_desc;
  input [JOB_SLOTS-1:0] job_prg_ready;
  input [JOB_SLOTS-1:0] job_prg_done;
  input [JOB_SLOTS-1:0] job_prg_fail;
  input [JOB_SLOTS-1:0] job_hold_request;

  // Reset in the first cycle only
  reg rst_n = 1'b0;
  reg past_valid = 1'b0;
  always @(posedge clk) begin
    rst_n <= 1'b1;
    past_valid <= rst_n;
  end

  wire [CONTEXTS-1:0] prod_ready;
  wire [CONTEXTS-1:0] prod_done;
  wire [CONTEXTS-1:0] prod_fail;
  wire [JOB_SLOTS-1:0] job_prg_valid;
  wire [JOB_SLOTS*PRG_W-1:0] job_prg_desc;
  wire [JOB_SLOTS-1:0] job_hold_grant;

  sjp_ctx_lane_arb #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .prod_valid(prod_valid),
      .prod_desc(prod_desc),
      .prod_ready(prod_ready),
      .prod_done(prod_done),
      .prod_fail(prod_fail),
      .job_prg_valid(job_prg_valid),
      .job_prg_desc(job_prg_desc),
      .job_prg_ready(job_prg_ready),
      .job_prg_done(job_prg_done),
      .job_prg_fail(job_prg_fail),
      .job_hold_request(job_hold_request),
      .job_hold_grant(job_hold_grant)
  );

  wire [JOB_SLOTS-1:0] seq_take = job_prg_valid & job_prg_ready;
  wire [ CONTEXTS-1:0] prod_take = prod_valid & prod_ready;

  // Counts one bit wider than JOB_SLOTS needs, so that an excess shows, and
  // product numbers modulo 4, enough with at most JOB_SLOTS in flight
  localparam OWED_W = $clog2(JOB_SLOTS + 1) + 1;
  localparam ORDER_W = 2;

  // Stand-in and last-cycle state
  reg [JOB_SLOTS-1:0] seq_busy;
  reg [JOB_SLOTS*CTX_W-1:0] seq_owner;
  reg [CONTEXTS-1:0] prod_valid_q;
  reg [CONTEXTS-1:0] prod_ready_q;
  reg [CONTEXTS*PRG_W-1:0] prod_desc_q;
  reg [CONTEXTS-1:0] offered_q;
  reg [JOB_SLOTS-1:0] job_prg_valid_q;
  reg [JOB_SLOTS-1:0] job_prg_ready_q;
  reg [JOB_SLOTS*PRG_W-1:0] job_prg_desc_q;
  reg [JOB_SLOTS-1:0] hold_request_q;
  reg [JOB_SLOTS-1:0] hold_grant_q;

  // Products granted to each context and not yet done, products finished by
  // the sequencer and not yet passed back, and the numbers of the grants,
  // of the acceptances and of each slot's offer
  reg [OWED_W*CONTEXTS-1:0] prod_owed;
  reg [OWED_W*CONTEXTS-1:0] prod_finished;
  reg [ORDER_W*CONTEXTS-1:0] grant_number;
  reg [ORDER_W*CONTEXTS-1:0] accept_number;
  reg [ORDER_W*JOB_SLOTS-1:0] offer_number;

  // contexts passed over by a grant while they wait
  reg [CONTEXTS*CONTEXTS-1:0] passed_by;

  integer c;
  integer s;
  integer t;

  // Per-context views of this cycle
  reg [CONTEXTS-1:0] offered;
  reg [CONTEXTS-1:0] waiting_q;
  reg [JOB_SLOTS-1:0] offer_new;
  reg [JOB_SLOTS*CTX_W-1:0] offer_ctx;
  reg [ORDER_W*JOB_SLOTS-1:0] offer_number_now;
  reg [OWED_W-1:0] finish_count[0:CONTEXTS-1];
  reg [OWED_W-1:0] accept_count[0:CONTEXTS-1];
  always @(*) begin
    offered = {CONTEXTS{1'b0}};
    for (s = 0; s < JOB_SLOTS; s = s + 1) begin
      offer_ctx[s*CTX_W+:CTX_W] = job_prg_desc[s*PRG_W+:CTX_W];
      if (job_prg_valid[s]) offered[offer_ctx[s*CTX_W+:CTX_W]] = 1'b1;
      offer_new[s] = job_prg_valid[s] && !(past_valid && job_prg_valid_q[s] && !job_prg_ready_q[s]);
      offer_number_now[s*ORDER_W+:ORDER_W] = offer_new[s] ?
          grant_number[offer_ctx[s*CTX_W+:CTX_W]*ORDER_W+:ORDER_W] :
          offer_number[s*ORDER_W+:ORDER_W];
    end
    waiting_q = prod_valid_q & ~prod_ready_q & ~offered_q;
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      finish_count[c] = {OWED_W{1'b0}};
      accept_count[c] = {OWED_W{1'b0}};
      for (s = 0; s < JOB_SLOTS; s = s + 1) begin
        if (job_prg_done[s] && seq_busy[s] && seq_owner[s*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
          finish_count[c] = finish_count[c] + 1'b1;
        end
        if (seq_take[s] && offer_ctx[s*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
          accept_count[c] = accept_count[c] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_busy <= {JOB_SLOTS{1'b0}};
      seq_owner <= {JOB_SLOTS * CTX_W{1'b0}};
      prod_valid_q <= {CONTEXTS{1'b0}};
      prod_ready_q <= {CONTEXTS{1'b0}};
      prod_desc_q <= {CONTEXTS * PRG_W{1'b0}};
      offered_q <= {CONTEXTS{1'b0}};
      job_prg_valid_q <= {JOB_SLOTS{1'b0}};
      job_prg_ready_q <= {JOB_SLOTS{1'b0}};
      job_prg_desc_q <= {JOB_SLOTS * PRG_W{1'b0}};
      hold_request_q <= {JOB_SLOTS{1'b0}};
      hold_grant_q <= {JOB_SLOTS{1'b0}};
      prod_owed <= {OWED_W * CONTEXTS{1'b0}};
      prod_finished <= {OWED_W * CONTEXTS{1'b0}};
      grant_number <= {ORDER_W * CONTEXTS{1'b0}};
      accept_number <= {ORDER_W * CONTEXTS{1'b0}};
      offer_number <= {ORDER_W * JOB_SLOTS{1'b0}};
      passed_by <= {CONTEXTS * CONTEXTS{1'b0}};
    end else begin
      // sequencer job slots
      for (s = 0; s < JOB_SLOTS; s = s + 1) begin
        if (seq_take[s]) begin
          seq_busy[s] <= 1'b1;
          seq_owner[s*CTX_W+:CTX_W] <= offer_ctx[s*CTX_W+:CTX_W];
        end else if (job_prg_done[s]) begin
          seq_busy[s] <= 1'b0;
        end
      end

      // products and their numbers
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        prod_owed[c*OWED_W+:OWED_W] <= prod_owed[c*OWED_W+:OWED_W] + prod_take[c] - prod_done[c];
        prod_finished[c*OWED_W+:OWED_W] <= prod_finished[c*OWED_W+:OWED_W] + finish_count[c] -
            prod_done[c];
        if (prod_take[c]) begin
          grant_number[c*ORDER_W+:ORDER_W] <= grant_number[c*ORDER_W+:ORDER_W] + 1'b1;
        end
        accept_number[c*ORDER_W+:ORDER_W] <= accept_number[c*ORDER_W+:ORDER_W] + accept_count[c];
      end
      offer_number <= offer_number_now;

      // round-robin record
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        if (waiting_q[c] && !prod_ready[c]) begin
          passed_by[c*CONTEXTS+:CONTEXTS] <= passed_by[c*CONTEXTS+:CONTEXTS] | prod_ready;
        end else begin
          passed_by[c*CONTEXTS+:CONTEXTS] <= {CONTEXTS{1'b0}};
        end
      end

      // last cycle
      prod_valid_q <= prod_valid;
      prod_ready_q <= prod_ready;
      prod_desc_q <= prod_desc;
      offered_q <= offered;
      job_prg_valid_q <= job_prg_valid;
      job_prg_ready_q <= job_prg_ready;
      job_prg_desc_q <= job_prg_desc;
      hold_request_q <= job_hold_request;
      hold_grant_q <= job_hold_grant;
    end
  end

  // Neighbours follow their handshakes
  always @(*) begin
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      assume (prod_desc[c*PRG_W+:CTX_W] == c[CTX_W-1:0]);
      if (prod_valid_q[c] && !prod_ready_q[c] && prod_valid[c]) begin
        assume (prod_desc[c*PRG_W+:PRG_W] == prod_desc_q[c*PRG_W+:PRG_W]);
      end
    end
    for (s = 0; s < JOB_SLOTS; s = s + 1) begin
      if (seq_busy[s]) assume (!job_prg_ready[s]);
      if (!seq_busy[s] && !job_hold_grant[s]) assume (!job_prg_done[s]);
    end
  end

  // One grant at a time, only to a request that waited the cycle before and
  // had no offer then. Every done goes back to its own context exactly once,
  // and at most JOB_SLOTS products per context are out. Each offer starts
  // with the handshake of its product, holds until taken, and a context's
  // products are taken one offer at a time in the order of their grants.
  // While a context waits no other context is granted twice. A held slot
  // is empty and was empty when its hold began.
  reg [OWED_W:0] finish_sum;
  always @(*) begin
    finish_sum = {OWED_W + 1{1'b0}};
    if (rst_n) begin
      assert ((prod_ready & (prod_ready - 1'b1)) == {CONTEXTS{1'b0}});
      assert ((prod_ready & ~prod_valid) == {CONTEXTS{1'b0}});
      assert ((prod_fail & ~prod_done) == {CONTEXTS{1'b0}});
      if (past_valid) begin
        assert ((prod_ready & ~waiting_q) == {CONTEXTS{1'b0}});
      end
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        finish_sum = {1'b0, prod_finished[c*OWED_W+:OWED_W]} + {1'b0, finish_count[c]};
        if (prod_done[c]) begin
          assert (finish_sum != {OWED_W + 1{1'b0}});
        end
        assert (finish_sum <= {1'b0, prod_owed[c*OWED_W+:OWED_W]});
        assert (prod_owed[c*OWED_W+:OWED_W] <= JOB_SLOTS);
        if (waiting_q[c] && !prod_ready[c]) begin
          assert ((passed_by[c*CONTEXTS+:CONTEXTS] & prod_ready) == {CONTEXTS{1'b0}});
        end
      end
      for (s = 0; s < JOB_SLOTS; s = s + 1) begin
        if (job_prg_valid[s]) begin
          assert (prod_owed[offer_ctx[s*CTX_W+:CTX_W]*OWED_W+:OWED_W] != {OWED_W{1'b0}} ||
                  prod_take[offer_ctx[s*CTX_W+:CTX_W]]);
        end
        if (past_valid && job_prg_valid_q[s] && !job_prg_ready_q[s]) begin
          assert (job_prg_valid[s]);
          assert (job_prg_desc[s*PRG_W+:PRG_W] == job_prg_desc_q[s*PRG_W+:PRG_W]);
        end
        if (offer_new[s]) begin
          assert (prod_take[offer_ctx[s*CTX_W+:CTX_W]]);
          assert (job_prg_desc[s*PRG_W+:PRG_W] ==
                  prod_desc[offer_ctx[s*CTX_W+:CTX_W]*PRG_W+:PRG_W]);
        end
        if (seq_take[s]) begin
          assert (offer_number_now[s*ORDER_W+:ORDER_W] ==
                  accept_number[offer_ctx[s*CTX_W+:CTX_W]*ORDER_W+:ORDER_W]);
        end
        for (t = s + 1; t < JOB_SLOTS; t = t + 1) begin
          assert (!(job_prg_valid[s] && job_prg_valid[t] &&
                    offer_ctx[s*CTX_W+:CTX_W] == offer_ctx[t*CTX_W+:CTX_W]));
        end
        if (job_hold_grant[s]) begin
          assert (!job_prg_valid[s]);
          assert (past_valid && hold_request_q[s]);
        end
        if (job_hold_grant[s] && !hold_grant_q[s]) begin
          assert (!seq_busy[s] && !job_prg_valid_q[s]);
        end
      end
    end
  end

endmodule
