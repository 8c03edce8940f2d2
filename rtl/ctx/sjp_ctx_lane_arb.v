// Product grant of the sequencer's two job slots.
// A free slot takes the next context with a ready product, round-robin after
// the context granted last, so every busy context gets one product in turn
// and a lone context can fill both slots. The slot then offers the product to
// the sequencer and stays with its context until the product is done, and the
// done pulse goes back to that context.
module sjp_ctx_lane_arb (
    clk,
    rst_n,
    prod_valid,
    prod_desc,
    prod_ready,
    prod_done,
    job_prg_valid,
    job_prg_desc,
    job_prg_ready,
    job_prg_done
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

  // sequencer job slots
  output [1:0] job_prg_valid;
  output [2*PRG_W-1:0] job_prg_desc;
  input [1:0] job_prg_ready;
  input [1:0] job_prg_done;

  localparam [1:0] SLOT_IDLE = 2'd0;
  localparam [1:0] SLOT_OFFER = 2'd1;
  localparam [1:0] SLOT_BUSY = 2'd2;

  reg     [            2*2-1:0] slot_state;
  reg     [JOB_SLOTS*CTX_W-1:0] slot_owner;
  reg     [JOB_SLOTS*PRG_W-1:0] slot_desc;
  reg     [      JOB_SLOTS-1:0] slot_done_pending;
  reg     [          CTX_W-1:0] last_grant;

  // grant
  reg     [          CTX_W-1:0] grant_ctx;
  reg                           grant_found;
  reg                           grant_slot;
  reg                           grant_free;
  reg     [          CTX_W-1:0] candidate;
  integer                       offset;
  integer                       c;

  always @(*) begin
    grant_ctx   = {CTX_W{1'b0}};
    grant_found = 1'b0;
    for (offset = CONTEXTS; offset >= 1; offset = offset - 1) begin
      candidate = last_grant + offset[CTX_W-1:0];
      if (prod_valid[candidate]) begin
        grant_ctx   = candidate;
        grant_found = 1'b1;
      end
    end
    grant_free = (slot_state[0+:2] == SLOT_IDLE) || (slot_state[2+:2] == SLOT_IDLE);
    grant_slot = (slot_state[0+:2] != SLOT_IDLE);
    prod_ready = {CONTEXTS{1'b0}};
    if (grant_found && grant_free) begin
      prod_ready[grant_ctx] = 1'b1;
    end
  end

  // done routing, one pulse per context per cycle
  reg [JOB_SLOTS-1:0] done_now;
  reg [JOB_SLOTS-1:0] done_emit;
  always @(*) begin
    done_now = slot_done_pending;
    if (slot_state[0+:2] == SLOT_BUSY && job_prg_done[0]) begin
      done_now[0] = 1'b1;
    end
    if (slot_state[2+:2] == SLOT_BUSY && job_prg_done[1]) begin
      done_now[1] = 1'b1;
    end
    done_emit[0] = done_now[0];
    done_emit[1] = done_now[1] &&
        !(done_now[0] && slot_owner[0+:CTX_W] == slot_owner[CTX_W+:CTX_W]);
    prod_done = {CONTEXTS{1'b0}};
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      if ((done_emit[0] && slot_owner[0+:CTX_W] == c[CTX_W-1:0]) ||
          (done_emit[1] && slot_owner[CTX_W+:CTX_W] == c[CTX_W-1:0])) begin
        prod_done[c] = 1'b1;
      end
    end
  end

  // slot state
  reg [2*2-1:0] slot_state_next;
  reg [JOB_SLOTS*CTX_W-1:0] slot_owner_next;
  reg [JOB_SLOTS-1:0] slot_done_pending_next;
  integer s;

  always @(*) begin
    slot_state_next = slot_state;
    slot_owner_next = slot_owner;
    slot_done_pending_next = slot_done_pending;
    for (s = 0; s < JOB_SLOTS; s = s + 1) begin
      case (slot_state[s*2+:2])
        SLOT_OFFER: begin
          if (job_prg_ready[s]) begin
            slot_state_next[s*2+:2] = SLOT_BUSY;
          end
        end
        SLOT_BUSY: begin
          if (done_emit[s]) begin
            slot_state_next[s*2+:2]   = SLOT_IDLE;
            slot_done_pending_next[s] = 1'b0;
          end else if (done_now[s]) begin
            slot_done_pending_next[s] = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
    if (grant_found && grant_free) begin
      slot_state_next[grant_slot*2+:2] = SLOT_OFFER;
      slot_owner_next[grant_slot*CTX_W+:CTX_W] = grant_ctx;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state        <= {2 * 2{1'b0}};
      slot_owner        <= {JOB_SLOTS * CTX_W{1'b0}};
      slot_done_pending <= {JOB_SLOTS{1'b0}};
      last_grant        <= {CTX_W{1'b1}};
    end else begin
      slot_state        <= slot_state_next;
      slot_owner        <= slot_owner_next;
      slot_done_pending <= slot_done_pending_next;
      if (grant_found && grant_free) begin
        last_grant <= grant_ctx;
      end
    end
  end

  // offered descriptor
  always @(posedge clk) begin
    if (grant_found && grant_free) begin
      slot_desc[grant_slot*PRG_W+:PRG_W] <= prod_desc[grant_ctx*PRG_W+:PRG_W];
    end
  end

  assign job_prg_valid[0] = (slot_state[0+:2] == SLOT_OFFER);
  assign job_prg_valid[1] = (slot_state[2+:2] == SLOT_OFFER);
  assign job_prg_desc = slot_desc;

endmodule
