// Context manager: command order of every context.
// Commands wait in a shared 16-entry queue, and every cycle each entry checks
// its ordering rule against the older entries of its own context. Each context
// then takes its firing job, commit and finished head as one-hot selections
// over the entries, so jobs, commits and the oldest startable key load of
// different contexts can all start in one cycle. The bank slots, the
// completion posting and the lane arbiter are submodules.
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
  output cpl_valid;
  input cpl_ready;
  output [TAG_W-1:0] cpl_tag;
  output [CTX_W-1:0] cpl_ctx;
  output [3:0] cpl_op;
  output [2:0] cpl_status;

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
  output zero_valid;
  input zero_ready;
  output [BANK_W-1:0] zero_bank;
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

  // job slots held empty for key setup's wipe
  input [JOB_SLOTS-1:0] job_hold_request;
  output [JOB_SLOTS-1:0] job_hold_grant;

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
  wire                    pop_valid;
  wire [     INDEX_W-1:0] pop_index;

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
  reg [CONTEXTS-1:0] ctx_running;

  // Key setup state
  reg load_busy;
  reg load_zeroizing;
  reg load_fault;
  reg [INDEX_W-1:0] load_entry;

  // Bank slots
  wire [CONTEXTS-1:0] shadow;
  wire [CONTEXTS-1:0] active_found;
  wire [CONTEXTS-1:0] active_slot;
  wire [CONTEXTS-1:0] shadow_ready;
  wire [CONTEXTS-1:0] shadow_free;
  wire zero_finish;

  // Entry decode
  reg [DEPTH-1:0] entry_is_load;
  reg [DEPTH-1:0] entry_is_commit;
  reg [DEPTH-1:0] entry_is_job;
  reg [DEPTH-1:0] entry_known_job;
  reg [DEPTH-1:0] entry_wait;
  reg [DEPTH-1:0] entry_done;
  reg [DEPTH-1:0] entry_run;
  reg [DEPTH-1:0] entry_fault;
  reg [DEPTH-1:0] entry_effect;
  reg [DEPTH-1:0] entry_head;
  reg [DEPTH-1:0] entry_abort;
  reg [DEPTH-1:0] entry_job_end;

  reg [DEPTH-1:0] job_fire;
  reg [DEPTH-1:0] commit_fire;
  reg [DEPTH-1:0] load_passed;
  reg [DEPTH-1:0] load_eligible;
  reg [DEPTH-1:0] load_fire;

  wire [CTX_W-1:0] entry_context[0:DEPTH-1];
  reg [DEPTH-1:0] older_row;
  reg [DEPTH-1:0] younger_row;
  integer rule_i;
  integer column_i;

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_entry_context
      assign entry_context[g] = entry_ctx[g*CTX_W+:CTX_W];
    end
  endgenerate

  always @(*) begin
    for (rule_i = 0; rule_i < DEPTH; rule_i = rule_i + 1) begin
      entry_is_load[rule_i] = entry_valid[rule_i] && (entry_op[rule_i*4+:4] == OP_KEY_LOAD);
      entry_is_commit[rule_i] = entry_valid[rule_i] && (entry_op[rule_i*4+:4] == OP_KEY_COMMIT);
      entry_is_job[rule_i] = entry_valid[rule_i] && !entry_is_load[rule_i] && !entry_is_commit[rule_i];
      entry_known_job[rule_i] = (entry_op[rule_i*4+:4] == OP_RSA_PUBLIC) ||
          (entry_op[rule_i*4+:4] == OP_RSA_PRIVATE);
      entry_wait[rule_i] = entry_valid[rule_i] && (entry_phase[rule_i*2+:2] == PHASE_WAIT);
      entry_done[rule_i] = entry_valid[rule_i] && (entry_phase[rule_i*2+:2] == PHASE_DONE);
      entry_run[rule_i] = entry_valid[rule_i] && (entry_phase[rule_i*2+:2] == PHASE_RUN);
      entry_fault[rule_i] = entry_valid[rule_i] && !entry_wait[rule_i] && !entry_run[rule_i] &&
          !entry_done[rule_i];
      entry_effect[rule_i] = entry_is_job[rule_i] ? !entry_wait[rule_i] : entry_done[rule_i];
    end

    // ordering rules of each entry against the older ones of its context
    for (rule_i = 0; rule_i < DEPTH; rule_i = rule_i + 1) begin
      older_row = older_same[rule_i*DEPTH+:DEPTH];
      for (column_i = 0; column_i < DEPTH; column_i = column_i + 1) begin
        younger_row[column_i] = older_same[column_i*DEPTH+rule_i];
      end
      entry_head[rule_i] = entry_valid[rule_i] && (older_row == {DEPTH{1'b0}});
      entry_abort[rule_i] = abort_valid && (entry_context[rule_i] == abort_ctx);

      // Only the running job of a context is a job entry in PHASE_RUN, so
      // its context's done ends it.
      entry_job_end[rule_i] = entry_is_job[rule_i] &&
          (entry_phase[rule_i*2+:2] == PHASE_RUN) &&
          job_done[entry_context[rule_i]] && ctx_running[entry_context[rule_i]];

      job_fire[rule_i] = entry_is_job[rule_i] && entry_wait[rule_i] && ready && !entry_abort[rule_i] &&
          !ctx_running[entry_context[rule_i]] &&
          ((older_row & entry_is_job & entry_wait) == {DEPTH{1'b0}}) &&
          ((older_row & entry_is_commit & ~entry_done) == {DEPTH{1'b0}});

      commit_fire[rule_i] = entry_is_commit[rule_i] && entry_wait[rule_i] && ready && !entry_abort[rule_i] &&
          ((older_row & ~entry_effect) == {DEPTH{1'b0}});

      // A faulted load that is not running starts again, already stopped, so
      // that key setup clears its slot. Once a later load or commit of its
      // context has acted, the slot is no longer its own and it just ends.
      load_passed[rule_i] = (younger_row & (entry_is_load | entry_is_commit) & ~entry_wait) !=
          {DEPTH{1'b0}};
      load_eligible[rule_i] = entry_is_load[rule_i] && ready && !entry_abort[rule_i] &&
          (entry_wait[rule_i] || (entry_fault[rule_i] && !load_passed[rule_i])) &&
          !load_busy && shadow_free[entry_context[rule_i]] &&
          ((older_row & (entry_is_load | entry_is_commit) & ~entry_done) == {DEPTH{1'b0}});
    end

    // oldest startable load
    for (rule_i = 0; rule_i < DEPTH; rule_i = rule_i + 1) begin
      load_fire[rule_i] = load_eligible[rule_i] &&
          ((older_any[rule_i*DEPTH+:DEPTH] & load_eligible) == {DEPTH{1'b0}});
    end
  end

  // Selections of each context
  // The ordering rules let at most one job, one commit and one finished head
  // of a context fire in a cycle, and one load in all, so every selection
  // below is one-hot over the entries and its fields are AND-OR multiplexers.
  wire [CONTEXTS-1:0] ctx_issue;
  wire [CONTEXTS-1:0] ctx_start;
  wire [CONTEXTS-1:0] ctx_end;
  wire [CONTEXTS-1:0] ctx_commit;
  wire [CONTEXTS-1:0] ctx_load;
  wire [CONTEXTS-1:0] post_now;
  wire [CONTEXTS-1:0] ctx_orphan;
  wire [CONTEXTS-1:0] ctx_job_fault;
  wire [4*CONTEXTS-1:0] ctx_issue_op;
  wire [ADDR_W*CONTEXTS-1:0] ctx_issue_src;
  wire [ADDR_W*CONTEXTS-1:0] ctx_issue_dst;
  wire [INDEX_W*CONTEXTS-1:0] post_entry;

  generate
    for (g = 0; g < CONTEXTS; g = g + 1) begin : g_select
      localparam [CTX_W-1:0] CTX = g;
      reg [DEPTH-1:0] members;
      reg [DEPTH-1:0] job_pick;
      reg [DEPTH-1:0] post_pick;
      reg [3:0] pick_op;
      reg [ADDR_W-1:0] pick_src;
      reg [ADDR_W-1:0] pick_dst;
      reg [INDEX_W-1:0] pick_post;
      integer pick_i;

      always @(*) begin
        for (pick_i = 0; pick_i < DEPTH; pick_i = pick_i + 1) begin
          members[pick_i] = entry_valid[pick_i] && (entry_context[pick_i] == CTX);
        end
        job_pick  = job_fire & members;
        post_pick = entry_head & entry_done & members;
        pick_op   = 4'd0;
        pick_src  = {ADDR_W{1'b0}};
        pick_dst  = {ADDR_W{1'b0}};
        pick_post = {INDEX_W{1'b0}};
        for (pick_i = 0; pick_i < DEPTH; pick_i = pick_i + 1) begin
          pick_op   = pick_op | ({4{job_pick[pick_i]}} & entry_op[pick_i*4+:4]);
          pick_src  = pick_src | ({ADDR_W{job_pick[pick_i]}} & entry_src[pick_i*ADDR_W+:ADDR_W]);
          pick_dst  = pick_dst | ({ADDR_W{job_pick[pick_i]}} & entry_dst[pick_i*ADDR_W+:ADDR_W]);
          pick_post = pick_post | ({INDEX_W{post_pick[pick_i]}} & pick_i[INDEX_W-1:0]);
        end
      end

      assign ctx_issue[g] = |job_pick;
      assign ctx_start[g] = |(job_pick & entry_known_job) && active_found[g];
      assign ctx_end[g] = job_done[g] && ctx_running[g];
      assign ctx_commit[g] = |(commit_fire & members);
      assign ctx_load[g] = |(load_fire & members);
      assign post_now[g] = |post_pick;

      // a running job whose entry faulted
      assign ctx_orphan[g] = ctx_running[g] && ((members & entry_is_job & entry_run) == {DEPTH{1'b0}});
      assign ctx_job_fault[g] = |(members & entry_is_job & entry_fault);
      assign ctx_issue_op[g*4+:4] = pick_op;
      assign ctx_issue_src[g*ADDR_W+:ADDR_W] = pick_src;
      assign ctx_issue_dst[g*ADDR_W+:ADDR_W] = pick_dst;
      assign post_entry[g*INDEX_W+:INDEX_W] = pick_post;
    end
  endgenerate

  // The starting load
  reg [INDEX_W-1:0] load_pick_entry;
  reg [CTX_W-1:0] load_pick_ctx;
  reg [ADDR_W-1:0] load_pick_addr;
  integer load_i;

  always @(*) begin
    load_pick_entry = {INDEX_W{1'b0}};
    load_pick_ctx   = {CTX_W{1'b0}};
    load_pick_addr  = {ADDR_W{1'b0}};
    for (load_i = 0; load_i < DEPTH; load_i = load_i + 1) begin
      load_pick_entry = load_pick_entry | ({INDEX_W{load_fire[load_i]}} & load_i[INDEX_W-1:0]);
      load_pick_ctx = load_pick_ctx | ({CTX_W{load_fire[load_i]}} & entry_context[load_i]);
      load_pick_addr = load_pick_addr | ({ADDR_W{load_fire[load_i]}} & entry_src[load_i*ADDR_W+:ADDR_W]);
    end
  end

  // A running load whose entry or slot faulted is stopped like an aborted
  // one and completes KEY_INVALID. Its slot leaves LOADING only when the load
  // is stopped or ends, so any other state while it runs is a fault.
  wire [2:0] load_slot_state = bank_state[{load_bank, 2'b00}+:3];
  wire load_running = load_busy && !load_zeroizing;
  wire load_failing = load_running &&
      (load_fault || entry_fault[load_entry] || (!load_abort && load_slot_state != BANK_LOADING));
  wire load_stop = load_abort || load_failing;

  wire load_start = |load_fire;
  wire load_finish = load_done && load_busy && !load_zeroizing;
  wire load_cancel = load_running && !load_done &&
      ((abort_valid && load_ctx == abort_ctx) || load_failing);
  wire load_scrubbed = zero_finish && load_zeroizing && (zero_bank == load_bank);

  // Next state of every entry
  // Events are applied in a fixed order, the last one winning: push, fault,
  // job end, load end, zeroization of an aborted load, abort, issue, commit
  // and load start.
  reg [2*DEPTH-1:0] entry_phase_next;
  reg [3*DEPTH-1:0] entry_status_next;
  integer next_i;

  always @(*) begin
    entry_phase_next  = entry_phase;
    entry_status_next = entry_status;

    for (next_i = 0; next_i < DEPTH; next_i = next_i + 1) begin
      // new entry
      if (push_fire && push_index == next_i[INDEX_W-1:0]) begin
        entry_phase_next[next_i*2+:2] = PHASE_WAIT;
      end

      // An unused phase can only come from a fault. A job ends once a job it
      // may have started has drained, and a load that cannot start again ends.
      if (entry_fault[next_i] && entry_is_job[next_i] && !ctx_orphan[entry_context[next_i]]) begin
        entry_phase_next[next_i*2+:2]  = PHASE_DONE;
        entry_status_next[next_i*3+:3] = ST_BUS_ERROR;
      end
      if (entry_fault[next_i] && entry_is_load[next_i] && load_passed[next_i] &&
          !(load_busy && load_entry == next_i[INDEX_W-1:0])) begin
        entry_phase_next[next_i*2+:2]  = PHASE_DONE;
        entry_status_next[next_i*3+:3] = ST_KEY_INVALID;
      end
      if (entry_fault[next_i] && entry_is_commit[next_i]) begin
        entry_phase_next[next_i*2+:2]  = PHASE_DONE;
        entry_status_next[next_i*3+:3] = ST_KEY_INVALID;
      end

      // job end
      if (entry_job_end[next_i]) begin
        entry_phase_next[next_i*2+:2]  = PHASE_DONE;
        entry_status_next[next_i*3+:3] = job_status[entry_context[next_i]*3+:3];
      end

      // load end, and a good key of an aborted load still to be zeroized
      if (load_finish && load_entry == next_i[INDEX_W-1:0]) begin
        entry_phase_next[next_i*2+:2]  = PHASE_DONE;
        entry_status_next[next_i*3+:3] = load_abort ? ST_ABORTED : load_status;
        if (load_failing) begin
          entry_status_next[next_i*3+:3] = ST_KEY_INVALID;
        end
        if (load_stop && load_status == ST_OK) begin
          entry_phase_next[next_i*2+:2] = PHASE_RUN;
        end
      end
      if (load_scrubbed && load_entry == next_i[INDEX_W-1:0]) begin
        entry_phase_next[next_i*2+:2] = PHASE_DONE;
      end

      // abort of a waiting command
      if (entry_abort[next_i] && entry_wait[next_i]) begin
        entry_phase_next[next_i*2+:2]  = PHASE_DONE;
        entry_status_next[next_i*3+:3] = ST_ABORTED;
      end

      // job issue
      if (job_fire[next_i]) begin
        if (!entry_known_job[next_i]) begin
          entry_phase_next[next_i*2+:2]  = PHASE_DONE;
          entry_status_next[next_i*3+:3] = ST_BAD_COMMAND;
        end else if (!active_found[entry_context[next_i]]) begin
          entry_phase_next[next_i*2+:2]  = PHASE_DONE;
          entry_status_next[next_i*3+:3] = ST_NO_KEY;
        end else begin
          entry_phase_next[next_i*2+:2] = PHASE_RUN;
        end
      end

      // commit
      if (commit_fire[next_i]) begin
        entry_phase_next[next_i*2+:2] = PHASE_DONE;
        if (shadow_ready[entry_context[next_i]]) begin
          entry_status_next[next_i*3+:3] = ST_OK;
        end else begin
          entry_status_next[next_i*3+:3] = ST_KEY_INVALID;
        end
      end

      // load start
      if (load_fire[next_i]) begin
        entry_phase_next[next_i*2+:2] = PHASE_RUN;
      end
    end
  end

  // Next state of every context's job port
  reg [CONTEXTS-1:0] ctx_running_next;
  reg [CONTEXTS-1:0] job_valid_next;
  reg [CONTEXTS-1:0] job_abort_next;
  reg [4*CONTEXTS-1:0] job_op_next;
  reg [BANK_W*CONTEXTS-1:0] job_bank_next;
  integer job_c;

  always @(*) begin
    ctx_running_next = ctx_running;
    job_valid_next   = job_valid;
    job_abort_next   = job_abort;
    job_op_next      = job_op;
    job_bank_next    = job_bank;

    for (job_c = 0; job_c < CONTEXTS; job_c = job_c + 1) begin
      if (job_valid[job_c] && job_ready[job_c]) begin
        job_valid_next[job_c] = 1'b0;
      end
      if (ctx_end[job_c]) begin
        ctx_running_next[job_c] = 1'b0;
        job_abort_next[job_c]   = 1'b0;
      end
      if (abort_valid && abort_ctx == job_c[CTX_W-1:0] && ctx_running[job_c] && !job_done[job_c]) begin
        job_abort_next[job_c] = 1'b1;
      end
      if (ctx_job_fault[job_c] && ctx_orphan[job_c] && !job_done[job_c]) begin
        job_abort_next[job_c] = 1'b1;
      end
      if (ctx_start[job_c]) begin
        ctx_running_next[job_c] = 1'b1;
        job_valid_next[job_c] = 1'b1;
        job_op_next[job_c*4+:4] = ctx_issue_op[job_c*4+:4];
        job_bank_next[job_c*BANK_W+:BANK_W] = {job_c[CTX_W-1:0], active_slot[job_c]};
      end
    end
  end

  // Next state of the load port
  reg load_busy_next;
  reg load_zeroizing_next;
  reg load_fault_next;
  reg load_valid_next;
  reg load_abort_next;

  always @(*) begin
    load_busy_next = load_busy;
    load_zeroizing_next = load_zeroizing;
    load_fault_next = load_fault || load_failing;
    load_valid_next = load_valid;
    load_abort_next = load_abort;
    if (load_valid && load_ready) begin
      load_valid_next = 1'b0;
    end
    if (load_finish) begin
      load_busy_next = load_stop && load_status == ST_OK;
      load_zeroizing_next = load_stop && load_status == ST_OK;
      load_fault_next = 1'b0;
      load_abort_next = 1'b0;
    end
    if (load_scrubbed) begin
      load_busy_next = 1'b0;
      load_zeroizing_next = 1'b0;
    end
    if (load_cancel) begin
      load_abort_next = 1'b1;
    end
    if (load_start) begin
      load_busy_next  = 1'b1;
      load_fault_next = |(load_fire & entry_fault);
      load_valid_next = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_phase    <= {2 * DEPTH{1'b0}};
      entry_status   <= {3 * DEPTH{1'b0}};
      ctx_running    <= {CONTEXTS{1'b0}};
      job_valid      <= {CONTEXTS{1'b0}};
      job_abort      <= {CONTEXTS{1'b0}};
      job_op         <= {4 * CONTEXTS{1'b0}};
      job_bank       <= {BANK_W * CONTEXTS{1'b0}};
      load_busy      <= 1'b0;
      load_zeroizing <= 1'b0;
      load_fault     <= 1'b0;
      load_entry     <= {INDEX_W{1'b0}};
      load_valid     <= 1'b0;
      load_ctx       <= {CTX_W{1'b0}};
      load_bank      <= {BANK_W{1'b0}};
      load_abort     <= 1'b0;
    end else begin
      entry_phase    <= entry_phase_next;
      entry_status   <= entry_status_next;
      ctx_running    <= ctx_running_next;
      job_valid      <= job_valid_next;
      job_abort      <= job_abort_next;
      job_op         <= job_op_next;
      job_bank       <= job_bank_next;
      load_busy      <= load_busy_next;
      load_zeroizing <= load_zeroizing_next;
      load_fault     <= load_fault_next;
      load_valid     <= load_valid_next;
      load_abort     <= load_abort_next;
      if (load_start) begin
        load_entry <= load_pick_entry;
        load_ctx   <= load_pick_ctx;
        load_bank  <= {load_pick_ctx, shadow[load_pick_ctx]};
      end
    end
  end

  // Job and load addresses
  integer addr_c;

  always @(posedge clk) begin
    for (addr_c = 0; addr_c < CONTEXTS; addr_c = addr_c + 1) begin
      if (ctx_issue[addr_c]) begin
        job_src[addr_c*ADDR_W+:ADDR_W] <= ctx_issue_src[addr_c*ADDR_W+:ADDR_W];
        job_dst[addr_c*ADDR_W+:ADDR_W] <= ctx_issue_dst[addr_c*ADDR_W+:ADDR_W];
      end
    end
    if (load_start) begin
      load_addr <= load_pick_addr;
    end
  end

  // Bank slots
  wire [CONTEXTS-1:0] job_slot;

  generate
    for (g = 0; g < CONTEXTS; g = g + 1) begin : g_job_slot
      assign job_slot[g] = job_bank[g*BANK_W];
    end
  endgenerate

  sjp_ctx_banks #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_banks (
      .clk(clk),
      .rst_n(rst_n),
      .bank_issue(ctx_start),
      .bank_release(ctx_end),
      .bank_job_slot(job_slot),
      .bank_commit(ctx_commit),
      .bank_load_start(ctx_load),
      .load_finish(load_finish),
      .load_cancel(load_cancel),
      .load_abort(load_stop),
      .load_running(load_running),
      .load_bank(load_bank),
      .load_status(load_status),
      .load_words(load_words),
      .load_class(load_class),
      .load_ebits(load_ebits),
      .load_e(load_e),
      .load_private(load_private),
      .zero_valid(zero_valid),
      .zero_ready(zero_ready),
      .zero_bank(zero_bank),
      .zero_done(zero_done),
      .zero_finish(zero_finish),
      .shadow(shadow),
      .active_found(active_found),
      .active_slot(active_slot),
      .shadow_ready(shadow_ready),
      .shadow_free(shadow_free),
      .bank_state(bank_state),
      .job_words(job_words),
      .job_class(job_class),
      .job_ebits(job_ebits),
      .job_e(job_e),
      .job_private(job_private)
  );

  // Completion posting
  sjp_ctx_post #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .DEPTH(DEPTH),
      .INDEX_W(INDEX_W)
  ) u_post (
      .clk(clk),
      .rst_n(rst_n),
      .post_now(post_now),
      .post_entry(post_entry),
      .entry_tag(entry_tag),
      .entry_op(entry_op),
      .entry_status(entry_status),
      .pop_valid(pop_valid),
      .pop_index(pop_index),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl_tag(cpl_tag),
      .cpl_ctx(cpl_ctx),
      .cpl_op(cpl_op),
      .cpl_status(cpl_status)
  );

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
      .job_hold_request(job_hold_request),
      .job_hold_grant(job_hold_grant)
  );

endmodule
