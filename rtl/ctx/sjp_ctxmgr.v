// Context manager: command order, bank slots and completions of every context.
// Commands wait in a shared 16-entry queue. Each cycle every entry checks its
// ordering rule against the older entries of its own context, so a job can
// issue to the exponentiation controller, a commit can swap the banks, and the
// oldest startable key load can go to key setup, all in the same cycle for
// different contexts. Finished heads of context order post their completions
// in the order in which they became ready to post. The lane arbiter below
// hands the sequencer's job slots round-robin to the contexts' products.
module sjp_ctxmgr (
    clk,
    rst_n,
    ready,
    cmd_valid,
    cmd_ready,
    cmd_tag,
    cmd_ctx,
    cmd_op,
    cmd_src,
    cmd_dst,
    cpl_valid,
    cpl_ready,
    cpl_tag,
    cpl_ctx,
    cpl_op,
    cpl_status,
    abort_valid,
    abort_ctx,
    bank_state,
    load_valid,
    load_ready,
    load_ctx,
    load_bank,
    load_addr,
    load_done,
    load_status,
    load_words,
    load_class,
    load_ebits,
    load_e,
    load_private,
    load_abort,
    zero_valid,
    zero_ready,
    zero_bank,
    zero_done,
    job_valid,
    job_op,
    job_bank,
    job_private,
    job_src,
    job_dst,
    job_words,
    job_class,
    job_ebits,
    job_e,
    job_ready,
    job_done,
    job_status,
    job_abort,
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

  // key setup finished its table build
  input ready;

  // commands from the host
  input cmd_valid;
  output cmd_ready;
  input [TAG_W-1:0] cmd_tag;
  input [CTX_W-1:0] cmd_ctx;
  input [3:0] cmd_op;
  input [ADDR_W-1:0] cmd_src;
  input [ADDR_W-1:0] cmd_dst;

  // completions to the host
  output reg cpl_valid;
  input cpl_ready;
  output reg [TAG_W-1:0] cpl_tag;
  output reg [CTX_W-1:0] cpl_ctx;
  output reg [3:0] cpl_op;
  output reg [2:0] cpl_status;

  // abort of one context (pulse)
  input abort_valid;
  input [CTX_W-1:0] abort_ctx;

  // per context c, bits [c*8 +: 8]: [2:0] slot 0 state, [6:4] slot 1 state,
  // [7] shadow pointer, [3] zero
  output [8*CONTEXTS-1:0] bank_state;

  // key loads
  output reg load_valid;
  input load_ready;
  output reg [CTX_W-1:0] load_ctx;
  output reg [BANK_W-1:0] load_bank;
  output reg [ADDR_W-1:0] load_addr;
  input load_done;
  input [2:0] load_status;
  input [WORDS_W-1:0] load_words;
  input [CLASS_W-1:0] load_class;
  input [6:0] load_ebits;
  input [63:0] load_e;
  input load_private;
  output reg load_abort;

  // zeroization of retired banks
  output reg zero_valid;
  input zero_ready;
  output reg [BANK_W-1:0] zero_bank;
  input zero_done;

  // jobs, per context c at [c*W +: W]
  output reg [CONTEXTS-1:0] job_valid;
  output reg [4*CONTEXTS-1:0] job_op;
  output reg [BANK_W*CONTEXTS-1:0] job_bank;
  output [CONTEXTS-1:0] job_private;
  output reg [ADDR_W*CONTEXTS-1:0] job_src;
  output reg [ADDR_W*CONTEXTS-1:0] job_dst;
  output [WORDS_W*CONTEXTS-1:0] job_words;
  output [CLASS_W*CONTEXTS-1:0] job_class;
  output [7*CONTEXTS-1:0] job_ebits;
  output [64*CONTEXTS-1:0] job_e;
  input [CONTEXTS-1:0] job_ready;
  input [CONTEXTS-1:0] job_done;
  input [3*CONTEXTS-1:0] job_status;
  output reg [CONTEXTS-1:0] job_abort;

  // products of the contexts
  input [CONTEXTS-1:0] prod_valid;
  input [CONTEXTS*PRG_W-1:0] prod_desc;
  output [CONTEXTS-1:0] prod_ready;
  output [CONTEXTS-1:0] prod_done;
  output [CONTEXTS-1:0] prod_fail;

  // sequencer job slots
  output [JOB_SLOTS-1:0] job_prg_valid;
  output [JOB_SLOTS*PRG_W-1:0] job_prg_desc;
  input [JOB_SLOTS-1:0] job_prg_ready;
  input [JOB_SLOTS-1:0] job_prg_done;
  input [JOB_SLOTS-1:0] job_prg_fail;

  localparam DEPTH = 16;
  localparam INDEX_W = 4;
  localparam [1:0] PHASE_WAIT = 2'd0;
  localparam [1:0] PHASE_RUN = 2'd1;
  localparam [1:0] PHASE_DONE = 2'd2;

  // Command queue
  wire [       DEPTH-1:0] entry_valid;
  wire [ DEPTH*CTX_W-1:0] entry_ctx;
  wire [     DEPTH*4-1:0] entry_op;
  wire [ DEPTH*TAG_W-1:0] entry_tag;
  wire [DEPTH*ADDR_W-1:0] entry_src;
  wire [DEPTH*ADDR_W-1:0] entry_dst;
  wire [ DEPTH*DEPTH-1:0] older_any;
  wire [ DEPTH*DEPTH-1:0] older_same;
  wire [     INDEX_W-1:0] push_index;
  wire                    push_fire;
  reg                     pop_valid;
  reg  [     INDEX_W-1:0] pop_index;

  sjp_ctx_queue #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .DEPTH(DEPTH),
      .INDEX_W(INDEX_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(cmd_valid),
      .push_ready(cmd_ready),
      .push_index(push_index),
      .push_ctx(cmd_ctx),
      .push_op(cmd_op),
      .push_tag(cmd_tag),
      .push_src(cmd_src),
      .push_dst(cmd_dst),
      .pop_valid(pop_valid),
      .pop_index(pop_index),
      .entry_valid(entry_valid),
      .entry_ctx(entry_ctx),
      .entry_op(entry_op),
      .entry_tag(entry_tag),
      .entry_src(entry_src),
      .entry_dst(entry_dst),
      .older_any(older_any),
      .older_same(older_same)
  );

  assign push_fire = cmd_valid && cmd_ready;

  // Entry progress
  reg [2*DEPTH-1:0] entry_phase;
  reg [3*DEPTH-1:0] entry_status;

  // Context state
  reg [3*BANKS-1:0] slot_state;
  reg [CONTEXTS-1:0] shadow;
  reg [BANKS-1:0] slot_pinned;
  reg [BANKS-1:0] zero_request;
  reg [CONTEXTS-1:0] ctx_running;
  reg [CONTEXTS*INDEX_W-1:0] ctx_job_entry;
  reg [CONTEXTS-1:0] ctx_job_slot;

  // Key material of each bank
  reg [WORDS_W*BANKS-1:0] bank_words;
  reg [CLASS_W*BANKS-1:0] bank_class;
  reg [7*BANKS-1:0] bank_ebits;
  reg [64*BANKS-1:0] bank_e;
  reg [BANKS-1:0] bank_private;

  // Key setup state
  reg load_busy;
  reg load_zeroizing;
  reg [INDEX_W-1:0] load_entry;
  reg zero_busy;

  // Completion order across contexts
  reg [CONTEXTS-1:0] post_wait;
  // [c*CONTEXTS + d]: context c became ready to post before context d
  reg [CONTEXTS*CONTEXTS-1:0] post_age;

  // Entry decode
  reg [DEPTH-1:0] entry_is_load;
  reg [DEPTH-1:0] entry_is_commit;
  reg [DEPTH-1:0] entry_is_job;
  reg [DEPTH-1:0] entry_wait;
  reg [DEPTH-1:0] entry_done;
  reg [DEPTH-1:0] entry_effect;
  reg [DEPTH-1:0] entry_head;
  reg [DEPTH-1:0] entry_abort;

  reg [DEPTH-1:0] job_fire;
  reg [DEPTH-1:0] commit_fire;
  reg [DEPTH-1:0] load_eligible;
  reg [DEPTH-1:0] load_fire;

  reg [CONTEXTS-1:0] active_found;
  reg [CONTEXTS-1:0] active_slot;
  reg [CONTEXTS-1:0] shadow_free;
  reg [CONTEXTS-1:0] post_now;
  reg [CONTEXTS*INDEX_W-1:0] post_entry;

  wire [CTX_W-1:0] entry_context[0:DEPTH-1];
  reg [BANK_W-1:0] active_bank[0:CONTEXTS-1];
  reg [BANK_W-1:0] shadow_bank[0:CONTEXTS-1];
  reg [BANK_W-1:0] other_bank[0:CONTEXTS-1];
  reg [BANK_W-1:0] running_bank[0:CONTEXTS-1];
  reg [CONTEXTS-1:0] retire_pinned;
  reg [DEPTH-1:0] older_row;
  reg [2:0] shadow_state;
  integer rule_i;
  integer rule_c;
  integer first_c;
  integer first_d;
  integer next_i;
  integer next_c;
  integer addr_i;

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_entry_context
      assign entry_context[g] = entry_ctx[g*CTX_W+:CTX_W];
    end
  endgenerate

  always @(*) begin
    for (rule_c = 0; rule_c < CONTEXTS; rule_c = rule_c + 1) begin
      active_found[rule_c] = (slot_state[(2*rule_c)*3+:3] == BANK_ACTIVE) ||
          (slot_state[(2*rule_c+1)*3+:3] == BANK_ACTIVE);
      active_slot[rule_c] = (slot_state[(2*rule_c+1)*3+:3] == BANK_ACTIVE);
      active_bank[rule_c] = {rule_c[CTX_W-1:0], active_slot[rule_c]};
      shadow_bank[rule_c] = {rule_c[CTX_W-1:0], shadow[rule_c]};
      other_bank[rule_c] = {rule_c[CTX_W-1:0], !shadow[rule_c]};
      running_bank[rule_c] = {rule_c[CTX_W-1:0], ctx_job_slot[rule_c]};
      shadow_state = slot_state[shadow_bank[rule_c]*3+:3];
      shadow_free[rule_c] = (shadow_state == BANK_EMPTY) || (shadow_state == BANK_READY);
      // a job ending in the commit's own cycle no longer holds the old bank
      retire_pinned[rule_c] = slot_pinned[other_bank[rule_c]] &&
          !(job_done[rule_c] && ctx_running[rule_c] && ctx_job_slot[rule_c] == !shadow[rule_c]);
    end

    for (rule_i = 0; rule_i < DEPTH; rule_i = rule_i + 1) begin
      entry_is_load[rule_i] = entry_valid[rule_i] && (entry_op[rule_i*4+:4] == OP_KEY_LOAD);
      entry_is_commit[rule_i] = entry_valid[rule_i] && (entry_op[rule_i*4+:4] == OP_KEY_COMMIT);
      entry_is_job[rule_i] = entry_valid[rule_i] && !entry_is_load[rule_i] && !entry_is_commit[rule_i];
      entry_wait[rule_i] = entry_valid[rule_i] && (entry_phase[rule_i*2+:2] == PHASE_WAIT);
      entry_done[rule_i] = entry_valid[rule_i] && (entry_phase[rule_i*2+:2] == PHASE_DONE);
      entry_effect[rule_i] = entry_is_job[rule_i] ? !entry_wait[rule_i] : entry_done[rule_i];
    end

    // ordering rules of each entry against the older ones of its context
    for (rule_i = 0; rule_i < DEPTH; rule_i = rule_i + 1) begin
      older_row = older_same[rule_i*DEPTH+:DEPTH];
      entry_head[rule_i] = entry_valid[rule_i] && (older_row == {DEPTH{1'b0}});
      entry_abort[rule_i] = abort_valid && (entry_context[rule_i] == abort_ctx);

      job_fire[rule_i] = entry_is_job[rule_i] && entry_wait[rule_i] && ready && !entry_abort[rule_i] &&
          !ctx_running[entry_context[rule_i]] &&
          ((older_row & entry_is_job & entry_wait) == {DEPTH{1'b0}}) &&
          ((older_row & entry_is_commit & ~entry_done) == {DEPTH{1'b0}});

      commit_fire[rule_i] = entry_is_commit[rule_i] && entry_wait[rule_i] && ready && !entry_abort[rule_i] &&
          ((older_row & ~entry_effect) == {DEPTH{1'b0}});

      load_eligible[rule_i] = entry_is_load[rule_i] && entry_wait[rule_i] && ready && !entry_abort[rule_i] &&
          !load_busy && shadow_free[entry_context[rule_i]] &&
          ((older_row & (entry_is_load | entry_is_commit) & ~entry_done) == {DEPTH{1'b0}});
    end

    // oldest startable load
    for (rule_i = 0; rule_i < DEPTH; rule_i = rule_i + 1) begin
      load_fire[rule_i] = load_eligible[rule_i] &&
          ((older_any[rule_i*DEPTH+:DEPTH] & load_eligible) == {DEPTH{1'b0}});
    end

    // finished heads
    post_now   = {CONTEXTS{1'b0}};
    post_entry = {CONTEXTS * INDEX_W{1'b0}};
    for (rule_i = 0; rule_i < DEPTH; rule_i = rule_i + 1) begin
      if (entry_head[rule_i] && entry_done[rule_i]) begin
        post_now[entry_ctx[rule_i*CTX_W+:CTX_W]] = 1'b1;
        post_entry[entry_ctx[rule_i*CTX_W+:CTX_W]*INDEX_W+:INDEX_W] = rule_i[INDEX_W-1:0];
      end
    end
  end

  // Posting choice: the context that has waited longest
  reg [CONTEXTS-1:0] post_first;
  reg post_found;
  reg [CTX_W-1:0] post_ctx;
  reg post_fire;
  reg [CONTEXTS-1:0] post_new;

  always @(*) begin
    for (first_c = 0; first_c < CONTEXTS; first_c = first_c + 1) begin
      post_first[first_c] = post_wait[first_c];
      for (first_d = 0; first_d < CONTEXTS; first_d = first_d + 1) begin
        if (first_d != first_c && post_wait[first_d] && post_age[first_d*CONTEXTS+first_c]) begin
          post_first[first_c] = 1'b0;
        end
      end
    end
    post_found = 1'b0;
    post_ctx   = {CTX_W{1'b0}};
    for (first_c = CONTEXTS - 1; first_c >= 0; first_c = first_c - 1) begin
      if (post_first[first_c]) begin
        post_found = 1'b1;
        post_ctx   = first_c[CTX_W-1:0];
      end
    end
    post_fire = post_found && (!cpl_valid || cpl_ready);
    post_new  = post_now & ~post_wait;
    pop_valid = post_fire;
    pop_index = post_entry[post_ctx*INDEX_W+:INDEX_W];
  end

  // Commands and banks
  reg zero_found;
  reg [BANK_W-1:0] zero_pick;
  integer zero_b;

  always @(*) begin
    zero_found = 1'b0;
    zero_pick  = {BANK_W{1'b0}};
    for (zero_b = BANKS - 1; zero_b >= 0; zero_b = zero_b - 1) begin
      if (zero_request[zero_b]) begin
        zero_found = 1'b1;
        zero_pick  = zero_b[BANK_W-1:0];
      end
    end
  end

  reg [         2*DEPTH-1:0] entry_phase_next;
  reg [         3*DEPTH-1:0] entry_status_next;
  reg [         3*BANKS-1:0] slot_state_next;
  reg [        CONTEXTS-1:0] shadow_next;
  reg [           BANKS-1:0] slot_pinned_next;
  reg [           BANKS-1:0] zero_request_next;
  reg [        CONTEXTS-1:0] ctx_running_next;
  reg [CONTEXTS*INDEX_W-1:0] ctx_job_entry_next;
  reg [        CONTEXTS-1:0] ctx_job_slot_next;
  reg [        CONTEXTS-1:0] job_valid_next;
  reg [        CONTEXTS-1:0] job_abort_next;
  reg [      4*CONTEXTS-1:0] job_op_next;
  reg [ BANK_W*CONTEXTS-1:0] job_bank_next;
  reg                        load_busy_next;
  reg                        load_zeroizing_next;
  reg [         INDEX_W-1:0] load_entry_next;
  reg                        load_valid_next;
  reg [           CTX_W-1:0] load_ctx_next;
  reg [          BANK_W-1:0] load_bank_next;
  reg                        load_abort_next;
  reg                        zero_busy_next;
  reg                        zero_valid_next;
  reg [          BANK_W-1:0] zero_bank_next;
  reg [   WORDS_W*BANKS-1:0] bank_words_next;
  reg [   CLASS_W*BANKS-1:0] bank_class_next;
  reg [         7*BANKS-1:0] bank_ebits_next;
  reg [        64*BANKS-1:0] bank_e_next;
  reg [           BANKS-1:0] bank_private_next;

  // Next state of commands and banks
  always @(*) begin
    entry_phase_next = entry_phase;
    entry_status_next = entry_status;
    slot_state_next = slot_state;
    shadow_next = shadow;
    slot_pinned_next = slot_pinned;
    zero_request_next = zero_request;
    ctx_running_next = ctx_running;
    ctx_job_entry_next = ctx_job_entry;
    ctx_job_slot_next = ctx_job_slot;
    job_valid_next = job_valid;
    job_abort_next = job_abort;
    job_op_next = job_op;
    job_bank_next = job_bank;
    load_busy_next = load_busy;
    load_zeroizing_next = load_zeroizing;
    load_entry_next = load_entry;
    load_valid_next = load_valid;
    load_ctx_next = load_ctx;
    load_bank_next = load_bank;
    load_abort_next = load_abort;
    zero_busy_next = zero_busy;
    zero_valid_next = zero_valid;
    zero_bank_next = zero_bank;
    bank_words_next = bank_words;
    bank_class_next = bank_class;
    bank_ebits_next = bank_ebits;
    bank_e_next = bank_e;
    bank_private_next = bank_private;

    // new entries
    if (push_fire) begin
      entry_phase_next[push_index*2+:2] = PHASE_WAIT;
    end

    // job handshakes and completions
    for (next_c = 0; next_c < CONTEXTS; next_c = next_c + 1) begin
      if (job_valid[next_c] && job_ready[next_c]) begin
        job_valid_next[next_c] = 1'b0;
      end
      if (job_done[next_c] && ctx_running[next_c]) begin
        entry_phase_next[ctx_job_entry[next_c*INDEX_W+:INDEX_W]*2+:2] = PHASE_DONE;
        entry_status_next[ctx_job_entry[next_c*INDEX_W+:INDEX_W]*3+:3] = job_status[next_c*3+:3];
        ctx_running_next[next_c] = 1'b0;
        job_abort_next[next_c] = 1'b0;
        slot_pinned_next[running_bank[next_c]] = 1'b0;
        if (slot_state[running_bank[next_c]*3+:3] == BANK_RETIRED) begin
          slot_state_next[running_bank[next_c]*3+:3] = BANK_ZEROIZING;
          zero_request_next[running_bank[next_c]] = 1'b1;
        end
      end
    end

    // key setup handshakes and completions
    if (load_valid && load_ready) begin
      load_valid_next = 1'b0;
    end
    if (load_done && load_busy && !load_zeroizing) begin
      load_busy_next = 1'b0;
      load_abort_next = 1'b0;
      entry_phase_next[load_entry*2+:2] = PHASE_DONE;
      entry_status_next[load_entry*3+:3] = load_status;
      if (load_abort) begin
        // An abort that reached us before the done wins. Key setup may have
        // finished the load before it saw the abort, so a good key is
        // zeroized here instead, and the load runs on until that is done.
        entry_status_next[load_entry*3+:3] = ST_ABORTED;
        if (load_status == ST_OK) begin
          load_busy_next = 1'b1;
          load_zeroizing_next = 1'b1;
          entry_phase_next[load_entry*2+:2] = PHASE_RUN;
          zero_request_next[load_bank] = 1'b1;
        end else begin
          slot_state_next[load_bank*3+:3] = BANK_EMPTY;
        end
      end else if (load_status == ST_OK) begin
        slot_state_next[load_bank*3+:3] = BANK_READY;
        bank_words_next[load_bank*WORDS_W+:WORDS_W] = load_words;
        bank_class_next[load_bank*CLASS_W+:CLASS_W] = load_class;
        bank_ebits_next[load_bank*7+:7] = load_ebits;
        bank_e_next[load_bank*64+:64] = load_e;
        bank_private_next[load_bank] = load_private;
      end else begin
        slot_state_next[load_bank*3+:3] = BANK_EMPTY;
      end
    end
    if (zero_valid && zero_ready) begin
      zero_valid_next = 1'b0;
    end
    if (zero_done && zero_busy) begin
      zero_busy_next = 1'b0;
      slot_state_next[zero_bank*3+:3] = BANK_EMPTY;
      if (load_zeroizing && zero_bank == load_bank) begin
        load_busy_next = 1'b0;
        load_zeroizing_next = 1'b0;
        entry_phase_next[load_entry*2+:2] = PHASE_DONE;
      end
    end
    if (!zero_busy && zero_found) begin
      zero_busy_next = 1'b1;
      zero_valid_next = 1'b1;
      zero_bank_next = zero_pick;
      zero_request_next[zero_pick] = 1'b0;
    end

    // abort
    if (abort_valid) begin
      if (ctx_running[abort_ctx] && !job_done[abort_ctx]) begin
        job_abort_next[abort_ctx] = 1'b1;
      end
      if (load_busy && !load_done && !load_zeroizing && load_ctx == abort_ctx) begin
        load_abort_next = 1'b1;
        slot_state_next[load_bank*3+:3] = BANK_ZEROIZING;
      end
    end

    for (next_i = 0; next_i < DEPTH; next_i = next_i + 1) begin
      if (entry_abort[next_i] && entry_wait[next_i]) begin
        entry_phase_next[next_i*2+:2]  = PHASE_DONE;
        entry_status_next[next_i*3+:3] = ST_ABORTED;
      end

      // job issue
      if (job_fire[next_i]) begin
        if (entry_op[next_i*4+:4] != OP_RSA_PUBLIC &&
            entry_op[next_i*4+:4] != OP_RSA_PRIVATE) begin
          entry_phase_next[next_i*2+:2]  = PHASE_DONE;
          entry_status_next[next_i*3+:3] = ST_BAD_COMMAND;
        end else if (!active_found[entry_context[next_i]]) begin
          entry_phase_next[next_i*2+:2]  = PHASE_DONE;
          entry_status_next[next_i*3+:3] = ST_NO_KEY;
        end else begin
          entry_phase_next[next_i*2+:2] = PHASE_RUN;
          slot_pinned_next[active_bank[entry_context[next_i]]] = 1'b1;
          ctx_running_next[entry_context[next_i]] = 1'b1;
          ctx_job_entry_next[entry_context[next_i]*INDEX_W+:INDEX_W] = next_i[INDEX_W-1:0];
          ctx_job_slot_next[entry_context[next_i]] = active_slot[entry_context[next_i]];
          job_valid_next[entry_context[next_i]] = 1'b1;
          job_op_next[entry_context[next_i]*4+:4] = entry_op[next_i*4+:4];
          job_bank_next[entry_context[next_i]*BANK_W+:BANK_W] = active_bank[entry_context[next_i]];
        end
      end

      // commit
      if (commit_fire[next_i]) begin
        entry_phase_next[next_i*2+:2] = PHASE_DONE;
        if (slot_state[shadow_bank[entry_context[next_i]]*3+:3] == BANK_READY) begin
          entry_status_next[next_i*3+:3] = ST_OK;
          slot_state_next[shadow_bank[entry_context[next_i]]*3+:3] = BANK_ACTIVE;
          shadow_next[entry_context[next_i]] = !shadow[entry_context[next_i]];
          if (slot_state[other_bank[entry_context[next_i]]*3+:3] == BANK_ACTIVE) begin
            if (retire_pinned[entry_context[next_i]]) begin
              slot_state_next[other_bank[entry_context[next_i]]*3+:3] = BANK_RETIRED;
            end else begin
              slot_state_next[other_bank[entry_context[next_i]]*3+:3] = BANK_ZEROIZING;
              zero_request_next[other_bank[entry_context[next_i]]] = 1'b1;
            end
          end
        end else begin
          entry_status_next[next_i*3+:3] = ST_KEY_INVALID;
        end
      end

      // load start
      if (load_fire[next_i]) begin
        entry_phase_next[next_i*2+:2] = PHASE_RUN;
        slot_state_next[shadow_bank[entry_context[next_i]]*3+:3] = BANK_LOADING;
        load_busy_next = 1'b1;
        load_entry_next = next_i[INDEX_W-1:0];
        load_valid_next = 1'b1;
        load_ctx_next = entry_context[next_i];
        load_bank_next = shadow_bank[entry_context[next_i]];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_phase    <= {2 * DEPTH{1'b0}};
      entry_status   <= {3 * DEPTH{1'b0}};
      slot_state     <= {3 * BANKS{1'b0}};
      shadow         <= {CONTEXTS{1'b1}};
      slot_pinned    <= {BANKS{1'b0}};
      zero_request   <= {BANKS{1'b0}};
      ctx_running    <= {CONTEXTS{1'b0}};
      ctx_job_entry  <= {CONTEXTS * INDEX_W{1'b0}};
      ctx_job_slot   <= {CONTEXTS{1'b0}};
      job_valid      <= {CONTEXTS{1'b0}};
      job_abort      <= {CONTEXTS{1'b0}};
      job_op         <= {4 * CONTEXTS{1'b0}};
      job_bank       <= {BANK_W * CONTEXTS{1'b0}};
      load_busy      <= 1'b0;
      load_zeroizing <= 1'b0;
      load_entry     <= {INDEX_W{1'b0}};
      load_valid     <= 1'b0;
      load_ctx       <= {CTX_W{1'b0}};
      load_bank      <= {BANK_W{1'b0}};
      load_abort     <= 1'b0;
      zero_busy      <= 1'b0;
      zero_valid     <= 1'b0;
      zero_bank      <= {BANK_W{1'b0}};
      bank_words     <= {WORDS_W * BANKS{1'b0}};
      bank_class     <= {CLASS_W * BANKS{1'b0}};
      bank_ebits     <= {7 * BANKS{1'b0}};
      bank_e         <= {64 * BANKS{1'b0}};
      bank_private   <= {BANKS{1'b0}};
    end else begin
      entry_phase <= entry_phase_next;
      entry_status <= entry_status_next;
      slot_state <= slot_state_next;
      shadow <= shadow_next;
      slot_pinned <= slot_pinned_next;
      zero_request <= zero_request_next;
      ctx_running <= ctx_running_next;
      ctx_job_entry <= ctx_job_entry_next;
      ctx_job_slot <= ctx_job_slot_next;
      job_valid <= job_valid_next;
      job_abort <= job_abort_next;
      job_op <= job_op_next;
      job_bank <= job_bank_next;
      load_busy <= load_busy_next;
      load_zeroizing <= load_zeroizing_next;
      load_entry <= load_entry_next;
      load_valid <= load_valid_next;
      load_ctx <= load_ctx_next;
      load_bank <= load_bank_next;
      load_abort <= load_abort_next;
      zero_busy <= zero_busy_next;
      zero_valid <= zero_valid_next;
      zero_bank <= zero_bank_next;
      bank_words <= bank_words_next;
      bank_class <= bank_class_next;
      bank_ebits <= bank_ebits_next;
      bank_e <= bank_e_next;
      bank_private <= bank_private_next;
    end
  end

  // Job and load addresses
  always @(posedge clk) begin
    for (addr_i = 0; addr_i < DEPTH; addr_i = addr_i + 1) begin
      if (job_fire[addr_i]) begin
        job_src[entry_context[addr_i]*ADDR_W+:ADDR_W] <= entry_src[addr_i*ADDR_W+:ADDR_W];
        job_dst[entry_context[addr_i]*ADDR_W+:ADDR_W] <= entry_dst[addr_i*ADDR_W+:ADDR_W];
      end
      if (load_fire[addr_i]) begin
        load_addr <= entry_src[addr_i*ADDR_W+:ADDR_W];
      end
    end
  end

  // Key material of the pinned bank, stable while the job runs. The bank
  // always belongs to the job's own context, so only its slot bit selects.
  generate
    for (g = 0; g < CONTEXTS; g = g + 1) begin : g_job_key
      wire pinned_slot = job_bank[g*BANK_W];
      wire [WORDS_W-1:0] words_slot0 = bank_words[(2*g)*WORDS_W+:WORDS_W];
      wire [WORDS_W-1:0] words_slot1 = bank_words[(2*g+1)*WORDS_W+:WORDS_W];
      wire [CLASS_W-1:0] class_slot0 = bank_class[(2*g)*CLASS_W+:CLASS_W];
      wire [CLASS_W-1:0] class_slot1 = bank_class[(2*g+1)*CLASS_W+:CLASS_W];
      assign job_words[g*WORDS_W+:WORDS_W] = pinned_slot ? words_slot1 : words_slot0;
      assign job_class[g*CLASS_W+:CLASS_W] = pinned_slot ? class_slot1 : class_slot0;
      assign job_ebits[g*7+:7] = pinned_slot ? bank_ebits[(2*g+1)*7+:7] : bank_ebits[(2*g)*7+:7];
      assign job_e[g*64+:64] = pinned_slot ? bank_e[(2*g+1)*64+:64] : bank_e[(2*g)*64+:64];
      assign job_private[g] = pinned_slot ? bank_private[2*g+1] : bank_private[2*g];
      assign bank_state[g*8+:8] = {
        shadow[g], slot_state[(2*g+1)*3+:3], 1'b0, slot_state[(2*g)*3+:3]
      };
    end
  endgenerate

  // Completion posting
  reg [CONTEXTS-1:0] post_wait_next;
  reg [CONTEXTS*CONTEXTS-1:0] post_age_next;
  integer age_c;
  integer age_d;

  always @(*) begin
    post_wait_next = post_wait;
    post_age_next  = post_age;
    for (age_c = 0; age_c < CONTEXTS; age_c = age_c + 1) begin
      if (post_new[age_c]) begin
        post_wait_next[age_c] = 1'b1;
      end else if (post_fire && post_ctx == age_c[CTX_W-1:0]) begin
        post_wait_next[age_c] = 1'b0;
      end
      for (age_d = 0; age_d < CONTEXTS; age_d = age_d + 1) begin
        if (age_d != age_c) begin
          if (post_new[age_c] && post_new[age_d]) begin
            post_age_next[age_c*CONTEXTS+age_d] = (age_c < age_d);
          end else if (post_new[age_c]) begin
            post_age_next[age_c*CONTEXTS+age_d] = 1'b0;
          end else if (post_new[age_d]) begin
            post_age_next[age_c*CONTEXTS+age_d] = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid  <= 1'b0;
      cpl_tag    <= {TAG_W{1'b0}};
      cpl_ctx    <= {CTX_W{1'b0}};
      cpl_op     <= 4'd0;
      cpl_status <= 3'd0;
      post_wait  <= {CONTEXTS{1'b0}};
      post_age   <= {CONTEXTS * CONTEXTS{1'b0}};
    end else begin
      if (cpl_valid && cpl_ready) begin
        cpl_valid <= 1'b0;
      end
      if (post_fire) begin
        cpl_valid  <= 1'b1;
        cpl_tag    <= entry_tag[pop_index*TAG_W+:TAG_W];
        cpl_ctx    <= post_ctx;
        cpl_op     <= entry_op[pop_index*4+:4];
        cpl_status <= entry_status[pop_index*3+:3];
      end
      post_wait <= post_wait_next;
      post_age  <= post_age_next;
    end
  end

  // Lane arbiter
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
      .prod_fail(prod_fail),
      .job_prg_valid(job_prg_valid),
      .job_prg_desc(job_prg_desc),
      .job_prg_ready(job_prg_ready),
      .job_prg_done(job_prg_done),
      .job_prg_fail(job_prg_fail),
      // no slot is held yet
      .job_hold_request({JOB_SLOTS{1'b0}}),
      /* verilator lint_off PINCONNECTEMPTY */
      .job_hold_grant()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
