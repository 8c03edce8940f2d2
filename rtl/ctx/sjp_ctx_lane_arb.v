// Product grant of the sequencer's job slots.
// A free slot takes the next context with a ready product, round-robin after
// the context picked last, so every busy context gets one product in turn
// and a lone context can fill every slot. We pick from registers a cycle
// ahead, and in the next cycle the pick raises prod_ready and the slot's
// offer together. The slot stays with its context until the product is
// done, and the done pulse goes back to that context with the program's
// fail bit. A slot can also be held empty for another user on request.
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
    job_prg_fail,
    job_hold_request,
    job_hold_grant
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
  output [CONTEXTS-1:0] prod_ready;
  output reg [CONTEXTS-1:0] prod_done;
  output reg [CONTEXTS-1:0] prod_fail;

  // sequencer job slots
  output [JOB_SLOTS-1:0] job_prg_valid;
  output [JOB_SLOTS*PRG_W-1:0] job_prg_desc;
  input [JOB_SLOTS-1:0] job_prg_ready;
  input [JOB_SLOTS-1:0] job_prg_done;
  input [JOB_SLOTS-1:0] job_prg_fail;

  // job slots held empty
  input [JOB_SLOTS-1:0] job_hold_request;
  output reg [JOB_SLOTS-1:0] job_hold_grant;

  localparam SLOT_STATE_W = 2;
  localparam [SLOT_STATE_W-1:0] SLOT_IDLE = 2'd0;
  localparam [SLOT_STATE_W-1:0] SLOT_OFFER = 2'd1;
  localparam [SLOT_STATE_W-1:0] SLOT_BUSY = 2'd2;
  localparam SLOT_INDEX_W = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1;
  localparam [CONTEXTS-1:0] CONTEXT_ONE = 1;

  reg [JOB_SLOTS*SLOT_STATE_W-1:0] slot_state;
  reg [JOB_SLOTS*CONTEXTS-1:0] slot_owner;
  reg [JOB_SLOTS*PRG_W-1:0] slot_desc;
  reg [JOB_SLOTS-1:0] slot_fresh;
  reg [JOB_SLOTS-1:0] slot_done_pending;
  reg [JOB_SLOTS-1:0] slot_fail_pending;
  reg [CONTEXTS-1:0] pick_ready;
  reg [CONTEXTS-1:0] pick_after;

  // slot views
  reg [JOB_SLOTS-1:0] slot_idle;
  reg [JOB_SLOTS-1:0] slot_offer;
  reg [JOB_SLOTS-1:0] slot_busy;
  reg [JOB_SLOTS-1:0] slot_fault;
  integer view_s;

  always @(*) begin
    for (view_s = 0; view_s < JOB_SLOTS; view_s = view_s + 1) begin
      slot_idle[view_s]  = (slot_state[view_s*SLOT_STATE_W+:SLOT_STATE_W] == SLOT_IDLE);
      slot_offer[view_s] = (slot_state[view_s*SLOT_STATE_W+:SLOT_STATE_W] == SLOT_OFFER);
      slot_busy[view_s]  = (slot_state[view_s*SLOT_STATE_W+:SLOT_STATE_W] == SLOT_BUSY);
      slot_fault[view_s] = !slot_idle[view_s] && !slot_offer[view_s] && !slot_busy[view_s];
    end
  end

  // Handshake of the last pick. A request holds until it is taken, but we
  // still check it here and offer the slot only with it, so that a request
  // withdrawn after the pick can never run a stale descriptor.
  assign prod_ready = pick_ready & prod_valid;
  wire pick_taken = |prod_ready;
  assign job_prg_valid = slot_offer & (~slot_fresh | {JOB_SLOTS{pick_taken}});
  assign job_prg_desc  = slot_desc;

  // The sequencer orders programs by acceptance, so a context that owns an
  // offering slot gets no new pick, and its products reach the sequencer in
  // program order. We leave job_prg_ready out to keep the pick on registers.
  reg [CONTEXTS-1:0] offer_held;
  integer held_s;

  always @(*) begin
    offer_held = {CONTEXTS{1'b0}};
    for (held_s = 0; held_s < JOB_SLOTS; held_s = held_s + 1) begin
      if (slot_offer[held_s]) begin
        offer_held = offer_held | slot_owner[held_s*CONTEXTS+:CONTEXTS];
      end
    end
  end

  // Pick, the first eligible context after the one picked last
  wire [CONTEXTS-1:0] eligible = prod_valid & ~offer_held;
  wire [CONTEXTS-1:0] eligible_after = eligible & pick_after;
  wire [CONTEXTS-1:0] pick_set = (|eligible_after) ? eligible_after : eligible;
  wire [CONTEXTS-1:0] pick = pick_set & (~pick_set + CONTEXT_ONE);
  wire [JOB_SLOTS-1:0] slot_free = slot_idle & ~job_hold_grant & ~job_hold_request;
  reg [SLOT_INDEX_W-1:0] pick_slot;
  reg [PRG_W-1:0] pick_desc;
  integer free_s;
  integer desc_c;

  always @(*) begin
    // lowest free slot
    pick_slot = {SLOT_INDEX_W{1'b0}};
    for (free_s = JOB_SLOTS - 1; free_s >= 0; free_s = free_s - 1) begin
      if (slot_free[free_s]) begin
        pick_slot = free_s[SLOT_INDEX_W-1:0];
      end
    end

    pick_desc = {PRG_W{1'b0}};
    for (desc_c = 0; desc_c < CONTEXTS; desc_c = desc_c + 1) begin
      if (pick[desc_c]) begin
        pick_desc = pick_desc | prod_desc[desc_c*PRG_W+:PRG_W];
      end
    end
  end

  wire pick_fire = (|slot_free) && (|eligible);

  // An unused slot state can only come from a fault. The slot ends once its
  // sequencer slot is idle or finishes, and a product that it still owes
  // its owner then comes back done and failed. Only a slot with an offer or
  // a product has an owner, so an idle or held slot ends without a done.
  wire [JOB_SLOTS-1:0] fault_end = slot_fault & (job_prg_ready | job_prg_done);
  reg [JOB_SLOTS-1:0] slot_owed;
  integer owed_s;

  always @(*) begin
    for (owed_s = 0; owed_s < JOB_SLOTS; owed_s = owed_s + 1) begin
      slot_owed[owed_s] = (slot_owner[owed_s*CONTEXTS+:CONTEXTS] != {CONTEXTS{1'b0}}) &&
          !(slot_fresh[owed_s] && !pick_taken);
    end
  end

  // Done routing, one pulse per context per cycle. When slots of one context
  // finish together the lowest goes first and the others wait a cycle each.
  reg [JOB_SLOTS-1:0] done_now;
  reg [JOB_SLOTS-1:0] fail_now;
  reg [JOB_SLOTS-1:0] done_emit;
  integer done_s;
  integer lower_s;

  always @(*) begin
    done_now = slot_done_pending | (slot_busy & job_prg_done) | (fault_end & slot_owed);
    fail_now = (slot_done_pending & slot_fail_pending) |
        (~slot_done_pending & slot_busy & job_prg_done & job_prg_fail) | (slot_fault & done_now);
    for (done_s = 0; done_s < JOB_SLOTS; done_s = done_s + 1) begin
      done_emit[done_s] = done_now[done_s];
      for (lower_s = 0; lower_s < done_s; lower_s = lower_s + 1) begin
        if (done_now[lower_s] && (slot_owner[lower_s*CONTEXTS+:CONTEXTS] ==
                                  slot_owner[done_s*CONTEXTS+:CONTEXTS])) begin
          done_emit[done_s] = 1'b0;
        end
      end
    end

    prod_done = {CONTEXTS{1'b0}};
    prod_fail = {CONTEXTS{1'b0}};
    for (done_s = 0; done_s < JOB_SLOTS; done_s = done_s + 1) begin
      if (done_emit[done_s]) begin
        prod_done = prod_done | slot_owner[done_s*CONTEXTS+:CONTEXTS];
      end
      if (done_emit[done_s] && fail_now[done_s]) begin
        prod_fail = prod_fail | slot_owner[done_s*CONTEXTS+:CONTEXTS];
      end
    end
  end

  // slot state
  reg [JOB_SLOTS*SLOT_STATE_W-1:0] slot_state_next;
  reg [JOB_SLOTS*CONTEXTS-1:0] slot_owner_next;
  reg [JOB_SLOTS-1:0] slot_fresh_next;
  reg [JOB_SLOTS-1:0] slot_done_pending_next;
  reg [JOB_SLOTS-1:0] slot_fail_pending_next;
  integer s;

  always @(*) begin
    slot_state_next = slot_state;
    slot_owner_next = slot_owner;
    slot_fresh_next = {JOB_SLOTS{1'b0}};
    slot_done_pending_next = slot_done_pending;
    slot_fail_pending_next = slot_fail_pending;
    for (s = 0; s < JOB_SLOTS; s = s + 1) begin
      if (slot_fresh[s] && !pick_taken) begin
        slot_state_next[s*SLOT_STATE_W+:SLOT_STATE_W] = SLOT_IDLE;
        slot_owner_next[s*CONTEXTS+:CONTEXTS] = {CONTEXTS{1'b0}};
      end else if (job_prg_valid[s] && job_prg_ready[s]) begin
        slot_state_next[s*SLOT_STATE_W+:SLOT_STATE_W] = SLOT_BUSY;
      end
      if (done_emit[s]) begin
        slot_state_next[s*SLOT_STATE_W+:SLOT_STATE_W] = SLOT_IDLE;
        slot_owner_next[s*CONTEXTS+:CONTEXTS] = {CONTEXTS{1'b0}};
        slot_done_pending_next[s] = 1'b0;
      end else if (done_now[s]) begin
        slot_done_pending_next[s] = 1'b1;
        slot_fail_pending_next[s] = fail_now[s];
      end else if (fault_end[s] && !slot_owed[s]) begin
        slot_state_next[s*SLOT_STATE_W+:SLOT_STATE_W] = SLOT_IDLE;
        slot_owner_next[s*CONTEXTS+:CONTEXTS] = {CONTEXTS{1'b0}};
      end
    end
    if (pick_fire) begin
      slot_state_next[pick_slot*SLOT_STATE_W+:SLOT_STATE_W] = SLOT_OFFER;
      slot_owner_next[pick_slot*CONTEXTS+:CONTEXTS] = pick;
      slot_fresh_next[pick_slot] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state        <= {JOB_SLOTS * SLOT_STATE_W{1'b0}};
      slot_owner        <= {JOB_SLOTS * CONTEXTS{1'b0}};
      slot_fresh        <= {JOB_SLOTS{1'b0}};
      slot_done_pending <= {JOB_SLOTS{1'b0}};
      slot_fail_pending <= {JOB_SLOTS{1'b0}};
      pick_ready        <= {CONTEXTS{1'b0}};
      pick_after        <= {CONTEXTS{1'b0}};
      job_hold_grant    <= {JOB_SLOTS{1'b0}};
    end else begin
      slot_state        <= slot_state_next;
      slot_owner        <= slot_owner_next;
      slot_fresh        <= slot_fresh_next;
      slot_done_pending <= slot_done_pending_next;
      slot_fail_pending <= slot_fail_pending_next;
      pick_ready        <= pick_fire ? pick : {CONTEXTS{1'b0}};

      // A pick of the top context empties the mask, so the lowest is next.
      if (pick_fire) begin
        pick_after <= ~((pick << 1) - CONTEXT_ONE);
      end

      // a hold starts only on an empty slot and ends with its request
      job_hold_grant <= job_hold_request & (job_hold_grant | slot_idle);
    end
  end

  // offered descriptor
  always @(posedge clk) begin
    if (pick_fire) begin
      slot_desc[pick_slot*PRG_W+:PRG_W] <= pick_desc;
    end
  end

endmodule
