// Bank and command-order invariants of the context manager.
module sjp_ctxmgr_checker #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    input wire clk,
    input wire rst_n,
    input wire cmd_valid,
    input wire cmd_ready,
    input wire [7:0] cmd_tag,
    input wire [$clog2(CONTEXTS)-1:0] cmd_ctx,
    input wire cpl_valid,
    input wire cpl_ready,
    input wire [7:0] cpl_tag,
    input wire [$clog2(CONTEXTS)-1:0] cpl_ctx,
    input wire [3:0] cpl_op,
    input wire [2:0] cpl_status,
    input wire load_valid,
    input wire load_ready,
    input wire [$clog2(CONTEXTS):0] load_bank,
    input wire [31:0] load_addr,
    input wire load_busy,
    input wire zero_valid,
    input wire zero_ready,
    input wire [$clog2(CONTEXTS):0] zero_bank,
    input wire [CONTEXTS-1:0] job_valid,
    input wire [CONTEXTS-1:0] job_ready,
    input wire [CONTEXTS*($clog2(CONTEXTS)+1)-1:0] job_bank,
    input wire [32*CONTEXTS-1:0] job_src,
    input wire [3*2*CONTEXTS-1:0] slot_state,
    input wire [2*CONTEXTS-1:0] slot_pinned,
    input wire [CONTEXTS-1:0] shadow,
    input wire [1:0] job_prg_valid,
    input wire [1:0] job_prg_ready
);

  `include "sjp_params.vh"
  `include "sjp_defs.vh"

  localparam QUEUE_DEPTH = 16;

  function automatic [2:0] state_of(input int bank);
    return slot_state[bank*3+:3];
  endfunction

  // Handshakes hold until taken
  property hold(logic valid, logic ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  assert property (hold(cpl_valid, cpl_ready))
  else $error("cpl_valid dropped");
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_ready |=> $stable(
      {cpl_tag, cpl_ctx, cpl_op, cpl_status}
  ))
  else $error("completion changed while waiting");
  assert property (hold(load_valid, load_ready))
  else $error("load_valid dropped");
  assert property (@(posedge clk) disable iff (!rst_n) load_valid && !load_ready |=> $stable(
      {load_bank, load_addr}
  ))
  else $error("load request changed while waiting");
  assert property (hold(zero_valid, zero_ready))
  else $error("zero_valid dropped");
  assert property (@(posedge clk) disable iff (!rst_n) zero_valid && !zero_ready |=> $stable(
      zero_bank
  ))
  else $error("zero_bank changed while waiting");
  assert property (hold(job_prg_valid[0], job_prg_ready[0]))
  else $error("job_prg_valid[0] dropped");
  assert property (hold(job_prg_valid[1], job_prg_ready[1]))
  else $error("job_prg_valid[1] dropped");

  genvar g;
  generate
    for (g = 0; g < CONTEXTS; g = g + 1) begin : g_context
      wire [BANK_W-1:0] bank = job_bank[g*BANK_W+:BANK_W];

      assert property (hold(job_valid[g], job_ready[g]))
      else $error("job_valid dropped");
      assert property (@(posedge clk) disable iff (!rst_n)
          job_valid[g] && !job_ready[g] |=> $stable(
          {job_bank[g*BANK_W+:BANK_W], job_src[g*32+:32]}
      ))
      else $error("job request changed while waiting");

      // at most one ACTIVE slot, and never the shadow slot
      assert property (@(posedge clk) disable iff (!rst_n) !(state_of(
          2 * g
      ) == BANK_ACTIVE && state_of(
          2 * g + 1
      ) == BANK_ACTIVE))
      else $error("context %0d has two ACTIVE slots", g);
      assert property (@(posedge clk) disable iff (!rst_n) state_of(
          2 * g + shadow[g]
      ) != BANK_ACTIVE)
      else $error("context %0d shadow slot is ACTIVE", g);

      // a commit flips the pointer and both slots in the same cycle
      assert property (@(posedge clk) disable iff (!rst_n) $changed(
          shadow[g]
      ) |-> state_of(
          2 * g + !shadow[g]
      ) == BANK_ACTIVE && $past(
          state_of(2 * g + shadow[g])
      ) == BANK_READY)
      else $error("context %0d commit not seen whole", g);

      // a job's bank is ACTIVE at issue and belongs to its context
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          job_valid[g]
      ) |-> state_of(
          bank
      ) == BANK_ACTIVE && bank[BANK_W-1:1] == g[BANK_W-2:0])
      else $error("context %0d job issued on a bank that is not ACTIVE", g);
    end

    for (g = 0; g < 2 * CONTEXTS; g = g + 1) begin : g_bank
      // a pinned bank is ACTIVE or RETIRED
      assert property (@(posedge clk) disable iff (!rst_n) slot_pinned[g] |-> state_of(
          g
      ) == BANK_ACTIVE || state_of(
          g
      ) == BANK_RETIRED)
      else $error("bank %0d pinned in state %0d", g, state_of(g));
      assert property (@(posedge clk) disable iff (!rst_n) state_of(g) <= BANK_ZEROIZING)
      else $error("bank %0d in an unknown state", g);
    end
  endgenerate

  // no zeroize of a pinned bank, nor of one outside ZEROIZING
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_valid |-> !slot_pinned[zero_bank] && state_of(
      zero_bank
  ) == BANK_ZEROIZING)
  else $error("zeroize of bank %0d pinned or not ZEROIZING", zero_bank);

  // a running load owns its slot
  assert property (@(posedge clk) disable iff (!rst_n) load_busy |-> state_of(
      load_bank
  ) == BANK_LOADING || state_of(
      load_bank
  ) == BANK_ZEROIZING)
  else $error("load slot %0d left LOADING early", load_bank);

  // Completions per context in push order, none lost or duplicated
  logic [7:0] order[CONTEXTS][$];
  int outstanding;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) order[c].delete();
      outstanding <= 0;
    end else begin
      if (cmd_valid && cmd_ready) order[cmd_ctx].push_back(cmd_tag);
      if (cpl_valid && cpl_ready) begin
        assert (order[cpl_ctx].size() > 0)
        else $error("completion for context %0d with nothing pushed", cpl_ctx);
        if (order[cpl_ctx].size() > 0) begin
          assert (order[cpl_ctx][0] == cpl_tag)
          else $error("context %0d completion tag %0d out of order", cpl_ctx, cpl_tag);
          void'(order[cpl_ctx].pop_front());
        end
      end
      outstanding <= outstanding + int'(cmd_valid && cmd_ready) - int'(cpl_valid && cpl_ready);
      assert (outstanding <= QUEUE_DEPTH)
      else $error("more than %0d commands outstanding", QUEUE_DEPTH);
    end
  end

endmodule

bind sjp_ctxmgr sjp_ctxmgr_checker #(
    .LANES(LANES),
    .CONTEXTS(CONTEXTS),
    .MAX_BITS(MAX_BITS)
) u_ctxmgr_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_tag(cmd_tag),
    .cmd_ctx(cmd_ctx),
    .cpl_valid(cpl_valid),
    .cpl_ready(cpl_ready),
    .cpl_tag(cpl_tag),
    .cpl_ctx(cpl_ctx),
    .cpl_op(cpl_op),
    .cpl_status(cpl_status),
    .load_valid(load_valid),
    .load_ready(load_ready),
    .load_bank(load_bank),
    .load_addr(load_addr),
    .load_busy(load_busy),
    .zero_valid(zero_valid),
    .zero_ready(zero_ready),
    .zero_bank(zero_bank),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job_bank(job_bank),
    .job_src(job_src),
    .slot_state(slot_state),
    .slot_pinned(slot_pinned),
    .shadow(shadow),
    .job_prg_valid(job_prg_valid),
    .job_prg_ready(job_prg_ready)
);
