// Unit testbench of the context manager with stand-ins for key setup,
// the exponentiation controller and the sequencer job slots.
`timescale 1ns / 1ps
module tb_sjp_ctxmgr;

  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  `include "sjp_params.vh"
  `include "sjp_defs.vh"

  localparam QUEUE_DEPTH = 16;

  // outcome requested from the key setup stand-in, in the low bits of CMD_SRC,
  // and above them the key type that it reports
  localparam [2:0] WANT_OK = 3'd0;
  localparam [2:0] WANT_INVALID = 3'd1;
  localparam [2:0] WANT_BUS_ERROR = 3'd2;
  localparam PRIVATE_BIT = 3;

  bit clk = 0;
  bit rst_n = 0;
  always #5 clk = ~clk;

  // DUT ports
  logic ready;
  logic cmd_valid;
  wire cmd_ready;
  logic [TAG_W-1:0] cmd_tag;
  logic [CTX_W-1:0] cmd_ctx;
  logic [3:0] cmd_op;
  logic [31:0] cmd_src;
  logic [31:0] cmd_dst;
  wire cpl_valid;
  logic cpl_ready;
  wire [TAG_W-1:0] cpl_tag;
  wire [CTX_W-1:0] cpl_ctx;
  wire [3:0] cpl_op;
  wire [2:0] cpl_status;
  logic abort_valid;
  logic [CTX_W-1:0] abort_ctx;
  wire [8*CONTEXTS-1:0] bank_state;
  wire load_valid;
  wire load_ready;
  wire [CTX_W-1:0] load_ctx;
  wire [BANK_W-1:0] load_bank;
  wire [31:0] load_addr;
  logic load_done;
  logic [2:0] load_status;
  logic [WORDS_W-1:0] load_words;
  logic [CLASS_W-1:0] load_class;
  logic [6:0] load_ebits;
  logic [63:0] load_e;
  logic load_private;
  wire load_abort;
  wire zero_valid;
  logic zero_ready;
  wire [BANK_W-1:0] zero_bank;
  logic zero_done;
  wire [CONTEXTS-1:0] job_valid;
  wire [4*CONTEXTS-1:0] job_op;
  wire [BANK_W*CONTEXTS-1:0] job_bank;
  wire [CONTEXTS-1:0] job_private;
  wire [32*CONTEXTS-1:0] job_src;
  wire [32*CONTEXTS-1:0] job_dst;
  wire [WORDS_W*CONTEXTS-1:0] job_words;
  wire [CLASS_W*CONTEXTS-1:0] job_class;
  wire [7*CONTEXTS-1:0] job_ebits;
  wire [64*CONTEXTS-1:0] job_e;
  logic [CONTEXTS-1:0] job_ready;
  logic [CONTEXTS-1:0] job_done;
  logic [3*CONTEXTS-1:0] job_status;
  wire [CONTEXTS-1:0] job_abort;
  logic [CONTEXTS-1:0] prod_valid;
  logic [CONTEXTS*PRG_W-1:0] prod_desc;
  wire [CONTEXTS-1:0] prod_ready;
  wire [CONTEXTS-1:0] prod_done;
  wire [CONTEXTS-1:0] prod_fail;
  wire [JOB_SLOTS-1:0] job_prg_valid;
  wire [JOB_SLOTS*PRG_W-1:0] job_prg_desc;
  logic [JOB_SLOTS-1:0] job_prg_ready;
  logic [JOB_SLOTS-1:0] job_prg_done;
  logic [JOB_SLOTS-1:0] job_prg_fail;
  logic [JOB_SLOTS-1:0] job_hold_request;
  wire [JOB_SLOTS-1:0] job_hold_grant;

  sjp_ctxmgr #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) dut (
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
      .job_hold_request(job_hold_request),
      .job_hold_grant(job_hold_grant)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int errors = 0;

  function automatic void error(string msg);
    errors++;
    if (errors <= 40) $display("%0t ERROR %s", $time, msg);
  endfunction

  task automatic check_test(string name, int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  // Host side: a list of pushes and aborts, applied in order
  typedef struct {
    bit is_abort;
    logic [CTX_W-1:0] ctx;
    logic [3:0] op;
    logic [31:0] src;
  } host_item_t;

  typedef struct {
    logic [TAG_W-1:0] tag;
    logic [3:0] op;
    logic [31:0] src;
    int epoch;
    int serial;
  } pushed_t;

  host_item_t host_list[$];
  pushed_t pushed[CONTEXTS][$];
  int abort_epoch[CONTEXTS];
  int outstanding = 0;
  int serial_next = 0;
  logic [TAG_W-1:0] tag_next = 0;
  int cpl_ready_percent = 100;
  int cpl_count = 0;

  // completion records by serial number
  logic [2:0] status_of[int];
  int load_started[int];  // serial -> cycle the load went to key setup
  int job_issued[int];  // serial -> cycle the job went to the controller
  logic [31:0] job_key[int];  // serial -> key the job ran with
  int load_finished[int];
  logic [BANK_W-1:0] load_bank_of[int];
  bit check_abort_cleared = 0;
  int late_abort_hits = 0;
  int private_jobs = 0;

  // Fault injection: the tag of every command and the status that a command
  // hit by a forced encoding must end with
  bit fault_mode = 0;
  logic [TAG_W-1:0] tag_of[int];
  logic [2:0] fault_status[int];

  // Reference state per context, advanced at completion in push order
  logic [31:0] model_active[CONTEXTS];
  logic [31:0] model_staged[CONTEXTS];
  bit model_shadow[CONTEXTS];

  // Key setup stand-in. Like key setup, it takes no load while a
  // zeroization waits.
  logic load_offer;
  assign load_ready = load_offer && !zero_valid;
  int ks_latency_min = 20;
  int ks_latency_max = 200;
  int ks_busy = 0;
  int ks_count;
  logic [CTX_W-1:0] ks_ctx;
  logic [BANK_W-1:0] ks_bank;
  logic [31:0] ks_addr;
  int ks_serial;
  int ks_drain;
  logic [31:0] bank_content[BANKS];
  int zero_busy = 0;
  int zero_count;
  logic [BANK_W-1:0] zero_target;
  logic [CTX_W-1:0] load_order[$];

  // Controller stand-in
  int exp_busy[CONTEXTS];
  int exp_remaining[CONTEXTS];
  int exp_outstanding[CONTEXTS];
  int exp_serial[CONTEXTS];
  logic [31:0] exp_key[CONTEXTS];
  logic [BANK_W-1:0] exp_bank[CONTEXTS];
  int exp_tail[CONTEXTS];
  int prod_count[CONTEXTS];
  int prod_expected_done[CONTEXTS];
  int prod_seen_done[CONTEXTS];
  int prod_expected_fail[CONTEXTS];
  int prod_seen_fail[CONTEXTS];
  int prod_serial[CONTEXTS];

  // Sequencer stand-in. A product carries its context in the low bits of
  // the descriptor, its job's bank in the bank field, as the exponentiation
  // controller writes it, and its number within the context above that.
  localparam SERIAL_LSB = PRG_BANK + BANK_W;
  int seq_busy[JOB_SLOTS];
  logic [CTX_W-1:0] seq_ctx[JOB_SLOTS];
  int seq_latency_max = 30;
  int seq_ready_percent = 100;
  bit seq_finish_together = 0;
  bit seq_never_fail = 0;
  int seq_accepted[CONTEXTS];
  int seq_most_held[CONTEXTS];
  int seq_joint_dones = 0;

  // Key setup's wipe stand-in: it asks for one job slot at a time, keeps it
  // a few cycles once granted and lets it go.
  bit hold_on = 0;
  int hold_slot = -1;
  int hold_left = 0;
  int hold_grants = 0;
  int hold_waits = 0;
  logic [JOB_SLOTS-1:0] hold_request_before = '0;
  always @(posedge clk) begin
    if (!rst_n) begin
      job_hold_request <= '0;
      hold_slot = -1;
    end else begin
      // the grant is registered, so it follows the request of the cycle before
      if ((job_prg_valid & job_prg_ready & job_hold_grant) != '0)
        error("a held job slot took a program");
      if ((job_hold_grant & ~hold_request_before) != '0) error("hold granted without a request");
      if (hold_slot < 0) begin
        if (hold_on && $urandom_range(39) == 0) begin
          hold_slot = $urandom_range(JOB_SLOTS - 1);
          hold_left = $urandom_range(40, 1);
          job_hold_request <= JOB_SLOTS'(1) << hold_slot;
        end
      end else if (job_hold_grant[hold_slot]) begin
        hold_left--;
        if (hold_left == 0) begin
          hold_grants++;
          job_hold_request <= '0;
          hold_slot = -1;
        end
      end else begin
        hold_waits++;
      end
    end
    hold_request_before = job_hold_request;
  end

  // Lane arbiter reference
  int rr_last = CONTEXTS - 1;
  int rr_expected = -1;
  bit rr_unsure = 0;
  bit [CONTEXTS-1:0] rr_waiting = '0;
  int prod_withdrawn = 0;
  int grant_count = 0;
  int cycle = 0;

  // serial lookup from the job address
  function automatic int serial_of_src(logic [31:0] src);
    return int'(src[31:8]);
  endfunction

  // Applying a completion to the reference
  task automatic on_completion();
    pushed_t p;
    int c;
    bit before_abort;
    c = int'(cpl_ctx);
    if (pushed[c].size() == 0) begin
      error($sformatf("completion on context %0d with nothing outstanding", c));
      return;
    end
    p = pushed[c].pop_front();
    before_abort = (abort_epoch[c] > p.epoch);
    status_of[p.serial] = cpl_status;
    if (fault_status.exists(p.serial)) begin
      if (cpl_status != fault_status[p.serial])
        error($sformatf(
              "faulted command %0d status %0d, expected %0d",
              p.serial,
              cpl_status,
              fault_status[p.serial]
              ));
      if (p.op == OP_KEY_LOAD) model_staged[c] = 0;
      return;
    end
    if (cpl_tag !== p.tag || cpl_op !== p.op) begin
      error($sformatf(
            "ctx %0d completion tag %0d op %0d, expected tag %0d op %0d",
            c,
            cpl_tag,
            cpl_op,
            p.tag,
            p.op
            ));
    end
    case (p.op)
      OP_KEY_LOAD: begin
        case (cpl_status)
          ST_OK: begin
            if (p.src[2:0] != WANT_OK) error($sformatf("load %0d OK but should fail", p.serial));
            model_staged[c] = p.src;
          end
          ST_ABORTED: begin
            if (!before_abort) error($sformatf("load %0d ABORTED without abort", p.serial));
            if (load_started.exists(p.serial)) model_staged[c] = 0;
            if (check_abort_cleared && load_bank_of.exists(
                    p.serial
                ) && bank_state[load_bank_of[p.serial][BANK_W-1:1]*8+
                                load_bank_of[p.serial][0]*4+:3] != BANK_EMPTY)
              error($sformatf("aborted load %0d completed before its slot was cleared", p.serial));
          end
          ST_KEY_INVALID: begin
            if (p.src[2:0] != WANT_INVALID) error($sformatf("load %0d KEY_INVALID", p.serial));
            model_staged[c] = 0;
          end
          ST_BUS_ERROR: begin
            if (p.src[2:0] != WANT_BUS_ERROR) error($sformatf("load %0d BUS_ERROR", p.serial));
            model_staged[c] = 0;
          end
          default: error($sformatf("load %0d status %0d", p.serial, cpl_status));
        endcase
      end
      OP_KEY_COMMIT: begin
        case (cpl_status)
          ST_OK: begin
            if (model_staged[c] == 0)
              error($sformatf("commit %0d OK with nothing staged", p.serial));
            model_active[c] = model_staged[c];
            model_staged[c] = 0;
            model_shadow[c] = !model_shadow[c];
          end
          ST_KEY_INVALID: begin
            if (model_staged[c] != 0)
              error($sformatf("commit %0d KEY_INVALID with a staged key", p.serial));
          end
          ST_ABORTED: begin
            if (!before_abort) error($sformatf("commit %0d ABORTED without abort", p.serial));
          end
          default: error($sformatf("commit %0d status %0d", p.serial, cpl_status));
        endcase
      end
      OP_RSA_PUBLIC, OP_RSA_PRIVATE: begin
        case (cpl_status)
          ST_OK: begin
            if (!job_key.exists(p.serial)) error($sformatf("job %0d OK but never ran", p.serial));
            else if (job_key[p.serial] != model_active[c] || model_active[c] == 0)
              error($sformatf(
                    "job %0d ran with key %h, expected %h",
                    p.serial,
                    job_key[p.serial],
                    model_active[c]
                    ));
          end
          ST_NO_KEY: begin
            if (model_active[c] != 0) error($sformatf("job %0d NO_KEY with a key", p.serial));
          end
          ST_ABORTED: begin
            if (!before_abort) error($sformatf("job %0d ABORTED without abort", p.serial));
            if (job_key.exists(p.serial) && job_key[p.serial] != model_active[c])
              error($sformatf("aborted job %0d ran with a stale key", p.serial));
          end
          default: error($sformatf("job %0d status %0d", p.serial, cpl_status));
        endcase
      end
      default: begin
        if (!(cpl_status == ST_BAD_COMMAND || (cpl_status == ST_ABORTED && before_abort)))
          error($sformatf("opcode %0d status %0d", p.op, cpl_status));
        if (job_issued.exists(p.serial)) error("a bad command reached the controller");
      end
    endcase
  endtask

  // All stand-ins, one clocked process
  always @(posedge clk) begin
    host_item_t h;
    int c;
    int s;
    int found;
    cycle++;
    if (!rst_n) begin
      cmd_valid <= 0;
      abort_valid <= 0;
      cpl_ready <= 0;
      load_offer <= 0;
      load_done <= 0;
      zero_ready <= 0;
      zero_done <= 0;
      job_ready <= '0;
      job_done <= '0;
      prod_valid <= '0;
      job_prg_ready <= '0;
      job_prg_done <= '0;
      job_prg_fail <= '0;
      ks_busy   = 0;
      zero_busy = 0;
      for (s = 0; s < JOB_SLOTS; s++) seq_busy[s] = 0;
      rr_last = CONTEXTS - 1;
      rr_expected = -1;
      rr_unsure = 0;
      rr_waiting = '0;
      for (c = 0; c < CONTEXTS; c++) begin
        exp_busy[c] = 0;
        exp_outstanding[c] = 0;
        prod_expected_done[c] = 0;
        prod_seen_done[c] = 0;
        prod_expected_fail[c] = 0;
        prod_seen_fail[c] = 0;
        prod_serial[c] = 0;
        seq_accepted[c] = 0;
      end
    end else begin
      // host pushes and aborts
      abort_valid <= 0;
      if (cmd_valid && cmd_ready) begin
        pushed_t p;
        p.tag = cmd_tag;
        p.op = cmd_op;
        p.src = cmd_src;
        p.epoch = abort_epoch[cmd_ctx];
        p.serial = serial_of_src(cmd_src);
        tag_of[p.serial] = cmd_tag;
        pushed[cmd_ctx].push_back(p);
        outstanding++;
        cmd_valid <= 0;
      end else if (cmd_valid) begin
        error("push refused with fewer than 16 outstanding");
      end else if (!abort_valid && host_list.size() > 0) begin
        h = host_list[0];
        if (h.is_abort) begin
          abort_valid <= 1;
          abort_ctx   <= h.ctx;
          abort_epoch[h.ctx]++;
          void'(host_list.pop_front());
        end else if (outstanding < QUEUE_DEPTH) begin
          cmd_valid <= 1;
          cmd_ctx <= h.ctx;
          cmd_op <= h.op;
          cmd_src <= {serial_next[23:0], h.src[7:0]};
          cmd_dst <= 32'h8000_0000 + serial_next;
          cmd_tag <= tag_next;
          serial_next++;
          tag_next++;
          void'(host_list.pop_front());
        end
      end

      // completions
      if (cpl_valid && cpl_ready) begin
        on_completion();
        outstanding--;
        cpl_count++;
      end
      cpl_ready <= ($urandom_range(99) < cpl_ready_percent);

      // key setup: loads
      load_done <= 0;
      if (load_valid && load_ready) begin
        if (ks_busy) error("load accepted while key setup busy");
        ks_busy = 1;
        ks_ctx = load_ctx;
        ks_bank = load_bank;
        ks_addr = load_addr;
        ks_serial = serial_of_src(load_addr);
        ks_count = $urandom_range(ks_latency_max, ks_latency_min);
        ks_drain = -1;
        load_started[ks_serial] = cycle;
        load_bank_of[ks_serial] = load_bank;
        load_order.push_back(load_ctx);
        if (load_bank[0] != bank_state[load_ctx*8+7])
          error("load into a slot other than the shadow");
        for (c = 0; c < CONTEXTS; c++) begin
          if (exp_busy[c] && exp_bank[c] == load_bank) error("load into a pinned bank");
        end
        bank_content[load_bank] = 32'hbad0_0000;
      end
      load_offer <= !ks_busy && !(load_valid && load_ready) && ($urandom_range(3) != 0);
      if (ks_busy == 1) begin
        if (load_abort && ks_drain < 0) ks_drain = $urandom_range(12, 1);
        if (ks_drain > 0) ks_drain--;
        else if (ks_drain < 0 && ks_count > 0) ks_count--;
        if (ks_drain == 0 || (ks_drain < 0 && ks_count == 0)) begin
          ks_busy = 0;
          load_done <= 1;
          load_words <= 7'd32;
          load_class <= 4'd1;
          load_ebits <= 7'd17;
          load_e <= {32'd0, ks_addr};
          load_private <= ks_addr[PRIVATE_BIT];
          load_finished[ks_serial] = cycle;
          if (ks_drain == 0) begin
            load_status <= ST_ABORTED;
            bank_content[ks_bank] = 0;
          end else begin
            case (ks_addr[2:0])
              WANT_OK: begin
                load_status <= ST_OK;
                bank_content[ks_bank] = ks_addr;
              end
              WANT_INVALID: begin
                load_status <= ST_KEY_INVALID;
                bank_content[ks_bank] = 0;
              end
              default: begin
                load_status <= ST_BUS_ERROR;
                bank_content[ks_bank] = 0;
              end
            endcase
          end
        end
      end

      // key setup finished a good key as the abort reached it
      if (load_done && load_status == ST_OK && load_abort) late_abort_hits++;

      // key setup: zeroize
      zero_done <= 0;
      if (zero_valid && zero_ready) begin
        if (zero_busy) error("zeroize accepted while busy");
        zero_busy   = 1;
        zero_target = zero_bank;
        zero_count  = $urandom_range(30, 3);
        for (c = 0; c < CONTEXTS; c++) begin
          if (exp_busy[c] && exp_bank[c] == zero_bank) error("zeroize of a pinned bank");
        end
        if (bank_state[zero_bank[BANK_W-1:1]*8+zero_bank[0]*4+:3] != BANK_ZEROIZING)
          error("zeroize of a bank not in ZEROIZING");
      end
      zero_ready <= !zero_busy && !(zero_valid && zero_ready) && ($urandom_range(1) != 0);
      if (zero_busy) begin
        if (zero_count > 0) zero_count--;
        else begin
          zero_busy = 0;
          bank_content[zero_target] = 0;
          zero_done <= 1;
        end
      end

      // sequencer job slots, which take each context's products in order
      job_prg_done <= '0;
      job_prg_fail <= '0;
      for (s = 0; s < JOB_SLOTS; s++) begin
        if (job_prg_valid[s] && job_prg_ready[s]) begin
          int serial;
          int held;
          seq_busy[s] = $urandom_range(seq_latency_max, 3);
          seq_ctx[s] = job_prg_desc[s*PRG_W+:CTX_W];
          serial = int'(job_prg_desc[s*PRG_W+SERIAL_LSB+:16]);
          // a product whose job slot faulted while offered never runs
          if (fault_mode && serial > seq_accepted[seq_ctx[s]] % 65536)
            seq_accepted[seq_ctx[s]] = serial;
          if (serial != seq_accepted[seq_ctx[s]] % 65536)
            error($sformatf(
                  "context %0d product %0d accepted, program order expects %0d",
                  seq_ctx[s],
                  serial,
                  seq_accepted[seq_ctx[s]]
                  ));
          seq_accepted[seq_ctx[s]]++;
          held = 0;
          for (int t = 0; t < JOB_SLOTS; t++) begin
            if ((seq_busy[t] > 0 || t == s) && seq_ctx[t] == seq_ctx[s]) held++;
          end
          if (held > seq_most_held[seq_ctx[s]]) seq_most_held[seq_ctx[s]] = held;
        end else if (seq_busy[s] > 1) begin
          seq_busy[s]--;
        end
      end

      // Every slot at its last cycle finishes now, or in the joint mode only
      // once no busy slot has cycles left, so that slots finish together.
      begin
        bit finish_now;
        int finishing;
        finish_now = 1;
        finishing  = 0;
        for (s = 0; s < JOB_SLOTS; s++) begin
          if (seq_busy[s] > 1 || (seq_busy[s] == 1 && job_prg_valid[s] && job_prg_ready[s]))
            finish_now = 0;
        end
        for (s = 0; s < JOB_SLOTS; s++) begin
          if (seq_busy[s] == 1 && !(job_prg_valid[s] && job_prg_ready[s]) &&
              (finish_now || !seq_finish_together)) begin
            seq_busy[s] = 0;
            job_prg_done[s] <= 1'b1;
            prod_expected_done[seq_ctx[s]]++;
            // a random verdict, which must reach the same context
            if (!seq_never_fail && $urandom_range(1) != 0) begin
              job_prg_fail[s] <= 1'b1;
              prod_expected_fail[seq_ctx[s]]++;
            end
            finishing++;
          end
        end
        if (finishing > 1) seq_joint_dones++;
      end
      for (s = 0; s < JOB_SLOTS; s++) begin
        job_prg_ready[s] <= (seq_busy[s] == 0) && !(job_prg_valid[s] && job_prg_ready[s]) &&
            ($urandom_range(99) < seq_ready_percent);
      end

      // Lane arbiter reference. A grant is picked a cycle ahead, so it goes
      // to the first context after the last one picked that requested in the
      // cycle before, had no grant then and no product offered. After a
      // request withdrawn at an abort we cannot tell whether it had been
      // picked, so the next grant only resets the pointer.
      found = 0;
      for (c = 0; c < CONTEXTS; c++) begin
        if (prod_ready[c]) begin
          found++;
          if (!prod_valid[c]) error("product granted without valid");
          if (!rr_waiting[c])
            error($sformatf("context %0d granted without waiting in the cycle before", c));
          if (!rr_unsure && rr_expected != c)
            error($sformatf("grant to %0d, round-robin expects %0d", c, rr_expected));
          rr_last   = c;
          rr_unsure = 0;
          grant_count++;
        end
      end
      begin
        bit [CONTEXTS-1:0] held_back;
        held_back = prod_ready;
        for (int t = 0; t < JOB_SLOTS; t++) begin
          if (job_prg_valid[t]) held_back[job_prg_desc[t*PRG_W+:CTX_W]] = 1;
        end
        rr_waiting  = prod_valid & ~held_back;
        rr_expected = -1;
        for (int o = 1; o <= CONTEXTS; o++) begin
          if (rr_expected < 0 && rr_waiting[(rr_last+o)%CONTEXTS])
            rr_expected = (rr_last + o) % CONTEXTS;
        end
      end
      if (found > 1) error("two grants in one cycle");

      // exponentiation controller, per context
      job_done <= '0;
      for (c = 0; c < CONTEXTS; c++) begin
        if (prod_fail[c] && !prod_done[c]) error($sformatf("context %0d fail without done", c));
        if (prod_done[c]) begin
          prod_seen_done[c]++;
          if (prod_fail[c]) prod_seen_fail[c]++;
          if (exp_outstanding[c] == 0) error($sformatf("product done on context %0d, none out", c));
          else exp_outstanding[c]--;
          if (exp_busy[c] && bank_content[exp_bank[c]] != exp_key[c])
            error($sformatf("context %0d bank %0d changed under a running job", c, exp_bank[c]));
        end
        if (prod_valid[c] && prod_ready[c]) begin
          prod_valid[c] <= 1'b0;
          exp_outstanding[c]++;
          prod_count[c]++;
        end
        if (job_valid[c] && job_ready[c]) begin
          int serial;
          serial = serial_of_src(job_src[c*32+:32]);
          if (exp_busy[c]) error("job accepted while the context runs one");
          exp_busy[c] = 1;
          exp_serial[c] = serial;
          exp_remaining[c] = int'(job_src[c*32+:8]) + 1;
          exp_bank[c] = job_bank[c*BANK_W+:BANK_W];
          exp_key[c] = job_e[c*64+:32];
          exp_tail[c] = $urandom_range(5, 0);
          job_issued[serial] = cycle;
          job_key[serial] = exp_key[c];
          if (job_bank[c*BANK_W+1+:CTX_W] != c) error("job pinned another context's bank");
          if (job_private[c] !== exp_key[c][PRIVATE_BIT])
            error($sformatf("job %0d: private bit %b, key %h", serial, job_private[c], exp_key[c]));
          if (job_private[c]) private_jobs++;
          if (bank_content[exp_bank[c]] != exp_key[c] || exp_key[c] == 0)
            error($sformatf(
                  "job %0d: bank %0d holds %h, job key %h",
                  serial,
                  exp_bank[c],
                  bank_content[exp_bank[c]],
                  exp_key[c]
                  ));
        end else if (exp_busy[c]) begin
          if (job_abort[c]) exp_remaining[c] = 0;

          // an abort may withdraw a request not yet granted
          if (job_abort[c] && prod_valid[c] && !prod_ready[c] && $urandom_range(1) != 0) begin
            prod_valid[c] <= 1'b0;
            prod_serial[c]--;
            prod_withdrawn++;
            if (rr_expected == c) rr_unsure = 1;
          end
          if (exp_remaining[c] > 0 && !prod_valid[c] && exp_outstanding[c] < JOB_SLOTS) begin
            prod_valid[c] <= 1'b1;
            prod_desc[c*PRG_W+:PRG_W] <= '0;
            prod_desc[c*PRG_W+:CTX_W] <= c[CTX_W-1:0];
            prod_desc[c*PRG_W+PRG_BANK+:BANK_W] <= exp_bank[c];
            prod_desc[c*PRG_W+SERIAL_LSB+:16] <= 16'(prod_serial[c]);
            prod_serial[c]++;
            exp_remaining[c]--;
          end else if (exp_remaining[c] == 0 && !prod_valid[c] && exp_outstanding[c] == 0 &&
                       !(prod_valid[c] && prod_ready[c])) begin
            if (exp_tail[c] > 0) exp_tail[c]--;
            else begin
              exp_busy[c] = 0;
              job_done[c] <= 1'b1;
              job_status[c*3+:3] <= job_abort[c] ? ST_ABORTED : ST_OK;
            end
          end
        end
        job_ready[c] <= !exp_busy[c] && !(job_valid[c] && job_ready[c]) && ($urandom_range(2) != 0);
      end
    end
  end

  // Prod done routing: nothing delivered that the sequencer did not finish
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (prod_seen_done[c] > prod_expected_done[c])
          error($sformatf("context %0d got more product dones than it owns", c));
      end
    end
  end

  // Stimulus helpers
  task automatic push(int ctx, logic [3:0] op, logic [7:0] low = 8'd0);
    host_item_t h;
    h.is_abort = 0;
    h.ctx = ctx[CTX_W-1:0];
    h.op = op;
    h.src = {24'd0, low};
    host_list.push_back(h);
  endtask

  task automatic abort(int ctx);
    host_item_t h;
    h.is_abort = 1;
    h.ctx = ctx[CTX_W-1:0];
    h.op = 0;
    h.src = 0;
    host_list.push_back(h);
  endtask

  task automatic job(int ctx, int products = 4);
    push(ctx, OP_RSA_PUBLIC, 8'(products - 1));
  endtask

  task automatic load(int ctx, logic [2:0] want = WANT_OK, bit private_key = 0);
    push(ctx, OP_KEY_LOAD, {4'd0, private_key, want});
  endtask

  // Cycle watchdog. The longest wait, a 2,000-cycle load behind other
  // commands, takes about 3,000 cycles.
  localparam int IdleLimit = 20_000;

  task automatic wait_idle();
    int t;
    t = 0;
    while ((host_list.size() > 0 || outstanding > 0 || cmd_valid || ks_busy || zero_busy)
           && t < IdleLimit) begin
      @(posedge clk);
      t++;
    end
    if (t >= IdleLimit) $fatal(1, "not idle after %0d cycles", t);
    repeat (4) @(posedge clk);
  endtask

  function automatic logic [2:0] slot_state_of(int ctx, int slot);
    return bank_state[ctx*8+slot*4+:3];
  endfunction

  // After idle every context shows its reference shadow pointer and banks
  task automatic check_banks();
    for (int c = 0; c < CONTEXTS; c++) begin
      int active_slot;
      if (bank_state[c*8+7] !== model_shadow[c]) error($sformatf("ctx %0d shadow pointer", c));
      active_slot = model_shadow[c] ? 0 : 1;
      if (model_active[c] != 0) begin
        if (slot_state_of(c, active_slot) != BANK_ACTIVE) error($sformatf("ctx %0d not ACTIVE", c));
        if (bank_content[2*c+active_slot] != model_active[c])
          error($sformatf("ctx %0d active bank content", c));
      end else if (slot_state_of(c, active_slot) == BANK_ACTIVE)
        error($sformatf("ctx %0d ACTIVE without key", c));
      if (model_staged[c] != 0) begin
        if (slot_state_of(c, 1 - active_slot) != BANK_READY)
          error($sformatf("ctx %0d staged key not READY", c));
      end else if (slot_state_of(c, 1 - active_slot) != BANK_EMPTY)
        error($sformatf(
              "ctx %0d shadow slot state %0d, expected EMPTY", c, slot_state_of(c, 1 - active_slot)
              ));
      if (slot_state_of(c, 0) == BANK_EMPTY && bank_content[2*c] != 0)
        error($sformatf("ctx %0d slot 0 EMPTY but not cleared", c));
      if (slot_state_of(c, 1) == BANK_EMPTY && bank_content[2*c+1] != 0)
        error($sformatf("ctx %0d slot 1 EMPTY but not cleared", c));
    end
  endtask

  function automatic int serial_last();
    return serial_next - 1;
  endfunction

  // Fault injection. Each case writes an unused encoding into one state
  // register for one cycle, as an upset would, in the middle of work.

  function automatic int entry_of(int serial);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (dut.entry_valid[i] && dut.entry_tag[i*TAG_W+:TAG_W] == tag_of[serial]) return i;
    end
    return -1;
  endfunction

  task automatic upset_entry(int serial);
    int i;
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      i = entry_of(serial);
      if (++waited > 100) $fatal(1, "command %0d has no entry to upset", serial);
    end while (i < 0);
    #1 dut.entry_phase[i*2+:2] = 2'd3;
  endtask

  task automatic upset_bank(int bank, logic [2:0] state);
    @(posedge clk);
    #1 dut.u_banks.slot_state[bank*3+:3] = state;
  endtask

  task automatic upset_job_slot(int slot);
    @(posedge clk);
    #1 dut.u_lane_arb.slot_state[slot*2+:2] = 2'd3;
  endtask

  task automatic wait_until_started(int serial, bit is_load);
    int waited;
    waited = 0;
    while (is_load ? !load_started.exists(serial) : !job_issued.exists(serial)) begin
      @(posedge clk);
      waited++;
      if (waited > IdleLimit) $fatal(1, "command %0d never started", serial);
    end
  endtask

  // Every slot of the lane arbiter is idle and no command holds a resource
  task automatic check_released();
    if (dut.u_lane_arb.slot_state != '0) error("a job slot is not idle after the fault");
    if (dut.ctx_running != '0 || dut.load_busy) error("a job or load still runs after the fault");
    if (dut.entry_valid != '0) error("a command entry is left after the fault");
  endtask

  task automatic fault_tests();
    int e;
    int s0;
    int c;
    int waited;
    int bank;
    int slot;
    int owner;
    int fails_before;
    int dones_before;

    // every context gets a key
    for (c = 0; c < CONTEXTS; c++) begin
      load(c);
      push(c, OP_KEY_COMMIT);
    end
    wait_idle();

    // A running job whose entry faults is aborted and completes BUS_ERROR,
    // and the job behind it runs on the context's key.
    e  = errors;
    s0 = serial_next;
    prod_count[0] = 0;
    job(0, 200);
    job(0);
    wait_until_started(s0, 0);
    repeat (40) @(posedge clk);
    fault_status[s0] = ST_BUS_ERROR;
    upset_entry(s0);
    wait_idle();
    if (prod_count[0] > 150) error("faulted job was not stopped");
    if (status_of[s0+1] != ST_OK) error("job behind the faulted job");
    check_banks();
    check_released();
    check_test("fault_entry_running_job", e);

    // a waiting job whose entry faults never issues
    e  = errors;
    s0 = serial_next;
    job(1, 100);
    job(1);
    job(1);
    wait_until_started(s0, 0);
    fault_status[s0+1] = ST_BUS_ERROR;
    upset_entry(s0 + 1);
    wait_idle();
    if (job_issued.exists(s0 + 1)) error("faulted waiting job was issued");
    if (status_of[s0] != ST_OK || status_of[s0+2] != ST_OK) error("jobs around the faulted job");
    check_banks();
    check_released();
    check_test("fault_entry_waiting_job", e);

    // A commit waiting for a load faults and completes KEY_INVALID. The
    // load keeps its key, and the next commit takes it.
    e = errors;
    ks_latency_min = 600;
    ks_latency_max = 600;
    s0 = serial_next;
    load(2);
    push(2, OP_KEY_COMMIT);
    wait_until_started(s0, 1);
    fault_status[s0+1] = ST_KEY_INVALID;
    upset_entry(s0 + 1);
    wait_idle();
    ks_latency_min = 20;
    ks_latency_max = 200;
    if (status_of[s0] != ST_OK) error("load before the faulted commit");
    check_banks();
    s0 = serial_next;
    push(2, OP_KEY_COMMIT);
    job(2);
    wait_idle();
    if (status_of[s0] != ST_OK || job_key[s0+1] != model_active[2]) error("commit after the fault");
    check_banks();
    check_released();
    check_test("fault_entry_waiting_commit", e);

    // A running load whose entry faults is stopped, its slot is cleared and
    // it completes KEY_INVALID.
    e = errors;
    ks_latency_min = 2000;
    ks_latency_max = 2000;
    s0 = serial_next;
    load(3);
    push(3, OP_KEY_COMMIT);
    wait_until_started(s0, 1);
    repeat (50) @(posedge clk);
    fault_status[s0] = ST_KEY_INVALID;
    upset_entry(s0);
    wait_idle();
    ks_latency_min = 20;
    ks_latency_max = 200;
    if (load_finished[s0] - load_started[s0] > 200) error("faulted load was not stopped");
    if (status_of[s0+1] != ST_KEY_INVALID) error("commit after the faulted load");
    check_banks();
    check_released();
    check_test("fault_entry_running_load", e);

    // A load that finished behind a long job faults before it is posted. It
    // runs again, stopped at once, so key setup clears its slot.
    e  = errors;
    s0 = serial_next;
    job(0, 300);
    load(0);
    wait_until_started(s0 + 1, 1);
    waited = 0;
    while (!load_finished.exists(s0 + 1)) begin
      @(posedge clk);
      if (++waited > IdleLimit) $fatal(1, "load behind the job did not finish");
    end
    repeat (5) @(posedge clk);
    if (status_of.exists(s0 + 1) || slot_state_of(0, bank_state[7]) != BANK_READY)
      error("finished load not waiting behind the job");
    load_order.delete();
    fault_status[s0+1] = ST_KEY_INVALID;
    upset_entry(s0 + 1);
    push(0, OP_KEY_COMMIT);
    wait_idle();
    if (load_order.size() != 1) error("faulted finished load did not clear its slot");
    if (status_of[s0] != ST_OK || status_of[s0+2] != ST_KEY_INVALID)
      error("commands around the faulted finished load");
    check_banks();
    check_released();
    check_test("fault_entry_finished_load", e);

    // A load waiting for key setup faults while its context has a staged
    // key. It clears that slot, so the next commit fails.
    e = errors;
    load(1);
    wait_idle();
    ks_latency_min = 800;
    ks_latency_max = 800;
    s0 = serial_next;
    load(2);
    load(1);
    wait_until_started(s0, 1);
    repeat (20) @(posedge clk);
    fault_status[s0+1] = ST_KEY_INVALID;
    upset_entry(s0 + 1);
    push(1, OP_KEY_COMMIT);
    wait_idle();
    ks_latency_min = 20;
    ks_latency_max = 200;
    if (status_of[s0] != ST_OK || status_of[s0+2] != ST_KEY_INVALID)
      error("commands around the faulted waiting load");
    check_banks();
    check_released();
    check_test("fault_entry_waiting_load", e);

    // A slot that faults while it is loaded is cleared, never READY, and
    // its load completes KEY_INVALID.
    e = errors;
    for (int state = 6; state <= 7; state++) begin
      ks_latency_min = 400;
      ks_latency_max = 400;
      s0 = serial_next;
      load(3);
      push(3, OP_KEY_COMMIT);
      wait_until_started(s0, 1);
      repeat (30) @(posedge clk);
      fault_status[s0] = ST_KEY_INVALID;
      upset_bank(load_bank_of[s0], 3'(state));
      wait_idle();
      ks_latency_min = 20;
      ks_latency_max = 200;
      if (status_of[s0+1] != ST_KEY_INVALID) error("commit after the faulted slot");
      check_banks();
      check_released();
    end
    check_test("fault_bank_loading", e);

    // A busy job slot faults: its product still finishes, and comes back
    // done and failed to its context.
    e = errors;
    seq_never_fail = 1;
    seq_latency_max = 60;
    fails_before = prod_seen_fail[0];
    s0 = serial_next;
    job(0, 30);
    wait_until_started(s0, 0);
    waited = 0;
    slot = -1;
    while (slot < 0) begin
      @(posedge clk);
      if (++waited > IdleLimit) $fatal(1, "no job slot busy");
      for (int t = 0; t < JOB_SLOTS; t++)
        if (slot < 0 && dut.u_lane_arb.slot_state[t*2+:2] == 2'd2) slot = t;
    end
    upset_job_slot(slot);
    wait_idle();
    seq_latency_max = 30;
    if (prod_seen_fail[0] != fails_before + 1)
      error($sformatf("%0d failed products after a busy slot fault, expected 1",
                      prod_seen_fail[0] - fails_before));
    if (prod_seen_done[0] != prod_expected_done[0]) error("product dones after a busy slot fault");
    if (status_of[s0] != ST_OK) error("job with a faulted busy slot");
    check_released();
    check_test("fault_job_slot_busy", e);

    // An offered product whose slot faults comes back done and failed
    // without running, and the slot takes the next product.
    e = errors;
    fails_before = prod_seen_fail[1];
    dones_before = prod_seen_done[1];
    seq_ready_percent = 0;
    s0 = serial_next;
    job(1, 8);
    wait_until_started(s0, 0);
    waited = 0;
    slot = -1;
    while (slot < 0) begin
      @(posedge clk);
      if (++waited > IdleLimit) $fatal(1, "no job slot offering");
      for (int t = 0; t < JOB_SLOTS; t++)
        if (slot < 0 && dut.u_lane_arb.slot_state[t*2+:2] == 2'd1 && !dut.u_lane_arb.slot_fresh[t])
          slot = t;
    end
    prod_expected_done[1]++;
    prod_expected_fail[1]++;
    upset_job_slot(slot);
    seq_ready_percent = 100;
    wait_idle();
    if (prod_seen_fail[1] != fails_before + 1) error("offered product did not fail");
    if (prod_seen_done[1] != prod_expected_done[1]) error("product dones after an offer fault");
    if (status_of[s0] != ST_OK) error("job with a faulted offer");
    check_released();
    check_test("fault_job_slot_offer", e);

    // An idle slot and a held slot that fault return to idle without a done
    e = errors;
    dones_before = 0;
    for (c = 0; c < CONTEXTS; c++) dones_before += prod_seen_done[c];
    upset_job_slot(JOB_SLOTS - 1);
    repeat (5) @(posedge clk);
    hold_on = 1;
    waited = 0;
    while (job_hold_grant == '0) begin
      @(posedge clk);
      if (++waited > IdleLimit) $fatal(1, "no hold granted");
    end
    for (int t = 0; t < JOB_SLOTS; t++) if (job_hold_grant[t]) slot = t;
    upset_job_slot(slot);
    hold_on = 0;
    while (job_hold_request != '0) @(posedge clk);
    repeat (5) @(posedge clk);
    owner = 0;
    for (c = 0; c < CONTEXTS; c++) owner += prod_seen_done[c];
    if (owner != dones_before) error("an idle or held slot fault reported a product done");
    check_released();
    seq_latency_max = 60;
    for (c = 0; c < CONTEXTS; c++) seq_most_held[c] = 0;
    job(2, 24);
    wait_idle();
    seq_latency_max = 30;
    if (seq_most_held[2] != JOB_SLOTS) error("a job slot was lost after an idle or held slot fault");
    check_test("fault_job_slot_idle_and_held", e);

    // every context runs normally afterwards
    e = errors;
    seq_never_fail = 0;
    s0 = serial_next;
    for (c = 0; c < CONTEXTS; c++) begin
      load(c);
      push(c, OP_KEY_COMMIT);
      job(c, 6);
    end
    wait_idle();
    for (int k = 0; k < 3 * CONTEXTS; k++) if (status_of[s0+k] != ST_OK) error("command after the faults");
    check_banks();
    check_released();
    for (c = 0; c < CONTEXTS; c++) begin
      if (pushed[c].size() != 0) error($sformatf("ctx %0d lost completions", c));
      if (prod_seen_done[c] != prod_expected_done[c]) error($sformatf("ctx %0d product dones", c));
    end
    check_test("fault_then_normal", e);
  endtask

  initial begin
    int e;
    int s0;
    int c;
    int waited;
    ready = 0;
    fault_mode = $test$plusargs("FAULT_INJECT");
    for (c = 0; c < CONTEXTS; c++) begin
      abort_epoch[c] = 0;
      model_active[c] = 0;
      model_staged[c] = 0;
      model_shadow[c] = 1;
      exp_busy[c] = 0;
      exp_outstanding[c] = 0;
      prod_count[c] = 0;
      prod_expected_done[c] = 0;
      prod_seen_done[c] = 0;
      prod_expected_fail[c] = 0;
      prod_seen_fail[c] = 0;
    end
    for (int b = 0; b < BANKS; b++) bank_content[b] = 0;
    for (int s = 0; s < JOB_SLOTS; s++) seq_busy[s] = 0;
    cmd_valid   = 0;
    abort_valid = 0;
    repeat (3) @(posedge clk);
    rst_n = 1;

    // reset state and commands pushed before READY
    e = errors;
    for (c = 0; c < CONTEXTS; c++) begin
      if (bank_state[c*8+:8] !== 8'h80) error($sformatf("ctx %0d bank state after reset", c));
    end
    job(0);
    repeat (60) @(posedge clk);
    if (cpl_count != 0 || job_valid != 0) error("command ran before READY");
    ready = 1;
    wait_idle();
    if (status_of[0] != ST_NO_KEY) error("job without key not NO_KEY");
    check_test("reset_and_ready", e);

    // +FAULT_INJECT runs only the fault injection cases
    if (fault_mode) begin
      fault_tests();
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end

    // load, commit, jobs
    e  = errors;
    s0 = serial_next;
    load(0);
    push(0, OP_KEY_COMMIT);
    job(0);
    job(0);
    wait_idle();
    for (int k = 0; k < 4; k++) if (status_of[s0+k] != ST_OK) error("basic sequence status");
    check_banks();
    if (bank_state[7] !== 1'b0) error("shadow pointer did not flip");
    check_test("load_commit_jobs", e);

    // unknown opcodes complete BAD_COMMAND in order; RSA_PRIVATE without a
    // key completes NO_KEY
    e  = errors;
    s0 = serial_next;
    push(1, 4'd0);
    job(1);
    push(1, OP_RSA_PRIVATE);
    push(1, 4'd9);
    push(1, 4'd15);
    wait_idle();
    if (status_of[s0] != ST_BAD_COMMAND || status_of[s0+1] != ST_NO_KEY ||
        status_of[s0+2] != ST_NO_KEY || status_of[s0+3] != ST_BAD_COMMAND ||
        status_of[s0+4] != ST_BAD_COMMAND)
      error("bad commands");
    check_test("bad_command_and_no_key", e);

    // two loads and one commit: the second key wins
    e  = errors;
    s0 = serial_next;
    load(0);
    load(0);
    push(0, OP_KEY_COMMIT);
    job(0);
    wait_idle();
    if (job_key[s0+3] != {s0[23:0] + 24'd1, 8'd0})
      error("two loads: job did not use the second key");
    check_banks();
    check_test("two_loads_one_commit", e);

    // the private bit of a key reaches the jobs on its bank, and a running
    // job keeps its bank's bit across a commit
    e = errors;
    s0 = serial_next;
    private_jobs = 0;
    load(2, WANT_OK, 1);
    push(2, OP_KEY_COMMIT);
    job(2, 200);
    load(2, WANT_OK, 0);
    push(2, OP_KEY_COMMIT);
    job(2);
    load(2, WANT_OK, 1);
    push(2, OP_KEY_COMMIT);
    job(2);
    wait_idle();
    for (int k = 0; k < 9; k++) if (status_of[s0+k] != ST_OK) error("private bit sequence status");
    if (private_jobs != 2) error($sformatf("%0d jobs saw a private key, expected 2", private_jobs));
    check_banks();
    check_test("private_bit", e);

    // failed loads leave the slot EMPTY and a commit then fails
    e  = errors;
    s0 = serial_next;
    load(0, WANT_INVALID);
    push(0, OP_KEY_COMMIT);
    load(0, WANT_BUS_ERROR);
    push(0, OP_KEY_COMMIT);
    job(0);
    wait_idle();
    if (status_of[s0] != ST_KEY_INVALID || status_of[s0+1] != ST_KEY_INVALID ||
        status_of[s0+2] != ST_BUS_ERROR || status_of[s0+3] != ST_KEY_INVALID ||
        status_of[s0+4] != ST_OK)
      error("failed load statuses");
    check_banks();
    check_test("failed_loads", e);

    // a second commit with nothing staged fails and keeps the key
    e  = errors;
    s0 = serial_next;
    load(2);
    push(2, OP_KEY_COMMIT);
    push(2, OP_KEY_COMMIT);
    job(2);
    wait_idle();
    if (status_of[s0+1] != ST_OK || status_of[s0+2] != ST_KEY_INVALID || status_of[s0+3] != ST_OK)
      error("double commit");
    check_banks();
    check_test("double_commit", e);

    // a slow load holds back neither the jobs nor the commit order
    e = errors;
    ks_latency_min = 3000;
    ks_latency_max = 3000;
    s0 = serial_next;
    load(2);
    job(2, 8);
    job(2, 8);
    job(2, 8);
    push(2, OP_KEY_COMMIT);
    job(2);
    wait_idle();
    ks_latency_min = 20;
    ks_latency_max = 200;
    for (int k = 1; k <= 3; k++) begin
      if (!job_issued.exists(s0 + k) || job_issued[s0+k] >= load_finished[s0])
        error("job held back by a load");
      if (job_key[s0+k] == job_key[s0+5]) error("job before the commit used the new key");
    end
    if (job_key[s0+5] != {s0[23:0], 8'd0}) error("job after the commit did not use the new key");
    check_banks();
    check_test("load_does_not_block_jobs", e);

    // loads of different contexts start oldest first
    e = errors;
    ks_latency_min = 400;
    ks_latency_max = 400;
    load_order.delete();
    load(3);
    load(1);
    load(CONTEXTS - 1);
    load(2);
    wait_idle();
    ks_latency_min = 20;
    ks_latency_max = 200;
    if (load_order.size() != 4 || load_order[0] != 3 || load_order[1] != 1 ||
        load_order[2] != CONTEXTS - 1 || load_order[3] != 2)
      error("loads did not start oldest first");
    check_banks();
    check_test("load_order_across_contexts", e);

    // commit during a running job, then abort: the swapped commit keeps OK
    e  = errors;
    s0 = serial_next;
    job(1, 16);
    load(1);
    push(1, OP_KEY_COMMIT);
    job(1, 200);
    job(1);
    repeat (400) @(posedge clk);
    abort(1);
    push(1, OP_KEY_COMMIT);
    wait_idle();
    if (status_of[s0] != ST_NO_KEY) error("first job should find no key");
    s0 = serial_next;
    load(1);
    push(1, OP_KEY_COMMIT);
    job(1, 250);
    load(1);
    waited = 0;
    while (!status_of.exists(
        s0 + 1
    ) || !job_issued.exists(
        s0 + 2
    ) || !load_finished.exists(
        s0 + 3
    )) begin
      @(posedge clk);
      waited++;
      if (waited > IdleLimit) $fatal(1, "abort_after_swap: load and job not under way");
    end
    c = bank_state[1*8+7] ? 0 : 1;
    push(1, OP_KEY_COMMIT);
    job(1, 2);
    repeat (50) @(posedge clk);
    if (slot_state_of(1, c) != BANK_RETIRED) error("old bank not RETIRED while the job holds it");
    if (status_of.exists(s0 + 2)) error("long job ended too early for the test");
    abort(1);
    job(1);
    wait_idle();
    if (status_of[s0+2] != ST_ABORTED) error("running job not ABORTED");
    if (status_of[s0+3] != ST_OK) error("finished load lost its status");
    if (status_of[s0+4] != ST_OK) error("swapped commit lost its status");
    if (status_of[s0+5] != ST_ABORTED) error("waiting job not ABORTED");
    if (job_key[s0+6] != {s0[23:0] + 24'd3, 8'd0}) error("job after abort did not use the new key");
    check_test("abort_after_swap", e);

    // abort a running load, a waiting job and a waiting commit
    e = errors;
    ks_latency_min = 2000;
    ks_latency_max = 2000;
    s0 = serial_next;
    job(2, 100);
    job(2);
    load(2);
    push(2, OP_KEY_COMMIT);
    repeat (100) @(posedge clk);
    abort(2);
    job(2);
    wait_idle();
    ks_latency_min = 20;
    ks_latency_max = 200;
    if (status_of[s0] != ST_ABORTED || status_of[s0+1] != ST_ABORTED ||
        status_of[s0+2] != ST_ABORTED || status_of[s0+3] != ST_ABORTED || status_of[s0+4] != ST_OK)
      error($sformatf(
            "abort of running load and waiting commands: %0d %0d %0d %0d %0d",
            status_of[s0],
            status_of[s0+1],
            status_of[s0+2],
            status_of[s0+3],
            status_of[s0+4]
            ));
    if (load_finished[s0+2] - load_started[s0+2] > 200) error("aborted load did not stop");
    check_banks();
    check_test("abort_running_load", e);

    // An abort that meets a load just as key setup finishes it with a good
    // key: the key is zeroized and the load completes ABORTED only then.
    e = errors;
    ks_latency_min = 40;
    ks_latency_max = 40;
    late_abort_hits = 0;
    check_abort_cleared = 1;
    for (int d = 0; d < 10; d++) begin
      s0 = serial_next;
      load(1);
      waited = 0;
      while (!load_started.exists(
          s0
      )) begin
        @(posedge clk);
        waited++;
        if (waited > IdleLimit) $fatal(1, "abort_at_load_finish: load %0d not started", d);
      end
      repeat (34 + d) @(posedge clk);
      abort(1);
      wait_idle();
      if (status_of[s0] != ST_ABORTED && status_of[s0] != ST_OK)
        error($sformatf("late abort %0d: load status %0d", d, status_of[s0]));
      check_banks();
    end
    check_abort_cleared = 0;
    ks_latency_min = 20;
    ks_latency_max = 200;
    if (late_abort_hits == 0) error("no abort met a load as it finished");
    check_test("abort_at_load_finish", e);

    // abort of an idle context does nothing; other contexts are untouched
    e  = errors;
    s0 = serial_next;
    job(0, 50);
    abort(5);
    job(0);
    wait_idle();
    if (status_of[s0] != ST_OK || status_of[s0+1] != ST_OK) error("abort touched another context");
    check_banks();
    check_test("abort_idle_context", e);

    // round-robin product grants over every context
    e = errors;
    for (c = 0; c < CONTEXTS; c++) begin
      if (model_active[c] == 0) begin
        load(c);
        push(c, OP_KEY_COMMIT);
      end
    end
    wait_idle();
    for (c = 0; c < CONTEXTS; c++) prod_count[c] = 0;
    seq_latency_max = 3;
    for (c = 0; c < CONTEXTS; c++) job(c, 16);
    wait_idle();
    seq_latency_max = 30;
    for (c = 0; c < CONTEXTS; c++) begin
      if (prod_count[c] != 16) error($sformatf("ctx %0d ran %0d products", c, prod_count[c]));
    end
    check_banks();
    check_test("lane_round_robin", e);

    // a lone context fills every job slot
    e = errors;
    for (c = 0; c < CONTEXTS; c++) seq_most_held[c] = 0;
    seq_latency_max = 60;
    job(3, 24);
    wait_idle();
    seq_latency_max = 30;
    if (seq_most_held[3] != JOB_SLOTS)
      error($sformatf(
            "lone context held %0d slots at most, expected %0d", seq_most_held[3], JOB_SLOTS));
    check_test("lone_context_fills_slots", e);

    // The sequencer takes offers late, so a context's next product is
    // granted while its previous one may still be offered. The sequencer
    // stand-in checks the order of acceptance.
    e = errors;
    seq_ready_percent = 25;
    job(1, 40);
    job(2, 40);
    job(CONTEXTS - 1, 40);
    wait_idle();
    job(2, 60);
    wait_idle();
    seq_ready_percent = 100;
    check_test("program_order_slow_acceptance", e);

    // job slots held empty on request between products of several contexts
    e = errors;
    hold_on = 1;
    hold_grants = 0;
    hold_waits = 0;
    job(0, 40);
    job(1, 40);
    job(CONTEXTS - 1, 40);
    wait_idle();
    hold_on = 0;
    while (job_hold_request != '0) @(posedge clk);
    if (hold_grants < 5) error($sformatf("only %0d holds granted", hold_grants));
    if (hold_waits == 0) error("no hold waited for a busy slot");
    check_test("held_slots", e);

    // slots of one context finish in the same cycle, and every done still
    // reaches that context once
    e = errors;
    seq_finish_together = 1;
    seq_joint_dones = 0;
    job(0, 30);
    wait_idle();
    job(1, 30);
    job(2, 30);
    wait_idle();
    seq_finish_together = 0;
    if (seq_joint_dones == 0) error("no two slots finished in the same cycle");
    for (c = 0; c < CONTEXTS; c++) begin
      if (prod_seen_done[c] != prod_expected_done[c])
        error($sformatf(
              "context %0d saw %0d product dones, the sequencer gave %0d",
              c,
              prod_seen_done[c],
              prod_expected_done[c]
              ));
      if (prod_seen_fail[c] != prod_expected_fail[c])
        error($sformatf(
              "context %0d saw %0d fail bits, the sequencer gave %0d",
              c,
              prod_seen_fail[c],
              prod_expected_fail[c]
              ));
    end
    check_test("done_routing_joint_finish", e);

    // a full completion queue holds every completion back and loses none
    e = errors;
    cpl_ready_percent = 0;
    s0 = serial_next;
    for (int n = 0; n < QUEUE_DEPTH; n++) job(n % CONTEXTS, 2);
    repeat (3000) @(posedge clk);
    if (!cpl_valid) error("no completion offered while the queue is stalled");
    if (outstanding != QUEUE_DEPTH) error($sformatf("%0d outstanding, expected 16", outstanding));
    cpl_ready_percent = 100;
    wait_idle();
    for (int n = 0; n < QUEUE_DEPTH; n++) begin
      if (!status_of.exists(s0 + n) || status_of[s0+n] != ST_OK)
        error("stalled job lost or failed");
    end
    check_test("completion_backpressure", e);

    // random traffic with aborts and completion backpressure
    e = errors;
    cpl_ready_percent = 40;
    seq_ready_percent = 70;
    for (int n = 0; n < 3000; n++) begin
      int r;
      c = $urandom_range(CONTEXTS - 1);
      r = $urandom_range(99);
      if (r < 45) job(c, $urandom_range(6, 1));
      else if (r < 62)
        load(c, ($urandom_range(9) == 0) ? WANT_INVALID : WANT_OK, $urandom_range(1));
      else if (r < 78) push(c, OP_KEY_COMMIT);
      else if (r < 80) push(c, 4'($urandom_range(15)));
      else if (r < 83) abort(c);
      else if (r < 85) load(c, WANT_BUS_ERROR);
      else job(c, 1);
      if (host_list.size() > 20) begin
        waited = 0;
        while (host_list.size() > 4) begin
          @(posedge clk);
          waited++;
          if (waited > IdleLimit) $fatal(1, "random_traffic: commands not taken");
        end
      end
    end
    wait_idle();
    cpl_ready_percent = 100;
    seq_ready_percent = 100;
    check_banks();
    for (c = 0; c < CONTEXTS; c++) begin
      if (pushed[c].size() != 0) error($sformatf("ctx %0d lost completions", c));
      if (prod_seen_done[c] != prod_expected_done[c]) error($sformatf("ctx %0d product dones", c));
      if (prod_seen_fail[c] != prod_expected_fail[c]) error($sformatf("ctx %0d fail bits", c));
    end
    begin
      int histogram[8];
      foreach (histogram[k]) histogram[k] = 0;
      foreach (status_of[k]) histogram[status_of[k]]++;
      $display(
          "statuses OK %0d ABORTED %0d NO_KEY %0d KEY_INVALID %0d BUS_ERROR %0d BAD %0d, grants %0d, withdrawn %0d",
          histogram[ST_OK], histogram[ST_ABORTED], histogram[ST_NO_KEY], histogram[ST_KEY_INVALID],
          histogram[ST_BUS_ERROR], histogram[ST_BAD_COMMAND], grant_count, prod_withdrawn);
      if (prod_withdrawn == 0) error("no product request was withdrawn at an abort");
    end
    check_test("random_traffic", e);

    // reset in mid-traffic, then commands from the first cycle after it
    e = errors;
    for (int n = 0; n < 40; n++) begin
      c = $urandom_range(CONTEXTS - 1);
      case ($urandom_range(
          2
      ))
        0: job(c, 20);
        1: load(c);
        default: push(c, OP_KEY_COMMIT);
      endcase
    end
    repeat (300) @(posedge clk);
    #1 rst_n = 0;
    ready = 0;
    host_list.delete();
    outstanding = 0;
    for (c = 0; c < CONTEXTS; c++) begin
      pushed[c].delete();
      model_active[c] = 0;
      model_staged[c] = 0;
      model_shadow[c] = 1;
    end
    for (int b = 0; b < BANKS; b++) bank_content[b] = 0;
    @(posedge clk);
    for (c = 0; c < CONTEXTS; c++) begin
      if (bank_state[c*8+:8] !== 8'h80) error($sformatf("ctx %0d bank state in reset", c));
    end
    if (cpl_valid || job_valid != 0 || load_valid || zero_valid || job_prg_valid != 0)
      error("request offered in reset");
    @(posedge clk);
    rst_n <= 1;
    s0 = serial_next;
    load(0);
    push(0, OP_KEY_COMMIT);
    job(0);
    job(1);
    repeat (30) @(posedge clk);
    ready = 1;
    wait_idle();
    if (status_of[s0] != ST_OK || status_of[s0+1] != ST_OK || status_of[s0+2] != ST_OK ||
        status_of[s0+3] != ST_NO_KEY)
      error("sequence after reset");
    check_banks();
    check_test("reset_mid_traffic", e);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #200_000_000;
    $display("global timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
