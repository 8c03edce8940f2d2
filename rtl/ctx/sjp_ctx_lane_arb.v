// Product grant of the sequencer's job slots.
// A free slot takes the next context with a ready product, round-robin after
// the context granted last, so every busy context gets one product in turn
// and a lone context can fill every slot. The slot then offers the product to
// the sequencer and stays with its context until the product is done, and the
// done pulse goes back to that context with the program's fail bit.
module sjp_ctx_lane_arb (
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
    job_prg_fail
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  `include "sjp_params.vh"
  `include "sjp_defs.vh"

  input clk;
  input rst_n;

  // products of the contexts
  input [CONTEXTS-1:0] prod_valid;
  input [CONTEXTS*PRG_W-1:0] prod_desc;
  output reg [CONTEXTS-1:0] prod_ready;
  output reg [CONTEXTS-1:0] prod_done;
  output reg [CONTEXTS-1:0] prod_fail;

  // sequencer job slots
  output [JOB_SLOTS-1:0] job_prg_valid;
  output [JOB_SLOTS*PRG_W-1:0] job_prg_desc;
  input [JOB_SLOTS-1:0] job_prg_ready;
  input [JOB_SLOTS-1:0] job_prg_done;
  input [JOB_SLOTS-1:0] job_prg_fail;

  localparam SLOT_STATE_W = 2;
  localparam [SLOT_STATE_W-1:0] SLOT_IDLE = 2'd0;
  localparam [SLOT_STATE_W-1:0] SLOT_OFFER = 2'd1;
  localparam [SLOT_STATE_W-1:0] SLOT_BUSY = 2'd2;
  localparam SLOT_INDEX_W = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1;

  reg [JOB_SLOTS*SLOT_STATE_W-1:0] slot_state;
  reg [JOB_SLOTS*CTX_W-1:0] slot_owner;
  reg [JOB_SLOTS*PRG_W-1:0] slot_desc;
  reg [JOB_SLOTS-1:0] slot_done_pending;
  reg [JOB_SLOTS-1:0] slot_fail_pending;
  reg [CTX_W-1:0] last_grant;

  // slot views
  reg [JOB_SLOTS-1:0] slot_idle;
  reg [JOB_SLOTS-1:0] slot_offer;
  reg [JOB_SLOTS-1:0] slot_busy;
  integer view_s;

  always @(*) begin
    for (view_s = 0; view_s < JOB_SLOTS; view_s = view_s + 1) begin
      slot_idle[view_s]  = (slot_state[view_s*SLOT_STATE_W+:SLOT_STATE_W] == SLOT_IDLE);
      slot_offer[view_s] = (slot_state[view_s*SLOT_STATE_W+:SLOT_STATE_W] == SLOT_OFFER);
      slot_busy[view_s]  = (slot_state[view_s*SLOT_STATE_W+:SLOT_STATE_W] == SLOT_BUSY);
    end
  end

  // The sequencer orders programs by acceptance, so a context whose last
  // product is still offered and not taken in this cycle gets no new grant.
  // Its products therefore reach the sequencer in program order.
  reg [CONTEXTS-1:0] offer_held;
  integer held_s;

  always @(*) begin
    offer_held = {CONTEXTS{1'b0}};
    for (held_s = 0; held_s < JOB_SLOTS; held_s = held_s + 1) begin
      if (slot_offer[held_s] && !job_prg_ready[held_s]) begin
        offer_held[slot_owner[held_s*CTX_W+:CTX_W]] = 1'b1;
      end
    end
  end

  // grant
  wire [CONTEXTS-1:0] eligible = prod_valid & ~offer_held;
  reg [CTX_W-1:0] grant_ctx;
  reg grant_found;
  reg [SLOT_INDEX_W-1:0] grant_slot;
  reg grant_free;
  reg grant_fire;
  reg [CTX_W-1:0] candidate;
  integer offset;
  integer free_s;

  always @(*) begin
    grant_ctx   = {CTX_W{1'b0}};
    grant_found = 1'b0;
    for (offset = CONTEXTS; offset >= 1; offset = offset - 1) begin
      candidate = last_grant + offset[CTX_W-1:0];
      if (eligible[candidate]) begin
        grant_ctx   = candidate;
        grant_found = 1'b1;
      end
    end

    // lowest free slot
    grant_free = 1'b0;
    grant_slot = {SLOT_INDEX_W{1'b0}};
    for (free_s = JOB_SLOTS - 1; free_s >= 0; free_s = free_s - 1) begin
      if (slot_idle[free_s]) begin
        grant_free = 1'b1;
        grant_slot = free_s[SLOT_INDEX_W-1:0];
      end
    end

    grant_fire = grant_found && grant_free;
    prod_ready = {CONTEXTS{1'b0}};
    if (grant_fire) begin
      prod_ready[grant_ctx] = 1'b1;
    end
  end

  // Done routing, one pulse per context per cycle. When slots of one context
  // finish together the lowest goes first and the others wait a cycle each.
  reg [JOB_SLOTS-1:0] done_now;
  reg [JOB_SLOTS-1:0] fail_now;
  reg [JOB_SLOTS-1:0] done_emit;
  integer done_s;
  integer lower_s;
  integer c;

  always @(*) begin
    done_now = slot_done_pending | (slot_busy & job_prg_done);
    fail_now = (slot_done_pending & slot_fail_pending) |
        (~slot_done_pending & slot_busy & job_prg_done & job_prg_fail);
    for (done_s = 0; done_s < JOB_SLOTS; done_s = done_s + 1) begin
      done_emit[done_s] = done_now[done_s];
      for (lower_s = 0; lower_s < done_s; lower_s = lower_s + 1) begin
        if (done_now[lower_s] &&
            slot_owner[lower_s*CTX_W+:CTX_W] == slot_owner[done_s*CTX_W+:CTX_W]) begin
          done_emit[done_s] = 1'b0;
        end
      end
    end
    prod_done = {CONTEXTS{1'b0}};
    prod_fail = {CONTEXTS{1'b0}};
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      for (done_s = 0; done_s < JOB_SLOTS; done_s = done_s + 1) begin
        if (done_emit[done_s] && slot_owner[done_s*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
          prod_done[c] = 1'b1;
          prod_fail[c] = fail_now[done_s];
        end
      end
    end
  end

  // slot state
  reg [JOB_SLOTS*SLOT_STATE_W-1:0] slot_state_next;
  reg [JOB_SLOTS*CTX_W-1:0] slot_owner_next;
  reg [JOB_SLOTS-1:0] slot_done_pending_next;
  reg [JOB_SLOTS-1:0] slot_fail_pending_next;
  integer s;

  always @(*) begin
    slot_state_next = slot_state;
    slot_owner_next = slot_owner;
    slot_done_pending_next = slot_done_pending;
    slot_fail_pending_next = slot_fail_pending;
    for (s = 0; s < JOB_SLOTS; s = s + 1) begin
      if (slot_offer[s] && job_prg_ready[s]) begin
        slot_state_next[s*SLOT_STATE_W+:SLOT_STATE_W] = SLOT_BUSY;
      end
      if (slot_busy[s] && done_emit[s]) begin
        slot_state_next[s*SLOT_STATE_W+:SLOT_STATE_W] = SLOT_IDLE;
        slot_done_pending_next[s] = 1'b0;
      end else if (slot_busy[s] && done_now[s]) begin
        slot_done_pending_next[s] = 1'b1;
        slot_fail_pending_next[s] = fail_now[s];
      end
    end
    if (grant_fire) begin
      slot_state_next[grant_slot*SLOT_STATE_W+:SLOT_STATE_W] = SLOT_OFFER;
      slot_owner_next[grant_slot*CTX_W+:CTX_W] = grant_ctx;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state        <= {JOB_SLOTS * SLOT_STATE_W{1'b0}};
      slot_owner        <= {JOB_SLOTS * CTX_W{1'b0}};
      slot_done_pending <= {JOB_SLOTS{1'b0}};
      slot_fail_pending <= {JOB_SLOTS{1'b0}};
      last_grant        <= {CTX_W{1'b1}};
    end else begin
      slot_state        <= slot_state_next;
      slot_owner        <= slot_owner_next;
      slot_done_pending <= slot_done_pending_next;
      slot_fail_pending <= slot_fail_pending_next;
      if (grant_fire) begin
        last_grant <= grant_ctx;
      end
    end
  end

  // offered descriptor
  always @(posedge clk) begin
    if (grant_fire) begin
      slot_desc[grant_slot*PRG_W+:PRG_W] <= prod_desc[grant_ctx*PRG_W+:PRG_W];
    end
  end

  assign job_prg_valid = slot_offer;
  assign job_prg_desc  = slot_desc;

endmodule
