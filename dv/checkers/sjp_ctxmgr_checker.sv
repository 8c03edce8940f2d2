// Bank and command-order invariants of the context manager.
module sjp_ctxmgr_checker (
    clk,
    rst_n,
    cmd_valid,
    cmd_ready,
    cmd_tag,
    cmd_ctx,
    cpl_valid,
    cpl_ready,
    cpl_tag,
    cpl_ctx,
    cpl_op,
    cpl_status,
    load_valid,
    load_ready,
    load_ctx,
    load_bank,
    load_addr,
    load_busy,
    zero_valid,
    zero_ready,
    zero_bank,
    job_valid,
    job_ready,
    job_bank,
    job_private,
    job_src,
    job_words,
    job_class,
    job_ebits,
    job_e,
    job_done,
    ctx_running,
    slot_state,
    slot_pinned,
    shadow,
    prod_valid,
    prod_desc,
    prod_ready,
    prod_done,
    job_prg_valid,
    job_prg_ready,
    job_prg_desc,
    job_prg_done,
    job_hold_grant,
    abort_valid,
    entry_valid,
    entry_wait,
    entry_done,
    entry_abort,
    entry_is_job,
    entry_is_load,
    entry_is_commit,
    load_abort,
    job_abort,
    load_done,
    load_status,
    load_words,
    abort_ctx,
    entry_ctx,
    entry_status,
    entry_job_end,
    job_status,
    load_entry,
    load_zeroizing,
    entry_fault,
    post_now,
    pop_valid
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  `include "sjp_params.vh"
  `include "sjp_defs.vh"

  input clk;
  input rst_n;
  input cmd_valid;
  input cmd_ready;
  input [7:0] cmd_tag;
  input [CTX_W-1:0] cmd_ctx;
  input cpl_valid;
  input cpl_ready;
  input [7:0] cpl_tag;
  input [CTX_W-1:0] cpl_ctx;
  input [3:0] cpl_op;
  input [2:0] cpl_status;
  input load_valid;
  input load_ready;
  input [CTX_W-1:0] load_ctx;
  input [BANK_W-1:0] load_bank;
  input [31:0] load_addr;
  input load_busy;
  input zero_valid;
  input zero_ready;
  input [BANK_W-1:0] zero_bank;
  input [CONTEXTS-1:0] job_valid;
  input [CONTEXTS-1:0] job_ready;
  input [BANK_W*CONTEXTS-1:0] job_bank;
  input [CONTEXTS-1:0] job_private;
  input [32*CONTEXTS-1:0] job_src;
  input [7*CONTEXTS-1:0] job_words;
  input [4*CONTEXTS-1:0] job_class;
  input [7*CONTEXTS-1:0] job_ebits;
  input [64*CONTEXTS-1:0] job_e;
  input [CONTEXTS-1:0] job_done;
  input [CONTEXTS-1:0] ctx_running;
  input [3*2*CONTEXTS-1:0] slot_state;
  input [2*CONTEXTS-1:0] slot_pinned;
  input [CONTEXTS-1:0] shadow;
  input [CONTEXTS-1:0] prod_valid;
  input [CONTEXTS*PRG_W-1:0] prod_desc;
  input [CONTEXTS-1:0] prod_ready;
  input [CONTEXTS-1:0] prod_done;
  input [JOB_SLOTS-1:0] job_prg_valid;
  input [JOB_SLOTS-1:0] job_prg_ready;
  input [JOB_SLOTS*PRG_W-1:0] job_prg_desc;
  input [JOB_SLOTS-1:0] job_hold_grant;
  input [JOB_SLOTS-1:0] job_prg_done;
  input abort_valid;
  input [15:0] entry_valid;
  input [15:0] entry_wait;
  input [15:0] entry_done;
  input [15:0] entry_abort;
  input [15:0] entry_is_job;
  input [15:0] entry_is_load;
  input [15:0] entry_is_commit;
  input load_abort;
  input [CONTEXTS-1:0] job_abort;
  input load_done;
  input [2:0] load_status;
  input [6:0] load_words;
  input [CTX_W-1:0] abort_ctx;
  input [16*CTX_W-1:0] entry_ctx;
  input [16*3-1:0] entry_status;
  input [15:0] entry_job_end;
  input [3*CONTEXTS-1:0] job_status;
  input [3:0] load_entry;
  input load_zeroizing;
  input [15:0] entry_fault;
  input [CONTEXTS-1:0] post_now;
  input pop_valid;

  localparam QUEUE_DEPTH = 16;

  // A test that forces unused encodings turns off the assertions that such
  // an encoding breaks at once, and checks the endings itself.
  bit fault_inject;
  initial fault_inject = $test$plusargs("FAULT_INJECT");

  function automatic [2:0] state_of(input int bank);
    return slot_state[bank*3+:3];
  endfunction

  // slots whose state is one of the named encodings
  logic [2*CONTEXTS-1:0] slot_state_known;
  always_comb begin
    for (int bank = 0; bank < 2 * CONTEXTS; bank++)
      slot_state_known[bank] = state_of(bank) <= BANK_ZEROIZING;
  end

  // slot states of the two cycles before
  logic [3*2*CONTEXTS-1:0] slot_state_last;
  logic [3*2*CONTEXTS-1:0] slot_state_older;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state_last  <= '0;
      slot_state_older <= '0;
    end else begin
      slot_state_last  <= slot_state;
      slot_state_older <= slot_state_last;
    end
  end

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
  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_job_slot
    assert property (@(posedge clk) disable iff (!rst_n || fault_inject)
        job_prg_valid[s] && !job_prg_ready[s] |=> job_prg_valid[s])
    else $error("job_prg_valid[%0d] dropped", s);

    // a slot held for key setup's wipe takes no program
    a_held_slot_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_hold_grant[s] |-> !(job_prg_valid[s] && job_prg_ready[s]))
    else $error("job slot %0d took a program while held", s);
  end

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

      // one job at a time per context
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          job_valid[g]
      ) |-> !$past(
          ctx_running[g]
      ))
      else $error("context %0d issued a job while one runs", g);

      // a running job sees one bank and one key until it ends
      assert property (@(posedge clk) disable iff (!rst_n) ctx_running[g] && $past(
          ctx_running[g]
      ) |-> $stable(
          {
            job_bank[g*BANK_W+:BANK_W],
            job_private[g],
            job_words[g*7+:7],
            job_class[g*4+:4],
            job_ebits[g*7+:7],
            job_e[g*64+:64]
          }
      ))
      else $error("context %0d key changed under a running job", g);

      // a slot turns ACTIVE only from READY with the pointer flip, and
      // leaves ACTIVE only with the flip, for RETIRED or ZEROIZING
      for (genvar s = 0; s < 2; s++) begin : g_slot
        // every slot change is one of the specification's table
        assert property (@(posedge clk) disable iff (!rst_n || fault_inject) $changed(
            state_of(2 * g + s)
        ) |-> ($past(
            state_of(2 * g + s)
        ) == BANK_EMPTY && state_of(
            2 * g + s
        ) == BANK_LOADING) || ($past(
            state_of(2 * g + s)
        ) == BANK_LOADING && state_of(
            2 * g + s
        ) inside {BANK_READY, BANK_ZEROIZING, BANK_EMPTY}) || ($past(
            state_of(2 * g + s)
        ) == BANK_READY && state_of(
            2 * g + s
        ) inside {BANK_LOADING, BANK_ACTIVE}) || ($past(
            state_of(2 * g + s)
        ) == BANK_ACTIVE && state_of(
            2 * g + s
        ) inside {BANK_RETIRED, BANK_ZEROIZING}) || ($past(
            state_of(2 * g + s)
        ) == BANK_RETIRED && state_of(
            2 * g + s
        ) == BANK_ZEROIZING) || ($past(
            state_of(2 * g + s)
        ) == BANK_ZEROIZING && state_of(
            2 * g + s
        ) == BANK_EMPTY))
        else $error("context %0d slot %0d changed state outside the table", g, s);

        assert property (@(posedge clk) disable iff (!rst_n) state_of(
            2 * g + s
        ) == BANK_ACTIVE && $past(
            state_of(2 * g + s)
        ) != BANK_ACTIVE |-> $changed(
            shadow[g]
        ) && $past(
            shadow[g]
        ) == s && $past(
            state_of(2 * g + s)
        ) == BANK_READY)
        else $error("context %0d slot %0d ACTIVE outside a commit", g, s);
        assert property (@(posedge clk) disable iff (!rst_n) $past(
            state_of(2 * g + s)
        ) == BANK_ACTIVE && state_of(
            2 * g + s
        ) != BANK_ACTIVE |-> $changed(
            shadow[g]
        ) && (state_of(
            2 * g + s
        ) == BANK_RETIRED || state_of(
            2 * g + s
        ) == BANK_ZEROIZING))
        else $error("context %0d slot %0d left ACTIVE outside a commit", g, s);
      end
    end

    for (g = 0; g < 2 * CONTEXTS; g = g + 1) begin : g_bank
      // a pinned bank is ACTIVE or RETIRED
      assert property (@(posedge clk) disable iff (!rst_n) slot_pinned[g] |-> state_of(
          g
      ) == BANK_ACTIVE || state_of(
          g
      ) == BANK_RETIRED)
      else $error("bank %0d pinned in state %0d", g, state_of(g));
      assert property (@(posedge clk) disable iff (!rst_n || fault_inject) state_of(
          g
      ) <= BANK_ZEROIZING)
      else $error("bank %0d in an unknown state", g);
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          state_of(g)
      ) == BANK_RETIRED && state_of(
          g
      ) != BANK_RETIRED |-> state_of(
          g
      ) == BANK_ZEROIZING)
      else $error("bank %0d left RETIRED for %0d", g, state_of(g));
    end
  endgenerate

  // no zeroize of a pinned bank, nor of one outside ZEROIZING
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_valid |-> !slot_pinned[zero_bank] && state_of(
      zero_bank
  ) == BANK_ZEROIZING)
  else $error("zeroize of bank %0d pinned or not ZEROIZING", zero_bank);

  // a load fills its context's shadow slot, never a pinned one
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid |-> load_bank == {load_ctx, shadow[load_ctx]} && !slot_pinned[load_bank])
  else $error("load into bank %0d, not the free shadow slot", load_bank);

  // a running load owns its slot
  assert property (@(posedge clk) disable iff (!rst_n || fault_inject) load_busy |-> state_of(
      load_bank
  ) == BANK_LOADING || state_of(
      load_bank
  ) == BANK_ZEROIZING)
  else $error("load slot %0d left LOADING early", load_bank);

  // Requests in the same cycle

  // An abort beats a job issue, a commit swap and a load start of its
  // context at its edge, and every waiting command of the context ends ABORTED.
  for (genvar g = 0; g < CONTEXTS; g++) begin : g_abort_edge
    a_abort_beats_start :
    assert property (@(posedge clk) disable iff (!rst_n) abort_valid && abort_ctx == g |=> !$rose(
        job_valid[g]
    ) && $stable(
        shadow[g]
    ) && !($rose(
        load_valid
    ) && load_ctx == g))
    else $error("context %0d started a command at the edge of its abort", g);
  end

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_abort_entry
    a_abort_ends_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_abort[i] && entry_wait[i] |=> entry_done[i] && entry_status[i*3+:3] == ST_ABORTED)
    else $error("entry %0d waited through an abort", i);

    // a job that ends at the abort's edge keeps its status
    wire [CTX_W-1:0] owner = entry_ctx[i*CTX_W+:CTX_W];
    wire [2:0] status = job_status[owner*3+:3];
    a_abort_keeps_job_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_job_end[i] && entry_abort[i] |=> entry_done[i] && entry_status[i*3+:3] == $past(
        status
    ))
    else $error("entry %0d lost its job's status to an abort at its end", i);
  end

  // a load that ends at the abort's edge keeps its status, and a good key
  // leaves its slot READY
  wire load_end_at_abort = load_busy && load_done && !load_zeroizing && !load_abort &&
      abort_valid && abort_ctx == load_ctx;
  a_abort_keeps_load_end :
  assert property (@(posedge clk) disable iff (!rst_n) load_end_at_abort |=> entry_status[$past(
      load_entry
  )*3+:3] == $past(
      load_status
  ) && ($past(
      load_status
  ) != ST_OK || state_of(
      load_bank
  ) == BANK_READY))
  else $error("load of bank %0d lost its outcome to an abort at its end", load_bank);

  // Completions of contexts ready at one edge post at successive edges, the
  // lowest context first, and otherwise the longest waiting first. We keep
  // the edge at which each context's head became ready to post.
  longint edge_count;
  longint ready_edge[CONTEXTS];
  logic [CONTEXTS-1:0] ready_wait;
  int ready_first;
  always_comb begin
    ready_first = -1;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ready_wait[c] && (ready_first < 0 || ready_edge[c] < ready_edge[ready_first])) begin
        ready_first = c;
      end
    end
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_count <= 0;
      ready_wait <= '0;
      for (int c = 0; c < CONTEXTS; c++) ready_edge[c] <= 0;
    end else begin
      edge_count <= edge_count + 1;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (post_now[c] && !ready_wait[c]) begin
          ready_wait[c] <= 1'b1;
          ready_edge[c] <= edge_count;
        end else if (pop_valid && ready_first == c) begin
          ready_wait[c] <= 1'b0;
        end
      end
    end
  end

  a_post_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid |-> ready_first >= 0 ##1 cpl_ctx == $past(
      ready_first
  ))
  else $error("completion of context %0d posted ahead of an older one", cpl_ctx);
  a_post_every_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_wait != '0 && (!cpl_valid || cpl_ready) |-> pop_valid)
  else $error("a completion waited while the completion port was free");

  // A load starts no earlier than one edge after its slot leaves ZEROIZING
  a_load_after_empty :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      load_valid
  ) |-> slot_state_last[load_bank*3+:3] == BANK_EMPTY ||
      slot_state_last[load_bank*3+:3] == BANK_READY)
  else
    $error("load into bank %0d started from state %0d", load_bank, slot_state_last[load_bank*3+:3]);

  // The unused slot encodings, which retire or zeroize the slot, are never
  // reached in normal operation.
  a_slot_state_named :
  assert property (@(posedge clk) disable iff (!rst_n || fault_inject)
      &slot_state_known)
  else $error("a bank slot in an unused state encoding");

  // Nor is the unused phase of a command entry, which ends the command with
  // its error, nor a running load whose slot left LOADING before the load
  // was stopped, which stops it.
  a_entry_phase_named :
  assert property (@(posedge clk) disable iff (!rst_n || fault_inject) entry_fault == '0)
  else $error("a command entry in its unused phase");
  a_load_slot_loading :
  assert property (@(posedge clk) disable iff (!rst_n || fault_inject)
      load_busy && !load_zeroizing && !load_abort |-> state_of(
      load_bank
  ) == BANK_LOADING)
  else $error("load slot %0d left LOADING while the load runs", load_bank);

  // Key setup takes a waiting zeroization before a waiting load
  a_zero_before_load :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid && load_ready |-> !zero_valid)
  else $error("load taken while a zeroization waited");

  // Every product reads the bank that its job pinned at issue. The
  // exponentiation controller writes the bank into each product descriptor,
  // the lane arbiter hands the descriptor to the sequencer, and the sequencer
  // reads that bank's constants until the product is done. We tie the bank at
  // the grant, at the sequencer's acceptance and in every cycle of the
  // product to the running job's pin, so no product sees part of a new key.
  function automatic [BANK_W-1:0] bank_of(input [PRG_W-1:0] desc);
    return desc[PRG_BANK+:BANK_W];
  endfunction

  for (genvar g = 0; g < CONTEXTS; g++) begin : g_product_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        prod_valid[g] && prod_ready[g] |-> ctx_running[g] && bank_of(
        prod_desc[g*PRG_W+:PRG_W]
    ) == job_bank[g*BANK_W+:BANK_W])
    else
      $error(
          "context %0d product granted on bank %0d, its job pinned bank %0d",
          g,
          bank_of(
              prod_desc[g*PRG_W+:PRG_W]
          ),
          job_bank[g*BANK_W+:BANK_W]
      );
  end

  // Owner of each slot's offer. A new offer starts in the cycle of its
  // product handshake, so its owner is the context with that handshake.
  logic [JOB_SLOTS-1:0] offer_waits_q;
  int offer_ctx_q[JOB_SLOTS];
  int handshake_ctx;
  int offer_owner[JOB_SLOTS];
  always_comb begin
    handshake_ctx = -1;
    for (int c = 0; c < CONTEXTS; c++) if (prod_valid[c] && prod_ready[c]) handshake_ctx = c;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      offer_owner[s] = (job_prg_valid[s] && !offer_waits_q[s]) ? handshake_ctx : offer_ctx_q[s];
    end
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_waits_q <= '0;
      for (int s = 0; s < JOB_SLOTS; s++) offer_ctx_q[s] <= -1;
    end else begin
      offer_waits_q <= job_prg_valid & ~job_prg_ready;
      for (int s = 0; s < JOB_SLOTS; s++) offer_ctx_q[s] <= offer_owner[s];
    end
  end

  // product in each slot, from the sequencer's acceptance to its done
  logic [JOB_SLOTS-1:0] product_busy;
  int product_ctx[JOB_SLOTS];
  logic [BANK_W-1:0] product_bank[JOB_SLOTS];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_busy <= '0;
      for (int s = 0; s < JOB_SLOTS; s++) begin
        product_ctx[s]  <= 0;
        product_bank[s] <= '0;
      end
    end else begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (job_prg_valid[s] && job_prg_ready[s]) begin
          product_busy[s] <= 1'b1;
          product_ctx[s]  <= offer_owner[s];
          product_bank[s] <= bank_of(job_prg_desc[s*PRG_W+:PRG_W]);
        end else if (job_prg_done[s]) begin
          product_busy[s] <= 1'b0;
        end
      end
    end
  end

  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        job_prg_valid[s] && job_prg_ready[s] |-> offer_owner[s] >= 0 && ctx_running[offer_owner[s]]
        && bank_of(
        job_prg_desc[s*PRG_W+:PRG_W]
    ) == job_bank[offer_owner[s]*BANK_W+:BANK_W])
    else
      $error(
          "job slot %0d accepted a product of context %0d on bank %0d, not its pinned bank",
          s,
          offer_owner[s],
          bank_of(
              job_prg_desc[s*PRG_W+:PRG_W]
          )
      );
    assert property (@(posedge clk) disable iff (!rst_n)
        product_busy[s] |-> ctx_running[product_ctx[s]] &&
        job_bank[product_ctx[s]*BANK_W+:BANK_W] == product_bank[s] &&
        slot_pinned[product_bank[s]] && (state_of(
        product_bank[s]
    ) == BANK_ACTIVE || state_of(
        product_bank[s]
    ) == BANK_RETIRED))
    else $error("job slot %0d reads bank %0d, which its job no longer pins", s, product_bank[s]);
  end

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

  // A context with commands outstanding completes one at least every
  // PROGRESS_CYCLES. We size it for a full queue of private operations, so in
  // simulation it only catches a hang, and the tight bound is proved formally.
  localparam int PROGRESS_CYCLES = QUEUE_DEPTH * 1_600_000;
  int progress_wait[CONTEXTS];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) progress_wait[c] <= 0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if ((cpl_valid && cpl_ready && cpl_ctx == c) || order[c].size() == 0) progress_wait[c] <= 0;
        else progress_wait[c] <= progress_wait[c] + 1;
      end
    end
  end

  for (genvar g = 0; g < CONTEXTS; g++) begin : g_progress
    assert property (@(posedge clk) disable iff (!rst_n) progress_wait[g] < PROGRESS_CYCLES)
    else $error("context %0d made no progress in %0d cycles", g, PROGRESS_CYCLES);
  end

  // Cover points: completions by opcode and status
  wire cpl_fire = cpl_valid && cpl_ready;

  c_cpl_key_load :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_op == OP_KEY_LOAD);
  c_cpl_key_commit :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_op == OP_KEY_COMMIT);
  c_cpl_rsa_public :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_op == OP_RSA_PUBLIC);
  c_cpl_rsa_private :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_op == OP_RSA_PRIVATE);
  c_cpl_unknown_op :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && (cpl_op == 4'd0 || cpl_op > OP_RSA_PRIVATE));

  c_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_status == ST_OK);
  c_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_status == ST_ABORTED);
  c_status_no_key :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_status == ST_NO_KEY);
  c_status_key_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_status == ST_KEY_INVALID);
  c_status_input_range :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_status == ST_INPUT_RANGE);
  c_status_verify_fail :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_status == ST_VERIFY_FAIL);
  c_status_bus_error :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_status == ST_BUS_ERROR);
  c_status_bad_command :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_status == ST_BAD_COMMAND);

  // Bank state transitions of any slot
  logic [8:0] moved;
  always_comb begin
    moved = '0;
    for (int b = 0; b < 2 * CONTEXTS; b++) begin
      moved[0] |= slot_state_last[b*3+:3] == BANK_EMPTY && state_of(b) == BANK_LOADING;
      moved[1] |= slot_state_last[b*3+:3] == BANK_READY && state_of(b) == BANK_LOADING;
      moved[2] |= slot_state_last[b*3+:3] == BANK_LOADING && state_of(b) == BANK_READY;
      moved[3] |= slot_state_last[b*3+:3] == BANK_LOADING && state_of(b) == BANK_ZEROIZING;
      moved[4] |= slot_state_last[b*3+:3] == BANK_READY && state_of(b) == BANK_ACTIVE;
      moved[5] |= slot_state_last[b*3+:3] == BANK_ACTIVE && state_of(b) == BANK_RETIRED;
      moved[6] |= slot_state_last[b*3+:3] == BANK_ACTIVE && state_of(b) == BANK_ZEROIZING;
      moved[7] |= slot_state_last[b*3+:3] == BANK_RETIRED && state_of(b) == BANK_ZEROIZING;
      moved[8] |= slot_state_last[b*3+:3] == BANK_ZEROIZING && state_of(b) == BANK_EMPTY;
    end
  end

  c_bank_empty_to_loading :
  cover property (@(posedge clk) disable iff (!rst_n) moved[0]);
  c_bank_ready_to_loading :
  cover property (@(posedge clk) disable iff (!rst_n) moved[1]);
  c_bank_loading_to_ready :
  cover property (@(posedge clk) disable iff (!rst_n) moved[2]);
  c_bank_loading_to_zeroizing :
  cover property (@(posedge clk) disable iff (!rst_n) moved[3]);
  c_bank_ready_to_active :
  cover property (@(posedge clk) disable iff (!rst_n) moved[4]);
  c_bank_active_to_retired :
  cover property (@(posedge clk) disable iff (!rst_n) moved[5]);
  c_bank_active_to_zeroizing :
  cover property (@(posedge clk) disable iff (!rst_n) moved[6]);
  c_bank_retired_to_zeroizing :
  cover property (@(posedge clk) disable iff (!rst_n) moved[7]);
  c_bank_zeroizing_to_empty :
  cover property (@(posedge clk) disable iff (!rst_n) moved[8]);

  // a load starting one edge after its slot became EMPTY
  c_load_right_after_zeroize :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      load_valid
  ) && slot_state_last[load_bank*3+:3] == BANK_EMPTY &&
      slot_state_older[load_bank*3+:3] == BANK_ZEROIZING);

  // Abort in each command state
  c_abort_job_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) |(entry_abort & entry_wait & entry_is_job));
  c_abort_load_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) |(entry_abort & entry_wait & entry_is_load));
  c_abort_commit_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(entry_abort & entry_wait & entry_is_commit));
  c_abort_job_running :
  cover property (@(posedge clk) disable iff (!rst_n) |(job_abort & ~$past(job_abort)));
  c_abort_load_running :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(load_abort));
  c_abort_completion_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) |(entry_abort & entry_done));
  c_abort_idle_context :
  cover property (@(posedge clk) disable iff (!rst_n) abort_valid && !(|(entry_abort & entry_valid)));

  // Successful key load at each size (words of 64 bits)
  c_key_loaded_1024 :
  cover property (@(posedge clk) disable iff (!rst_n)
      load_done && load_busy && load_status == ST_OK && load_words == 7'd16);
  c_key_loaded_1536 :
  cover property (@(posedge clk) disable iff (!rst_n)
      load_done && load_busy && load_status == ST_OK && load_words == 7'd24);
  c_key_loaded_2048 :
  cover property (@(posedge clk) disable iff (!rst_n)
      load_done && load_busy && load_status == ST_OK && load_words == 7'd32);
  c_key_loaded_2560 :
  cover property (@(posedge clk) disable iff (!rst_n)
      load_done && load_busy && load_status == ST_OK && load_words == 7'd40);
  c_key_loaded_3072 :
  cover property (@(posedge clk) disable iff (!rst_n)
      load_done && load_busy && load_status == ST_OK && load_words == 7'd48);
  c_key_loaded_3584 :
  cover property (@(posedge clk) disable iff (!rst_n)
      load_done && load_busy && load_status == ST_OK && load_words == 7'd56);
  c_key_loaded_4096 :
  cover property (@(posedge clk) disable iff (!rst_n)
      load_done && load_busy && load_status == ST_OK && load_words == 7'd64);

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
    .load_ctx(load_ctx),
    .load_bank(load_bank),
    .load_addr(load_addr),
    .load_busy(load_busy),
    .zero_valid(zero_valid),
    .zero_ready(zero_ready),
    .zero_bank(zero_bank),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job_bank(job_bank),
    .job_private(job_private),
    .job_src(job_src),
    .job_words(job_words),
    .job_class(job_class),
    .job_ebits(job_ebits),
    .job_e(job_e),
    .job_done(job_done),
    .ctx_running(ctx_running),
    .slot_state(u_banks.slot_state),
    .slot_pinned(u_banks.slot_pinned),
    .shadow(shadow),
    .prod_valid(prod_valid),
    .prod_desc(prod_desc),
    .prod_ready(prod_ready),
    .prod_done(prod_done),
    .job_prg_valid(job_prg_valid),
    .job_prg_ready(job_prg_ready),
    .job_prg_desc(job_prg_desc),
    .job_prg_done(job_prg_done),
    .job_hold_grant(job_hold_grant),
    .abort_valid(abort_valid),
    .entry_valid(entry_valid),
    .entry_wait(entry_wait),
    .entry_done(entry_done),
    .entry_abort(entry_abort),
    .entry_is_job(entry_is_job),
    .entry_is_load(entry_is_load),
    .entry_is_commit(entry_is_commit),
    .load_abort(load_abort),
    .job_abort(job_abort),
    .load_done(load_done),
    .load_status(load_status),
    .load_words(load_words),
    .abort_ctx(abort_ctx),
    .entry_ctx(entry_ctx),
    .entry_status(entry_status),
    .entry_job_end(entry_job_end),
    .job_status(job_status),
    .load_entry(load_entry),
    .load_zeroizing(load_zeroizing),
    .entry_fault(entry_fault),
    .post_now(post_now),
    .pop_valid(pop_valid)
);
