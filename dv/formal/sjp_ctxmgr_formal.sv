// Formal harness of the context manager with stand-ins for its neighbours.
// The stand-ins obey the handshakes of key setup, the exponentiation
// controller and the sequencer, and under FORMAL_PROGRESS they also answer
// within RESPONSE cycles. Each property group is selected by a define, so one
// SymbiYosys task proves one group. Every check looks at the ports only, so
// the harness follows the interface specification and not the RTL.
module sjp_ctxmgr_formal (
    clk,
    ready,
    cmd_valid,
    cmd_ctx,
    cmd_op,
    cmd_src,
    cmd_dst,
    cpl_ready,
    abort_valid,
    abort_ctx,
    load_ready,
    load_done,
    load_status,
    load_words,
    load_class,
    load_ebits,
    load_e,
    load_private,
    zero_ready,
    zero_done,
    job_ready,
    job_done,
    job_status,
    prod_valid,
    prod_desc,
    job_prg_ready,
    job_prg_done,
    job_prg_fail,
    watch_pick
);
  parameter LANES = 8;
  parameter CONTEXTS = 2;
  parameter MAX_BITS = 2048;

  `include "sjp_params.vh"
  `include "sjp_defs.vh"

  localparam QUEUE_DEPTH = 16;
  localparam COUNT_W = TAG_W - CTX_W;

  // Stand-ins answer within RESPONSE cycles, at most OUTSTANDING commands are
  // in flight, and a watched command must complete within PROGRESS_BOUND
  // cycles of its push.
  //
  // The bound is derived for 2 contexts, where the slowest command is a
  // KEY_LOAD. Only a shadow slot can be RETIRED or ZEROIZING, so a context
  // has one zeroization at a time and needs a load or a commit before the
  // next. At most four zeroizations stand ahead of the load's completion:
  // one of each context before the load can start, one after the other
  // context's load, and its own if it is aborted after key setup has
  // finished it. A job that still holds the slot ends sooner than a
  // zeroization. Once the load can start it is the oldest that can, so at
  // most one other load runs ahead of it, and with OUTSTANDING = 2 at most
  // one other completion is posted before its own. A load or a zeroization
  // holds key setup for 2 * RESPONSE + 3 = 7 cycles, and a completion takes
  // RESPONSE + 2 = 4 cycles plus RESPONSE + 1 = 3 for the one ahead. With the
  // cycle of the push that is 1 + 4 * 7 + 2 * 7 + 4 + 3 = 50.
  localparam RESPONSE = 2;
  localparam OUTSTANDING = 2;
  localparam PROGRESS_BOUND = 50;
  localparam AGE_W = 8;

  input clk;
  input ready;
  input cmd_valid;
  input [CTX_W-1:0] cmd_ctx;
  input [3:0] cmd_op;
  input [ADDR_W-1:0] cmd_src;
  input [ADDR_W-1:0] cmd_dst;
  input cpl_ready;
  input abort_valid;
  input [CTX_W-1:0] abort_ctx;
  input load_ready;
  input load_done;
  input [2:0] load_status;
  input [WORDS_W-1:0] load_words;
  input [CLASS_W-1:0] load_class;
  input [6:0] load_ebits;
  input [63:0] load_e;
  input load_private;
  input zero_ready;
  input zero_done;
  input [CONTEXTS-1:0] job_ready;
  input [CONTEXTS-1:0] job_done;
  input [3*CONTEXTS-1:0] job_status;
  input [CONTEXTS-1:0] prod_valid;
  input [CONTEXTS*PRG_W-1:0] prod_desc;
  input [JOB_SLOTS-1:0] job_prg_ready;
  input [JOB_SLOTS-1:0] job_prg_done;
  input [JOB_SLOTS-1:0] job_prg_fail;
  input watch_pick;

  // Reset in the first cycle only. The solver starts from the declared
  // values, and the harness flops rst_n itself to drive the async reset.
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off SYNCASYNCNET */
  reg rst_n = 1'b0;
  reg past_valid = 1'b0;
  always @(posedge clk) begin
    rst_n <= 1'b1;
    past_valid <= rst_n;
  end
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on PROCASSINIT */

  // Tags count the pushes of each context
  reg  [COUNT_W*CONTEXTS-1:0] push_count;
  reg  [COUNT_W*CONTEXTS-1:0] pop_count;
  wire [           TAG_W-1:0] cmd_tag = {push_count[cmd_ctx*COUNT_W+:COUNT_W], cmd_ctx};

  wire                        cmd_ready;
  wire                        cpl_valid;
  wire [           TAG_W-1:0] cpl_tag;
  wire [           CTX_W-1:0] cpl_ctx;
  wire [                 3:0] cpl_op;
  wire [                 2:0] cpl_status;
  wire [      8*CONTEXTS-1:0] bank_state;
  wire                        load_valid;
  wire [           CTX_W-1:0] load_ctx;
  wire [          BANK_W-1:0] load_bank;
  // outputs the harness does not check
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          ADDR_W-1:0] load_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  // outputs the harness does not check
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        load_abort;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        zero_valid;
  wire [          BANK_W-1:0] zero_bank;
  wire [        CONTEXTS-1:0] job_valid;
  // outputs the harness does not check
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      4*CONTEXTS-1:0] job_op;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ BANK_W*CONTEXTS-1:0] job_bank;
  wire [        CONTEXTS-1:0] job_private;
  // outputs the harness does not check
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ ADDR_W*CONTEXTS-1:0] job_src;
  /* verilator lint_on UNUSEDSIGNAL */
  // outputs the harness does not check
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ ADDR_W*CONTEXTS-1:0] job_dst;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORDS_W*CONTEXTS-1:0] job_words;
  wire [CLASS_W*CONTEXTS-1:0] job_class;
  wire [      7*CONTEXTS-1:0] job_ebits;
  wire [     64*CONTEXTS-1:0] job_e;
  // outputs the harness does not check
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        CONTEXTS-1:0] job_abort;
  wire [        CONTEXTS-1:0] prod_fail;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        CONTEXTS-1:0] prod_ready;
  wire [        CONTEXTS-1:0] prod_done;
  wire [       JOB_SLOTS-1:0] job_prg_valid;
  wire [ JOB_SLOTS*PRG_W-1:0] job_prg_desc;

  sjp_ctxmgr #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_tag(cmd_tag),
      .cmd_ctx(cmd_ctx),
      .cmd_op(cmd_op),
      .cmd_src(cmd_src),
      .cmd_dst(cmd_dst),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl_tag(cpl_tag),
      .cpl_ctx(cpl_ctx),
      .cpl_op(cpl_op),
      .cpl_status(cpl_status),
      .abort_valid(abort_valid),
      .abort_ctx(abort_ctx),
      .bank_state(bank_state),
      .load_valid(load_valid),
      .load_ready(load_ready),
      .load_ctx(load_ctx),
      .load_bank(load_bank),
      .load_addr(load_addr),
      .load_done(load_done),
      .load_status(load_status),
      .load_words(load_words),
      .load_class(load_class),
      .load_ebits(load_ebits),
      .load_e(load_e),
      .load_private(load_private),
      .load_abort(load_abort),
      .zero_valid(zero_valid),
      .zero_ready(zero_ready),
      .zero_bank(zero_bank),
      .zero_done(zero_done),
      .job_valid(job_valid),
      .job_op(job_op),
      .job_bank(job_bank),
      .job_private(job_private),
      .job_src(job_src),
      .job_dst(job_dst),
      .job_words(job_words),
      .job_class(job_class),
      .job_ebits(job_ebits),
      .job_e(job_e),
      .job_ready(job_ready),
      .job_done(job_done),
      .job_status(job_status),
      .job_abort(job_abort),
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
      // the hold is proved on the lane arbiter alone
      .job_hold_request({JOB_SLOTS{1'b0}}),
      .job_hold_grant()
  );

  // Handshake events
  wire push_fire = cmd_valid && cmd_ready;
  wire cpl_fire = cpl_valid && cpl_ready;
  wire load_take = load_valid && load_ready;
  wire zero_take = zero_valid && zero_ready;
  wire [CONTEXTS-1:0] job_take = job_valid & job_ready;
  wire [JOB_SLOTS-1:0] seq_take = job_prg_valid & job_prg_ready;

  function automatic [2:0] slot_of(input [8*CONTEXTS-1:0] state, input [BANK_W-1:0] bank);
    slot_of = state[bank[BANK_W-1:1]*8+bank[0]*4+:3];
  endfunction

  // Stand-in state
  reg [CONTEXTS-1:0] exp_busy;
  reg [CONTEXTS*AGE_W-1:0] exp_age;
  reg [CONTEXTS*AGE_W-1:0] job_wait;
  reg load_busy;
  reg [AGE_W-1:0] load_age;
  reg [AGE_W-1:0] load_wait;
  reg zero_busy;
  reg [AGE_W-1:0] zero_age;
  reg [AGE_W-1:0] zero_wait;
  reg [AGE_W-1:0] cpl_wait;
  reg [JOB_SLOTS-1:0] seq_busy;
  reg [JOB_SLOTS*AGE_W-1:0] seq_age;
  reg [JOB_SLOTS*AGE_W-1:0] seq_wait;
  reg [CONTEXTS-1:0] prod_valid_q;
  reg [CONTEXTS*PRG_W-1:0] prod_desc_q;
  reg [CONTEXTS-1:0] prod_ready_q;
  reg ready_q;
  reg [AGE_W-1:0] outstanding;

  // Observed state of the last cycle
  reg [8*CONTEXTS-1:0] bank_state_q;
  reg [CONTEXTS-1:0] job_valid_q;
  reg [CONTEXTS-1:0] job_ready_q;
  reg [BANK_W*CONTEXTS-1:0] job_bank_q;
  reg cpl_valid_q;
  reg cpl_ready_q;
  reg [TAG_W+CTX_W+4+3-1:0] cpl_fields_q;
  reg load_valid_q;
  reg load_ready_q;
  reg [BANK_W+CTX_W-1:0] load_fields_q;
  reg zero_valid_q;
  reg zero_ready_q;
  reg [BANK_W-1:0] zero_bank_q;
  reg abort_valid_q;
  reg [CTX_W-1:0] abort_ctx_q;

  // Pins seen at the job port: set when job_valid rises, cleared by job_done
  localparam KEY_W = WORDS_W + CLASS_W + 7 + 64 + 1;
  reg [CONTEXTS-1:0] pin_valid;
  reg [BANK_W*CONTEXTS-1:0] pin_bank;
  reg [KEY_W*CONTEXTS-1:0] pin_key;
  wire [CONTEXTS-1:0] job_rise = job_valid & ~job_valid_q;

  // Watched command
  reg watch_on;
  reg watch_used;
  reg [CTX_W-1:0] watch_ctx;
  reg [TAG_W-1:0] watch_tag;
  reg [AGE_W-1:0] watch_age;

  integer c;
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count <= {COUNT_W * CONTEXTS{1'b0}};
      pop_count <= {COUNT_W * CONTEXTS{1'b0}};
      exp_busy <= {CONTEXTS{1'b0}};
      exp_age <= {CONTEXTS * AGE_W{1'b0}};
      job_wait <= {CONTEXTS * AGE_W{1'b0}};
      load_busy <= 1'b0;
      load_age <= {AGE_W{1'b0}};
      load_wait <= {AGE_W{1'b0}};
      zero_busy <= 1'b0;
      zero_age <= {AGE_W{1'b0}};
      zero_wait <= {AGE_W{1'b0}};
      cpl_wait <= {AGE_W{1'b0}};
      seq_busy <= {JOB_SLOTS{1'b0}};
      seq_age <= {JOB_SLOTS * AGE_W{1'b0}};
      seq_wait <= {JOB_SLOTS * AGE_W{1'b0}};
      prod_valid_q <= {CONTEXTS{1'b0}};
      prod_desc_q <= {CONTEXTS * PRG_W{1'b0}};
      prod_ready_q <= {CONTEXTS{1'b0}};
      ready_q <= 1'b0;
      outstanding <= {AGE_W{1'b0}};
      bank_state_q <= {8 * CONTEXTS{1'b0}};
      job_valid_q <= {CONTEXTS{1'b0}};
      job_ready_q <= {CONTEXTS{1'b0}};
      job_bank_q <= {BANK_W * CONTEXTS{1'b0}};
      cpl_valid_q <= 1'b0;
      cpl_ready_q <= 1'b0;
      cpl_fields_q <= {TAG_W + CTX_W + 4 + 3{1'b0}};
      load_valid_q <= 1'b0;
      load_ready_q <= 1'b0;
      load_fields_q <= {BANK_W + CTX_W{1'b0}};
      zero_valid_q <= 1'b0;
      zero_ready_q <= 1'b0;
      zero_bank_q <= {BANK_W{1'b0}};
      abort_valid_q <= 1'b0;
      abort_ctx_q <= {CTX_W{1'b0}};
      pin_valid <= {CONTEXTS{1'b0}};
      pin_bank <= {BANK_W * CONTEXTS{1'b0}};
      pin_key <= {KEY_W * CONTEXTS{1'b0}};
      watch_on <= 1'b0;
      watch_used <= 1'b0;
      watch_ctx <= {CTX_W{1'b0}};
      watch_tag <= {TAG_W{1'b0}};
      watch_age <= {AGE_W{1'b0}};
    end else begin
      // tags
      if (push_fire) begin
        push_count[cmd_ctx*COUNT_W+:COUNT_W] <= push_count[cmd_ctx*COUNT_W+:COUNT_W] + 1'b1;
      end
      if (cpl_fire) begin
        pop_count[cpl_ctx*COUNT_W+:COUNT_W] <= pop_count[cpl_ctx*COUNT_W+:COUNT_W] + 1'b1;
      end
      outstanding <= outstanding + push_fire - cpl_fire;
      cpl_wait <= (cpl_valid && !cpl_ready) ? cpl_wait + 1'b1 : {AGE_W{1'b0}};

      // exponentiation controller
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        if (job_take[c]) begin
          exp_busy[c] <= 1'b1;
        end else if (job_done[c]) begin
          exp_busy[c] <= 1'b0;
        end
        exp_age[c*AGE_W+:AGE_W] <= exp_busy[c] ? exp_age[c*AGE_W+:AGE_W] + 1'b1 : {AGE_W{1'b0}};
        job_wait[c*AGE_W+:AGE_W] <= (job_valid[c] && !job_ready[c]) ?
            job_wait[c*AGE_W+:AGE_W] + 1'b1 : {AGE_W{1'b0}};
      end

      // key setup
      if (load_take) begin
        load_busy <= 1'b1;
      end else if (load_done) begin
        load_busy <= 1'b0;
      end
      load_age  <= load_busy ? load_age + 1'b1 : {AGE_W{1'b0}};
      load_wait <= (load_valid && !load_ready) ? load_wait + 1'b1 : {AGE_W{1'b0}};
      if (zero_take) begin
        zero_busy <= 1'b1;
      end else if (zero_done) begin
        zero_busy <= 1'b0;
      end
      zero_age  <= zero_busy ? zero_age + 1'b1 : {AGE_W{1'b0}};
      zero_wait <= (zero_valid && !zero_ready) ? zero_wait + 1'b1 : {AGE_W{1'b0}};

      // sequencer job slots
      for (s = 0; s < JOB_SLOTS; s = s + 1) begin
        if (seq_take[s]) begin
          seq_busy[s] <= 1'b1;
        end else if (job_prg_done[s]) begin
          seq_busy[s] <= 1'b0;
        end
        seq_age[s*AGE_W+:AGE_W] <= seq_busy[s] ? seq_age[s*AGE_W+:AGE_W] + 1'b1 : {AGE_W{1'b0}};
        seq_wait[s*AGE_W+:AGE_W] <= (job_prg_valid[s] && !job_prg_ready[s]) ?
            seq_wait[s*AGE_W+:AGE_W] + 1'b1 : {AGE_W{1'b0}};
      end

      // pins
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        if (job_rise[c]) begin
          pin_valid[c] <= 1'b1;
          pin_bank[c*BANK_W+:BANK_W] <= job_bank[c*BANK_W+:BANK_W];
          pin_key[c*KEY_W+:KEY_W] <= {
            job_words[c*WORDS_W+:WORDS_W],
            job_class[c*CLASS_W+:CLASS_W],
            job_ebits[c*7+:7],
            job_e[c*64+:64],
            job_private[c]
          };
        end else if (job_done[c]) begin
          pin_valid[c] <= 1'b0;
        end
      end

      // watched command
      if (watch_on) begin
        watch_age <= watch_age + 1'b1;
        if (cpl_fire && cpl_ctx == watch_ctx && cpl_tag == watch_tag) begin
          watch_on <= 1'b0;
        end
      end else if (push_fire && watch_pick && !watch_used) begin
        watch_on   <= 1'b1;
        watch_used <= 1'b1;
        watch_ctx  <= cmd_ctx;
        watch_tag  <= cmd_tag;
        watch_age  <= {AGE_W{1'b0}};
      end

      // last cycle
      prod_valid_q <= prod_valid;
      prod_desc_q <= prod_desc;
      prod_ready_q <= prod_ready;
      ready_q <= ready;
      bank_state_q <= bank_state;
      job_valid_q <= job_valid;
      job_ready_q <= job_ready;
      job_bank_q <= job_bank;
      cpl_valid_q <= cpl_valid;
      cpl_ready_q <= cpl_ready;
      cpl_fields_q <= {cpl_tag, cpl_ctx, cpl_op, cpl_status};
      load_valid_q <= load_valid;
      load_ready_q <= load_ready;
      load_fields_q <= {load_bank, load_ctx};
      zero_valid_q <= zero_valid;
      zero_ready_q <= zero_ready;
      zero_bank_q <= zero_bank;
      abort_valid_q <= abort_valid;
      abort_ctx_q <= abort_ctx;
    end
  end

  // Neighbours follow their handshakes
  always @(*) begin
    // key setup finishes its tables once
    if (past_valid && ready_q) assume (ready);

    // one load and one zeroize at a time, done only after accept
    if (load_busy) assume (!load_ready);
    if (!load_busy) assume (!load_done);
    if (zero_busy) assume (!zero_ready);
    if (!zero_busy) assume (!zero_done);

    for (c = 0; c < CONTEXTS; c = c + 1) begin
      if (exp_busy[c]) assume (!job_ready[c]);
      if (!exp_busy[c]) assume (!job_done[c]);

      // a context's product request holds until granted
      if (prod_valid_q[c] && !prod_ready_q[c]) begin
        assume (prod_valid[c]);
        assume (prod_desc[c*PRG_W+:PRG_W] == prod_desc_q[c*PRG_W+:PRG_W]);
      end
      assume (prod_desc[c*PRG_W+:CTX_W] == c[CTX_W-1:0]);
    end

    for (s = 0; s < JOB_SLOTS; s = s + 1) begin
      if (seq_busy[s]) assume (!job_prg_ready[s]);
      if (!seq_busy[s]) assume (!job_prg_done[s]);
    end

`ifdef FORMAL_PROGRESS
    // bounded answers and at most OUTSTANDING commands in flight
    if (rst_n) assume (ready);
    if (outstanding >= OUTSTANDING) assume (!cmd_valid);
    if (cpl_wait >= RESPONSE) assume (cpl_ready);
    if (load_wait >= RESPONSE) assume (load_ready);
    if (load_busy && load_age >= RESPONSE) assume (load_done);
    if (zero_wait >= RESPONSE) assume (zero_ready);
    if (zero_busy && zero_age >= RESPONSE) assume (zero_done);
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      if (job_wait[c*AGE_W+:AGE_W] >= RESPONSE) assume (job_ready[c]);
      if (exp_busy[c] && exp_age[c*AGE_W+:AGE_W] >= RESPONSE) assume (job_done[c]);
    end
    for (s = 0; s < JOB_SLOTS; s = s + 1) begin
      if (seq_wait[s*AGE_W+:AGE_W] >= RESPONSE) assume (job_prg_ready[s]);
      if (seq_busy[s] && seq_age[s*AGE_W+:AGE_W] >= RESPONSE) assume (job_prg_done[s]);
    end
`endif
  end

  // Bank slots and pins
`ifdef FORMAL_BANKS
  reg [2:0] state_now;
  reg [2:0] state_before;
  reg shadow_now;
  reg shadow_before;
  reg [BANK_W-1:0] bank_now;
  always @(*) begin
    shadow_now = 1'b0;
    shadow_before = 1'b0;
    bank_now = {BANK_W{1'b0}};
    state_now = BANK_EMPTY;
    state_before = BANK_EMPTY;
    if (rst_n) begin
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        shadow_now = bank_state[c*8+7];
        shadow_before = bank_state_q[c*8+7];
        bank_now = job_bank[c*BANK_W+:BANK_W];

        // at most one ACTIVE slot, and never the shadow slot
        assert (!(bank_state[c*8+:3] == BANK_ACTIVE && bank_state[c*8+4+:3] == BANK_ACTIVE));
        assert (bank_state[c*8+shadow_now*4+:3] != BANK_ACTIVE);

        // a job pins its own context's ACTIVE bank, one job at a time
        if (job_rise[c]) begin
          assert (!pin_valid[c]);
          assert (bank_now[BANK_W-1:1] == c[CTX_W-1:0]);
          assert (slot_of(bank_state, bank_now) == BANK_ACTIVE);
        end

        // a pinned bank stays ACTIVE or RETIRED and keeps its key
        if (pin_valid[c]) begin
          assert (bank_now == pin_bank[c*BANK_W+:BANK_W]);
          assert (slot_of(
              bank_state, bank_now
          ) == BANK_ACTIVE || slot_of(
              bank_state, bank_now
          ) == BANK_RETIRED);
          assert ({job_words[c*WORDS_W+:WORDS_W], job_class[c*CLASS_W+:CLASS_W],
                   job_ebits[c*7+:7], job_e[c*64+:64], job_private[c]} ==
                  pin_key[c*KEY_W+:KEY_W]);
        end

        if (past_valid) begin
          // a commit is seen whole: the pointer flips exactly when the shadow
          // slot turns from READY to ACTIVE, and the old ACTIVE slot retires
          for (s = 0; s < 2; s = s + 1) begin
            state_now = bank_state[c*8+s*4+:3];
            state_before = bank_state_q[c*8+s*4+:3];
            if (state_before != BANK_ACTIVE && state_now == BANK_ACTIVE) begin
              assert (shadow_now != shadow_before);
              assert (shadow_before == s[0]);
              assert (state_before == BANK_READY);
            end
            if (state_before == BANK_ACTIVE && state_now != BANK_ACTIVE) begin
              assert (shadow_now != shadow_before);
              assert (state_now == BANK_RETIRED || state_now == BANK_ZEROIZING);
            end
            if (state_before == BANK_RETIRED && state_now != BANK_RETIRED) begin
              assert (state_now == BANK_ZEROIZING);
            end
          end
          if (shadow_now != shadow_before) begin
            assert (bank_state[c*8+shadow_before*4+:3] == BANK_ACTIVE);
          end
        end
      end

      // zeroize and load never touch a pinned bank
      for (c = 0; c < CONTEXTS; c = c + 1) begin
        if (zero_valid) begin
          assert (!(pin_valid[c] && pin_bank[c*BANK_W+:BANK_W] == zero_bank));
        end
        if (load_valid) begin
          assert (!(pin_valid[c] && pin_bank[c*BANK_W+:BANK_W] == load_bank));
        end
      end
      if (zero_valid) begin
        assert (slot_of(bank_state, zero_bank) == BANK_ZEROIZING);
      end
      if (load_valid) begin
        assert (load_bank == {load_ctx, bank_state[load_ctx*8+7]});
        assert (slot_of(
            bank_state, load_bank
        ) == BANK_LOADING || slot_of(
            bank_state, load_bank
        ) == BANK_ZEROIZING);
      end

      // requests hold until taken
      if (past_valid) begin
        for (c = 0; c < CONTEXTS; c = c + 1) begin
          if (job_valid_q[c] && !job_ready_q[c]) begin
            assert (job_valid[c]);
            assert (job_bank[c*BANK_W+:BANK_W] == job_bank_q[c*BANK_W+:BANK_W]);
          end
        end
        if (load_valid_q && !load_ready_q) begin
          assert (load_valid);
          assert ({load_bank, load_ctx} == load_fields_q);
        end
        if (zero_valid_q && !zero_ready_q) begin
          assert (zero_valid);
          assert (zero_bank == zero_bank_q);
        end
      end
    end
  end
`endif

  // Slot changes of the specification's table
`ifdef FORMAL_STATES
  reg [2:0] table_now;
  reg [2:0] table_before;
  always @(*) begin
    table_now = BANK_EMPTY;
    table_before = BANK_EMPTY;
    if (rst_n && past_valid) begin
      for (c = 0; c < 2 * CONTEXTS; c = c + 1) begin
        table_now = bank_state[(c/2)*8+(c%2)*4+:3];
        table_before = bank_state_q[(c/2)*8+(c%2)*4+:3];
        assert (table_now <= BANK_ZEROIZING);
        if (table_now != table_before) begin
          case (table_before)
            BANK_EMPTY: assert (table_now == BANK_LOADING);
            BANK_READY: assert (table_now == BANK_LOADING || table_now == BANK_ACTIVE);
            BANK_LOADING:
            assert (table_now == BANK_READY || table_now == BANK_ZEROIZING || table_now == BANK_EMPTY);
            BANK_ACTIVE: assert (table_now == BANK_RETIRED || table_now == BANK_ZEROIZING);
            BANK_RETIRED: assert (table_now == BANK_ZEROIZING);
            default: assert (table_now == BANK_EMPTY);
          endcase
        end
      end

      // a load starts no earlier than one edge after its slot left ZEROIZING
      if (load_valid && !load_valid_q) begin
        assert (slot_of(bank_state_q, load_bank) == BANK_EMPTY ||
                slot_of(bank_state_q, load_bank) == BANK_READY);
      end
    end
  end
`endif

  // Completions in push order per context, each exactly once
`ifdef FORMAL_ORDER
  always @(*) begin
    if (rst_n) begin
      assert (outstanding <= QUEUE_DEPTH);
      if (cpl_fire) begin
        assert (pop_count[cpl_ctx*COUNT_W+:COUNT_W] != push_count[cpl_ctx*COUNT_W+:COUNT_W]);
        assert (cpl_tag == {pop_count[cpl_ctx*COUNT_W+:COUNT_W], cpl_ctx});
      end
      if (past_valid && cpl_valid_q && !cpl_ready_q) begin
        assert (cpl_valid);
        assert ({cpl_tag, cpl_ctx, cpl_op, cpl_status} == cpl_fields_q);
      end

      // an abort beats a job issue, a commit swap and a load start of its
      // context at its edge
      if (past_valid && abort_valid_q) begin
        for (c = 0; c < CONTEXTS; c = c + 1) begin
          if (abort_ctx_q == c[CTX_W-1:0]) begin
            assert (!job_rise[c]);
            assert (bank_state[c*8+7] == bank_state_q[c*8+7]);
            assert (!(load_valid && !load_valid_q && load_ctx == c[CTX_W-1:0]));
          end
        end
      end
    end
  end
`endif

  // Every accepted command completes within PROGRESS_BOUND cycles
`ifdef FORMAL_PROGRESS
  always @(*) begin
    if (rst_n && watch_on) begin
      assert (watch_age < PROGRESS_BOUND);
    end
  end
`endif

endmodule
