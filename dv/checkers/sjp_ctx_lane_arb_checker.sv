// Assertions of the lane arbiter, bound into every instance of sjp_ctx_lane_arb.
module sjp_ctx_lane_arb_checker (
    clk,
    rst_n,
    prod_valid,
    prod_desc,
    prod_ready,
    prod_done,
    prod_fail,
    job_prg_valid,
    job_prg_desc,
    job_prg_ready,
    job_prg_done,
    job_hold_request,
    job_hold_grant,
    offer_held,
    slot_fault
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [CONTEXTS-1:0] prod_valid;
  input logic [CONTEXTS*PRG_W-1:0] prod_desc;
  input logic [CONTEXTS-1:0] prod_ready;
  input logic [CONTEXTS-1:0] prod_done;
  input logic [CONTEXTS-1:0] prod_fail;
  input logic [JOB_SLOTS-1:0] job_prg_valid;
  input logic [JOB_SLOTS*PRG_W-1:0] job_prg_desc;
  input logic [JOB_SLOTS-1:0] job_prg_ready;
  input logic [JOB_SLOTS-1:0] job_prg_done;
  input logic [JOB_SLOTS-1:0] job_hold_request;
  input logic [JOB_SLOTS-1:0] job_hold_grant;
  input logic [CONTEXTS-1:0] offer_held;
  input logic [JOB_SLOTS-1:0] slot_fault;

  // A test that forces unused encodings turns off the assertions that such
  // an encoding breaks at once, and checks the endings itself.
  bit fault_inject;
  initial fault_inject = $test$plusargs("FAULT_INJECT");

  // The unused slot state, which ends the slot and fails a product it owes,
  // is never reached in normal operation.
  a_slot_state_named :
  assert property (@(posedge clk) disable iff (!rst_n || fault_inject) slot_fault == '0)
  else $error("a job slot in its unused state");

  // last cycle
  logic [CONTEXTS-1:0] waiting_q;
  logic [JOB_SLOTS-1:0] offer_waits_q;
  logic [JOB_SLOTS-1:0] hold_request_q;
  logic [JOB_SLOTS-1:0] hold_grant_q;
  logic [JOB_SLOTS*PRG_W-1:0] offer_desc_q;
  logic [JOB_SLOTS-1:0] seq_busy;
  logic [JOB_SLOTS-1:0] slot_used;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
      offer_waits_q <= '0;
      hold_request_q <= '0;
      hold_grant_q <= '0;
      offer_desc_q <= '0;
      seq_busy <= '0;
      slot_used <= '0;
    end else begin
      waiting_q <= prod_valid & ~prod_ready & ~offer_held;
      offer_waits_q <= job_prg_valid & ~job_prg_ready;
      hold_request_q <= job_hold_request;
      hold_grant_q <= job_hold_grant;
      offer_desc_q <= job_prg_desc;
      seq_busy <= (seq_busy & ~job_prg_done) | (job_prg_valid & job_prg_ready);
      slot_used <= (slot_used & ~(job_prg_done & seq_busy)) | job_prg_valid;
    end
  end

  wire [ CONTEXTS-1:0] taken = prod_valid & prod_ready;
  wire [JOB_SLOTS-1:0] offer_new = job_prg_valid & ~offer_waits_q;

  // one grant at a time, only to a request that already waited a cycle
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(prod_ready))
  else $error("two product grants in one cycle");
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (prod_ready & ~prod_valid) == '0)
  else $error("product granted without a request");
  a_grant_registered :
  assert property (@(posedge clk) disable iff (!rst_n) (prod_ready & ~waiting_q) == '0)
  else $error("product granted to a request that did not wait the cycle before");
  a_fail_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) (prod_fail & ~prod_done) == '0)
  else $error("product fail without its done");

  // Every offer starts with a handshake and holds until the sequencer takes
  // it. The previous values are kept by hand, because $stable and $past of
  // slices in a generate loop were mixed up between its instances.
  a_offer_new_granted :
  assert property (@(posedge clk) disable iff (!rst_n) offer_new != '0 |-> $onehot(
      offer_new
  ) && taken != '0)
  else $error("job slot offer without a product handshake");
  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
    a_offer_holds :
    assert property (@(posedge clk) disable iff (!rst_n || fault_inject)
        offer_waits_q[s] |-> job_prg_valid[s] &&
        job_prg_desc[s*PRG_W+:PRG_W] == offer_desc_q[s*PRG_W+:PRG_W])
    else $error("job slot %0d dropped or changed its offer", s);

    // a held slot is empty and stays so, and a hold starts only after its request
    a_hold_empty :
    assert property (@(posedge clk) disable iff (!rst_n) job_hold_grant[s] |-> !job_prg_valid[s])
    else $error("job slot %0d offers a product while held", s);
    a_hold_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_hold_grant[s] |-> hold_request_q[s] && !(slot_used[s] && !hold_grant_q[s]))
    else $error("job slot %0d held without a request or while in use", s);
  end

  // Products granted to each context and not yet done, and products that the
  // sequencer finished and the arbiter has not yet passed back
  int owner[JOB_SLOTS];
  int granted[CONTEXTS];
  int accepted[CONTEXTS];
  int offer_number[JOB_SLOTS];
  int owed[CONTEXTS];
  int finished[CONTEXTS];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        granted[c] <= 0;
        accepted[c] <= 0;
        owed[c] <= 0;
        finished[c] <= 0;
      end
      for (int s = 0; s < JOB_SLOTS; s++) begin
        owner[s] <= 0;
        offer_number[s] <= 0;
      end
    end else begin
      int grant_ctx;
      int owner_now  [JOB_SLOTS];
      int number_now [JOB_SLOTS];
      int taken_count[ CONTEXTS];
      int finish_now [ CONTEXTS];
      grant_ctx = -1;
      for (int c = 0; c < CONTEXTS; c++) begin
        taken_count[c] = accepted[c];
        finish_now[c]  = 0;
        if (taken[c]) grant_ctx = c;
      end

      // a new offer carries the product taken in the same cycle
      for (int s = 0; s < JOB_SLOTS; s++) begin
        owner_now[s]  = owner[s];
        number_now[s] = offer_number[s];
        if (offer_new[s] && grant_ctx >= 0) begin
          assert (job_prg_desc[s*PRG_W+:PRG_W] == prod_desc[grant_ctx*PRG_W+:PRG_W])
          else $error("job slot %0d offers another descriptor than context %0d's", s, grant_ctx);
          owner_now[s]  = grant_ctx;
          number_now[s] = granted[grant_ctx];
        end
      end

      // one offer per context, accepted in the order of the grants
      for (int s = 0; s < JOB_SLOTS; s++) begin
        for (int t = s + 1; t < JOB_SLOTS; t++) begin
          assert (!(job_prg_valid[s] && job_prg_valid[t] && owner_now[s] == owner_now[t]))
          else $error("context %0d offers two products at once", owner_now[s]);
        end
        if (job_prg_valid[s] && job_prg_ready[s]) begin
          assert (fault_inject || number_now[s] == taken_count[owner_now[s]])
          else
            $error(
                "context %0d product %0d accepted out of program order", owner_now[s], number_now[s]
            );
          taken_count[owner_now[s]]++;
        end
        if (seq_busy[s] && job_prg_done[s]) finish_now[owner[s]]++;
        owner[s] <= owner_now[s];
        offer_number[s] <= number_now[s];
      end

      // every done goes back to the context whose product finished, once
      for (int c = 0; c < CONTEXTS; c++) begin
        assert (fault_inject || !prod_done[c] || finished[c] + finish_now[c] > 0)
        else $error("product done for context %0d before the sequencer finished one", c);
        assert (finished[c] + finish_now[c] <= owed[c])
        else $error("context %0d has more products finished than granted", c);
        assert (owed[c] <= JOB_SLOTS)
        else $error("context %0d holds more than %0d products", c, JOB_SLOTS);
        accepted[c] <= taken_count[c];
        if (taken[c]) granted[c] <= granted[c] + 1;
        owed[c] <= owed[c] + int'(taken[c]) - int'(prod_done[c]);
        finished[c] <= finished[c] + finish_now[c] - int'(prod_done[c]);
      end
    end
  end

  // Round-robin: while a context waits, no other context is granted twice.
  logic [CONTEXTS-1:0] passed_by[CONTEXTS];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) passed_by[c] <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (!waiting_q[c] || prod_ready[c]) begin
          passed_by[c] <= '0;
        end else begin
          assert ((passed_by[c] & prod_ready) == '0)
          else $error("context %0d passed over twice by one context while it waits", c);
          passed_by[c] <= passed_by[c] | prod_ready;
        end
      end
    end
  end

endmodule

bind sjp_ctx_lane_arb sjp_ctx_lane_arb_checker #(
    .LANES(LANES),
    .CONTEXTS(CONTEXTS),
    .MAX_BITS(MAX_BITS)
) u_lane_arb_checker (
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
    .job_hold_request(job_hold_request),
    .job_hold_grant(job_hold_grant),
    .offer_held(offer_held),
    .slot_fault(slot_fault)
);
