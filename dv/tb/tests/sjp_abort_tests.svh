// Abort tests of loads, a full completion queue, busy neighbours and random traffic, included into tb_sjp_top

localparam int ABORT_START_LIMIT = 400_000;

// Victim of abort_neighbours, shared with its own thread
sjp_cmd neighbour_load;
sjp_cmd neighbour_job;
bit neighbour_done;
realtime neighbour_cut;
longint unsigned neighbour_load_abort_at;
longint unsigned neighbour_load_end_at;
longint unsigned neighbour_job_abort_at;
longint unsigned neighbour_job_end_at;

// Commands of random_abort per context, each with the model state before it
sjp_cmd abort_cmds[16][$];
sjp_context_state abort_before[16][$];
int abort_first[16];
int abort_last[16];
bit abort_has_commit[16];
sjp_cmd abort_word_checks[$];
int abort_events = 0;
int abort_idle_events = 0;
int abort_ended = 0;

function automatic sjp_cmd abort_job(int context_index, sjp_key key);
  return env.make_job(context_index, big_mod(wide_t'(random_big(key.bits)), key.n), key.words());
endfunction

// Words of an aborted job's destination that are neither the fill nor the
// matching result word. Beats sent before the abort may have landed, so a
// partly written result is legal, but nothing else is.
function automatic int aborted_words_wrong(sjp_cmd cmd);
  int wrong = 0;
  for (int i = 0; i < cmd.words; i++) begin
    logic [63:0] word = env.mem.read_word(cmd.dst + 8 * i);
    if (word !== (SENTINEL ^ 64'(i)) && !(cmd.check_result && word === cmd.result[64*i+:64]))
      wrong++;
  end
  return wrong;
endfunction

// Abort in mid-load, after the blob is fetched, with a commit and a job queued behind
task automatic test_abort_load();
  sjp_key old_key = env.key_of(1024);
  sjp_key new_key = env.keys[env.keys.size()-1];
  int c = $urandom % CONTEXTS;
  sjp_context_state saved;
  sjp_cmd load;
  sjp_cmd commit;
  sjp_cmd job;
  sjp_cmd after;
  logic [31:0] bank;
  int slot;
  int waited = 0;
  int keystore_words;
  int cram_words;
  int cram_lanes;
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(c, old_key);
  env.drain(DRAIN_LONG, "old key");
  saved = env.ctx_state[c].copy();
  slot  = int'(saved.shadow_pointer);

  load = env.make_load(c, new_key);
  commit = env.make_commit(c);
  job = env.make_job(c, new_key.sig[1], new_key.words());
  env.mem.watch_reads(load.src, new_key.blob_words());
  env.push_expect_ok(load);
  env.push_expect_ok(commit);
  env.push_expect_ok(job);

  // The last blob beat leaves key setup thousands of cycles of lane work,
  // so the abort written after this BANK read meets the load running.
  while (env.mem.read_watch_beats < new_key.blob_words() && waited < ABORT_START_LIMIT) begin
    wait_cycles(1);
    waited++;
  end
  if (env.mem.read_watch_beats < new_key.blob_words())
    tb_error($sformatf(
             "abort_load: %0d of %0d blob words fetched in %0d cycles",
             env.mem.read_watch_beats,
             new_key.blob_words(),
             ABORT_START_LIMIT
             ));
  env.host.read(REG_BANK_STATE + 12'(4 * c), bank);
  if (slot_state(bank, slot) != BANK_LOADING)
    tb_error($sformatf("abort_load: BANK[%0d] reads 0x%03x before the abort, slot %0d not LOADING",
                       c, bank[8:0], slot));

  // the slot must hold part of the key before the abort, or the zero check proves nothing
  probe_bank(2 * c + slot, keystore_words, cram_words, cram_lanes);
  $display("abort_load: slot %0d holds %0d key store words and %0d constant words in mid-load",
           slot, keystore_words, cram_words);
  if (keystore_words + cram_words == 0)
    tb_error("backdoor probe sees nothing of the loading key, so the zero check is void");
  env.host.write_ok(REG_ABORT, 32'(c));
  load.status_mask = 8'(1 << ST_ABORTED);
  commit.status_mask = 8'(1 << ST_ABORTED);
  job.status_mask = 8'(1 << ST_ABORTED);
  job.check_result = 0;
  env.ctx_state[c] = saved;

  // the slot is EMPTY by the time the load completes
  env.drain_until(load, DRAIN_LONG, "aborted load");
  env.check_reg(REG_BANK_STATE + 12'(4 * c), saved.bank_word(),
                "old key ACTIVE and the aborted slot EMPTY at the load's completion");
  check_bank_zero(2 * c + slot, "aborted load");

  after = env.make_job(c, old_key.sig[0], old_key.words());
  env.push_expect_ok(after);
  env.drain(DRAIN_LONG, "abort_load");
  if (after.observed_status != ST_OK || env.mem.read_big(after.dst, old_key.words()) != old_key.em[0])
    tb_error("job after the aborted load did not run on the old key");
endtask

// Abort after a load has finished, while its completion waits behind a long job of its context
task automatic test_abort_after_load();
  sjp_key old_key = long_key();
  sjp_key new_key = env.key_of(1024);
  int c = 1 % CONTEXTS;
  sjp_cmd running;
  sjp_cmd load;
  sjp_cmd after;
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(c, old_key);
  env.drain(DRAIN_LONG, "old key");

  running = abort_job(c, old_key);
  env.mem.watch_reads(running.src, running.words);
  env.push_expect_ok(running);
  env.wait_operand_read(running, ABORT_START_LIMIT, "abort_after_load");
  load = env.make_load(c, new_key);
  env.push_expect_ok(load);
  wait_bank(c, env.ctx_state[c].bank_word(), DRAIN_LONG, "new key READY beside the running job");
  expect_no_completion("job still running when the load has finished");

  env.host.write_ok(REG_ABORT, 32'(c));
  running.status_mask  = 8'(1 << ST_ABORTED);
  running.check_result = 0;
  env.drain_until(load, DRAIN_LONG, "aborted job and the finished load");
  env.check_reg(REG_BANK_STATE + 12'(4 * c), env.ctx_state[c].bank_word(),
                "READY slot kept through the abort");

  // the kept key commits and signs
  env.push_expect_ok(env.make_commit(c));
  after = env.make_job(c, new_key.sig[1], new_key.words());
  env.push_expect_ok(after);
  env.drain(DRAIN_LONG, "abort_after_load");
  if (after.observed_status != ST_OK || env.mem.read_big(after.dst, new_key.words()) != new_key.em[1])
    tb_error("job after the commit did not run on the kept key");
  env.check_bank(c, 50_000, "new key ACTIVE, old slot zeroized");
endtask

// Abort with the completion queue full
task automatic test_abort_cpl_full();
  sjp_key slow = key_with_e(1024, '1);
  sjp_key quick = key_with_e(1024, 64'd3);
  sjp_key other_key = key_with_e(1024, 64'd5);
  int a = 0;
  int b = 1 % CONTEXTS;
  int c = 2 % CONTEXTS;
  sjp_context_state saved;
  sjp_cmd kept[$];
  sjp_cmd ended[$];
  sjp_cmd first_job;
  sjp_cmd running;
  sjp_cmd after;
  sjp_cmd cmd;
  logic [31:0] status;
  int waited = 0;
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(a, slow);
  env.load_and_commit(b, quick);
  env.load_and_commit(c, other_key);
  env.drain(DRAIN_LONG, "keys");

  // fill the completion queue from three contexts, nothing popped
  for (int i = 0; i < 16; i++) begin
    case (i % 4)
      0: env.push_expect_ok(abort_job(b, quick));
      1: env.push_expect_ok(abort_job(c, other_key));
      2: env.push_expect_ok(env.make(4'd11, a));
      default: env.push_expect_ok(env.make(4'd13, (i % 8 == 3) ? b : c));
    endcase
  end
  do begin
    wait_cycles(50);
    env.host.read(REG_STATUS, status);
    waited += 50;
  end while (status[20:16] != 16 && waited < DRAIN_LONG);
  check_status_counts(0, 16, "completion queue full");

  // A finishes a job and an unknown opcode, starts a long job and queues more
  saved = env.ctx_state[a].copy();
  first_job = abort_job(a, slow);
  running = abort_job(a, slow);
  env.mem.watch_reads(running.src, running.words);
  env.mem.watch_writes(running.dst, running.words);
  env.push_expect_ok(abort_job(b, quick));
  env.push_expect_ok(abort_job(c, other_key));
  env.push_expect_ok(first_job);
  kept.push_back(first_job);
  cmd = env.make(4'd12, a);
  env.push_expect_ok(cmd);
  kept.push_back(cmd);
  env.push_expect_ok(running);
  ended.push_back(running);
  cmd = abort_job(a, slow);
  env.push_expect_ok(cmd);
  ended.push_back(cmd);
  cmd = env.make_commit(a);
  env.push_expect_ok(cmd);
  ended.push_back(cmd);
  cmd = env.make_load(a, quick);
  env.push_expect_ok(cmd);
  ended.push_back(cmd);
  cmd = env.make(4'd14, a);
  env.push_expect_ok(cmd);
  ended.push_back(cmd);
  env.push_expect_ok(abort_job(b, quick));
  env.push_expect_ok(abort_job(c, other_key));
  env.push_expect_ok(env.make(4'd0, b));
  env.push_expect_ok(abort_job(c, other_key));

  // the issue rule does not wait for completion space
  env.wait_operand_read(running, ABORT_START_LIMIT, "abort_cpl_full");
  wait_cycles(1000);
  if (env.mem.read_big(first_job.dst, first_job.words) != first_job.result)
    tb_error("first job of context A had not written its result before the abort");
  if (env.mem.write_watch_data_beats != 0)
    tb_error("running job of context A reached its writeback before the abort");
  check_status_counts(13, 16, "before the abort");

  env.host.write_ok(REG_ABORT, 32'(a));
  foreach (ended[i]) begin
    ended[i].status_mask  = 8'(1 << ST_ABORTED);
    ended[i].check_result = 0;
  end
  env.ctx_state[a] = saved;
  after = abort_job(a, slow);
  env.push_expect_ok(after);
  env.push_expect_ok(abort_job(b, quick));
  wait_cycles(3000);
  check_status_counts(15, 16, "after the abort, queue still full");

  env.drain(DRAIN_LONG, "abort_cpl_full");
  $display("abort_cpl_full: running job sent %0d beats to its destination, %0d with data",
           env.mem.write_watch_log.size(), env.mem.write_watch_data_beats);
  if (env.mem.write_watch_data_beats != 0)
    tb_error($sformatf(
             "aborted running job wrote %0d data beats to its destination",
             env.mem.write_watch_data_beats
             ));
  foreach (kept[i])
    if (kept[i].observed_status == ST_ABORTED)
      tb_error($sformatf("%s: finished before the abort but completed ABORTED", kept[i].describe()
               ));
  if (after.observed_status != ST_OK) tb_error("job pushed after the abort did not complete OK");
  check_status_counts(0, 0, "after drain");
  env.check_reg(REG_CPL_DATA, 0, "completion queue empty");
  env.check_bank(a, 50_000, "ACTIVE kept through the abort");
endtask

// Victim of abort_neighbours: an abort during a key load, then one during writeback
task automatic neighbour_victim(int v, sjp_key load_key, sjp_key job_key);
  sjp_context_state saved = env.ctx_state[v].copy();
  int waited = 0;
  neighbour_load = env.make_load(v, load_key);
  env.mem.watch_reads(neighbour_load.src, load_key.blob_words());
  env.push_expect_ok(neighbour_load);
  while (env.mem.read_watch_beats < 3 && waited < ABORT_START_LIMIT) begin
    wait_cycles(1);
    waited++;
  end
  if (env.mem.read_watch_beats < 3)
    tb_error("neighbours: the victim's load never fetched its blob");
  env.host.write_ok(REG_ABORT, 32'(v));
  neighbour_load_abort_at = cycle;
  neighbour_load.status_mask = 8'(1 << ST_ABORTED);
  env.ctx_state[v] = saved;
  waited = 0;
  while (neighbour_load.observed_status < 0 && waited < DRAIN_LONG) begin
    wait_cycles(1);
    waited++;
  end
  neighbour_load_end_at = cycle;

  // a slow write channel keeps the result in flight for the abort
  env.mem.w_ready_percent = 15;
  neighbour_job = abort_job(v, job_key);
  env.mem.watch_writes(neighbour_job.dst, job_key.words());
  env.push_expect_ok(neighbour_job);
  waited = 0;
  while (env.mem.write_watch_data_beats == 0 && waited < DRAIN_LONG) begin
    wait_cycles(1);
    waited++;
  end
  if (env.mem.write_watch_data_beats == 0) tb_error("neighbours: the victim's job never wrote");
  env.host.write_ok(REG_ABORT, 32'(v));
  neighbour_cut = env.host.last_accept_time;
  neighbour_job_abort_at = cycle;
  neighbour_job.status_mask = 8'(1 << ST_ABORTED);
  neighbour_job.check_result = 0;
  neighbour_job.check_untouched = 0;
  waited = 0;
  while (neighbour_job.observed_status < 0 && waited < DRAIN_LONG) begin
    wait_cycles(1);
    waited++;
  end
  neighbour_job_end_at = cycle;
  env.mem.w_ready_percent = -1;
  neighbour_done = 1;
endtask

// Aborts next to two contexts running jobs back to back
task automatic test_abort_neighbours();
  sjp_key busy_key = env.key_of(1024);
  sjp_key victim_key = key_with_e(1024, 64'd3);
  sjp_key load_key = env.key_of(2048);
  int busy = 2;
  int victim = 2;
  int intervals = 3;
  int products = ladder_products(busy_key.ebits);
  longint unsigned unloaded_at[2][$];
  longint unsigned loaded_at[2][$];
  longint unsigned start;
  longint unsigned loaded_start = 0;
  longint unsigned loaded_end = 0;
  int phase = 0;
  int late = 0;
  int early = 0;
  int blank = 0;
  sjp_cmd after;
  void'($value$plusargs("NEIGHBOUR_INTERVALS=%d", intervals));
  neighbour_done = 0;
  env.wait_ready(READY_LIMIT);
  for (int c = 0; c < busy; c++) env.load_and_commit(c, busy_key);
  env.load_and_commit(victim, victim_key);
  env.drain(DRAIN_LONG, "keys");

  // two identical jobs queued on each busy context, refilled on each completion
  for (int c = 0; c < busy; c++) repeat (2) env.push_expect_ok(abort_job(c, busy_key));
  start = cycle;

  // phase 0 unloaded, 1 with the victim's aborts, 2 done
  while (phase < 2) begin
    logic [31:0] word;
    env.host.read(REG_CPL_DATA, word);
    if (word[31]) begin
      longint unsigned now = cycle;
      int ctx = int'(word[11:8]);
      bit all_done = 1;
      env.host.write_ok(REG_CPL_POP, 0);
      env.sb.completion(word);
      if (ctx < busy && word[15:12] == OP_RSA_PUBLIC) begin
        if (phase == 0) unloaded_at[ctx].push_back(now);
        else loaded_at[ctx].push_back(now);
        env.push_expect_ok(abort_job(ctx, busy_key));
      end
      for (int c = 0; c < busy; c++)
      if ((phase == 0 ? unloaded_at[c].size() : loaded_at[c].size()) < intervals + 1) all_done = 0;
      if (phase == 0 && all_done) begin
        loaded_start = cycle;
        phase = 1;
        fork
          neighbour_victim(victim, load_key, victim_key);
        join_none
      end else if (phase == 1 && all_done && neighbour_done) begin
        loaded_end = now;
        phase = 2;
      end
    end else if (cycle - start > PERF_POLL_LIMIT) begin
      tb_error($sformatf("abort_neighbours: not done after %0d cycles", PERF_POLL_LIMIT));
      break;
    end
  end

  after = abort_job(victim, victim_key);
  env.push_expect_ok(after);
  env.drain(DRAIN_LONG * 2, "abort_neighbours");

  if (phase == 2) begin
    $display("MEASURE abort_neighbours_window_cycles=%0d", loaded_end - loaded_start);
    $display("MEASURE abort_neighbours_load_abort_to_completion_cycles=%0d",
             neighbour_load_end_at - neighbour_load_abort_at);
    $display("MEASURE abort_neighbours_writeback_abort_to_completion_cycles=%0d",
             neighbour_job_end_at - neighbour_job_abort_at);
    for (int c = 0; c < busy; c++) begin
      int  last = unloaded_at[c].size() - 1;
      real unloaded_rate;
      real loaded_rate;
      real ratio;
      unloaded_rate = 1000.0 * real'(last * products) / real'(unloaded_at[c][last] - unloaded_at[c][0]);
      last = loaded_at[c].size() - 1;
      loaded_rate = 1000.0 * real'(last * products) / real'(loaded_at[c][last] - loaded_at[c][0]);
      ratio = loaded_rate / unloaded_rate;
      $display("MEASURE abort_neighbours_ctx%0d_unloaded_products_per_kcycle=%0.3f", c,
               unloaded_rate);
      $display("MEASURE abort_neighbours_ctx%0d_abort_products_per_kcycle=%0.3f", c, loaded_rate);
      $display("MEASURE abort_neighbours_ctx%0d_ratio=%0.3f", c, ratio);
      if (ratio < PERF_RATE_SHARE)
        tb_error($sformatf(
                 "context %0d keeps %0.3f of its unloaded product rate through the aborts, target %0.2f",
                 c,
                 ratio,
                 PERF_RATE_SHARE
                 ));
    end
  end

  // the abort must reach the write channel within 8 cycles (10 ns each)
  foreach (env.mem.write_watch_log[i]) begin
    if (env.mem.write_watch_log[i].strobe == 0) blank++;
    else if (env.mem.write_watch_log[i].presented > neighbour_cut + 80) late++;
    else early++;
  end
  $display("abort_neighbours: %0d result beats before the abort, %0d with strobe 0, %0d late",
           early, blank, late);
  if (late > 0)
    tb_error($sformatf(
             "%0d result beats with data first presented more than 8 cycles after the abort", late
             ));
  if (neighbour_job != null && early >= neighbour_job.words)
    tb_error("the victim's whole result was written before the abort");
  if (after.observed_status != ST_OK) tb_error("victim's job after the aborts did not complete OK");
  check_status_counts(0, 0, "after drain");
  env.check_reg(REG_CPL_DATA, 0, "completion queue empty");
  env.check_bank(victim, 50_000, "victim keeps its ACTIVE key, aborted slot EMPTY");
endtask

// Pushes a random command and records the model state before it
task automatic abort_push(sjp_cmd cmd, output logic [1:0] resp);
  int c = cmd.context_index;
  sjp_context_state prior = env.ctx_state[c].copy();
  env.push(cmd, resp);
  if (resp == RESP_OKAY) begin
    abort_cmds[c].push_back(cmd);
    abort_before[c].push_back(prior);
  end
endtask

// Aborts context c. Every pending command may end ABORTED or keep its
// status, because the host cannot see whether it finished before the write;
// the order rules are checked once all of them have completed.
task automatic abort_context(int c);
  int first = -1;
  foreach (abort_cmds[c][k]) begin
    if (abort_cmds[c][k].observed_status < 0) begin
      first = k;
      break;
    end
  end
  abort_has_commit[c] = 0;
  if (first >= 0) begin
    for (int k = first; k < abort_cmds[c].size(); k++) begin
      sjp_cmd cmd = abort_cmds[c][k];
      cmd.status_mask |= 8'(1 << ST_ABORTED);
      if (cmd.opcode == OP_KEY_COMMIT) abort_has_commit[c] = 1;
      if (cmd.opcode == OP_RSA_PUBLIC || cmd.opcode == OP_RSA_PRIVATE) begin
        if (cmd.status_mask[ST_OK]) cmd.check_untouched = 0;
        abort_word_checks.push_back(cmd);
      end
    end
    abort_first[c] = first;
    abort_last[c]  = abort_cmds[c].size();
  end else abort_idle_events++;

  // the field is taken modulo CONTEXTS
  env.host.write_ok(REG_ABORT, 32'(c + CONTEXTS * ($urandom % (16 / CONTEXTS))));
  abort_events++;
endtask

// Once every command pending at the abort of c has completed, checks the
// order rules and rebuilds the model of c from what was observed
task automatic resolve_abort(int c);
  sjp_context_state state;
  sjp_key candidate;
  bit unsure = 0;
  bit job_ended = 0;
  bit load_ended = 0;
  bit commit_ended = 0;
  if (abort_first[c] < 0) return;
  for (int k = abort_first[c]; k < abort_last[c]; k++)
    if (abort_cmds[c][k].observed_status < 0) return;

  state = abort_before[c][abort_first[c]].copy();
  for (int k = abort_first[c]; k < abort_last[c]; k++) begin
    sjp_cmd cmd = abort_cmds[c][k];
    bit aborted = (cmd.observed_status == ST_ABORTED);
    if (aborted) abort_ended++;
    case (cmd.opcode)
      OP_KEY_LOAD: begin
        if ((load_ended || commit_ended) && !aborted)
          tb_error($sformatf(
                   "%s: completed %s after an earlier load or commit was aborted",
                   cmd.describe(),
                   status_name(
                       cmd.observed_status
                   )
                   ));
        if (aborted) begin
          // a started load zeroizes its slot and a waiting one leaves it alone
          load_ended = 1;
          candidate = state.staged;
          unsure = (candidate != null);
        end else begin
          state.staged = (cmd.observed_status == ST_OK) ? cmd.key : null;
          unsure = 0;
        end
      end
      OP_KEY_COMMIT: begin
        if ((load_ended || commit_ended) && !aborted)
          tb_error($sformatf(
                   "%s: completed %s after an earlier load or commit was aborted",
                   cmd.describe(),
                   status_name(
                       cmd.observed_status
                   )
                   ));
        if (aborted) commit_ended = 1;
        else if (cmd.observed_status == ST_OK) begin
          if (state.staged == null)
            tb_error($sformatf("%s: swapped without a READY slot", cmd.describe()));
          state.active = state.staged;
          state.staged = null;
          state.shadow_pointer = !state.shadow_pointer;
        end
      end
      default: begin
        // jobs issue one at a time in push order, so none finishes after an ended one
        if ((job_ended || commit_ended) && !aborted)
          tb_error($sformatf(
                   "%s: completed %s after an earlier job or commit was aborted",
                   cmd.describe(),
                   status_name(
                       cmd.observed_status
                   )
                   ));
        if (aborted) job_ended = 1;
      end
    endcase
  end

  if (unsure) begin
    logic [31:0] value;
    logic [2:0] shadow_state;
    int waited = 0;
    forever begin
      env.host.read(REG_BANK_STATE + 12'(4 * c), value);
      shadow_state = state.shadow_pointer ? value[6:4] : value[2:0];
      if (shadow_state == BANK_READY || shadow_state == BANK_EMPTY) break;
      wait_cycles(20);
      waited += 24;
      if (waited > 100_000) begin
        tb_error($sformatf("random_abort: BANK[%0d] 0x%03x does not settle", c, value[8:0]));
        break;
      end
    end
    state.staged = (shadow_state == BANK_READY) ? candidate : null;
  end
  env.ctx_state[c] = state;

  // jobs pushed while c waited change no state, so their snapshots take the rebuilt one
  for (int k = abort_last[c]; k < abort_before[c].size(); k++) abort_before[c][k] = state.copy();
  abort_first[c] = -1;
endtask

task automatic resolve_aborts();
  for (int c = 0; c < CONTEXTS; c++) resolve_abort(c);
endtask

// Random traffic like the random test, with aborts of random contexts
task automatic test_random_abort();
  int count = 40;
  int abort_percent = 15;
  int stalls = 0;
  sjp_cmd_gen gen = new(CONTEXTS);
  traffic_stop = 0;
  void'($value$plusargs("RANDOM_COUNT=%d", count));
  void'($value$plusargs("ABORT_PERCENT=%d", abort_percent));
  abort_word_checks.delete();
  abort_events = 0;
  abort_idle_events = 0;
  abort_ended = 0;
  for (int c = 0; c < 16; c++) begin
    abort_cmds[c].delete();
    abort_before[c].delete();
    abort_first[c] = -1;
    abort_has_commit[c] = 0;
  end
  env.mem.ready_percent = 50;
  env.mem.valid_percent = 60;
  env.mem.b_delay_max   = 8;
  env.wait_ready(READY_LIMIT);
  for (int c = 0; c < CONTEXTS && c < 8; c += 2) env.load_and_commit(c, env.keys[(c/2)%2]);

  // the keys are in place before any abort, because only traffic is recorded
  env.drain(DRAIN_LONG, "keys");
  fork
    drain_loop();
  join_none

  for (int i = 0; i < count; i++) begin
    sjp_cmd cmd;
    logic [1:0] resp;
    sjp_key key;
    sjp_key active;
    big_t operand;
    int words;
    int c;
    resolve_aborts();
    if (!gen.randomize()) tb_error("randomize failed");
    c   = gen.context_index;

    // mostly 1,024-bit keys, the other sizes now and then
    key = (gen.key_pick < 10) ? env.keys[0] : env.keys[gen.key_pick%env.keys.size()];

    // context 0 is never aborted, so that results beside the aborts are compared
    if (c != 0 && ($urandom % 100) < abort_percent) begin
      if (abort_first[c] < 0) abort_context(c);
      wait_cycles(gen.gap);
      continue;
    end

    // a context waiting on its abort takes only jobs, and only when no
    // commit was pending, so that its ACTIVE key is certain
    if (abort_first[c] >= 0 && (abort_has_commit[c] || gen.kind != 0)) begin
      if (++stalls > 50 * count) begin
        tb_error("random_abort: aborted contexts never settle");
        break;
      end
      i--;
      wait_cycles(50);
      continue;
    end

    active = env.ctx_state[c].active;
    if (gen.kind == 0) traffic_operand(active, key, gen.input_kind, operand, words);
    case (gen.kind)
      0: cmd = env.make_job(c, operand, words);
      1: cmd = env.make_load(c, key);
      2: begin
        sjp_key broken = key.copy("random bad key");
        case (gen.bad_pick)
          0: broken.n = key.n - 1;
          1: broken.r2 = big_mod(wide_t'(key.r2 + 1), key.n);
          2: broken.ebits = 65;
          3: broken.header_bits = key.bits + 64;
          4: broken = key.marked_private("random bad key");
          default: broken.r2 = key.n;
        endcase
        cmd = env.make_load(c, broken);
      end
      3: cmd = env.make_commit(c);
      default: cmd = env.make(4'(5 + gen.bad_pick), c);
    endcase
    abort_push(cmd, resp);
    if (resp == RESP_SLVERR) begin
      env.host.write_ok(REG_ERROR, 1);
      i--;
      wait_cycles(200);
    end else if (resp != RESP_OKAY) break;
    wait_cycles(gen.gap);
  end

  for (int waited = 0; env.sb.outstanding > 0; waited += 100) begin
    if (waited > DRAIN_LONG * 4) begin
      tb_error($sformatf("random_abort: %0d commands still outstanding", env.sb.outstanding));
      env.sb.report_left();
      env.sb.clear();
      break;
    end
    resolve_aborts();
    wait_cycles(100);
  end
  traffic_stop = 1;
  wait_cycles(200);
  resolve_aborts();
  for (int c = 0; c < CONTEXTS; c++)
    if (abort_first[c] >= 0)
      tb_error($sformatf("random_abort: abort of context %0d unresolved", c));

  foreach (abort_word_checks[i]) begin
    sjp_cmd cmd = abort_word_checks[i];
    int wrong;
    if (cmd.observed_status != ST_ABORTED) continue;
    wrong = aborted_words_wrong(cmd);
    if (wrong > 0)
      tb_error($sformatf(
               "%s: ABORTED with %0d destination words that are neither fill nor result",
               cmd.describe(),
               wrong
               ));
  end
  env.mem.restore_speed();
  $display(
      "random_abort: %0d aborts (%0d of idle contexts), %0d commands ABORTED, %0d completions checked, %0d refused pushes",
      abort_events, abort_idle_events, abort_ended, env.sb.checked, env.overflow_count);
  if (abort_ended == 0)
    tb_error("random_abort: no command was aborted, so the rules went untested");
  if (env.sb.compared == 0) tb_error("random_abort: no job result was compared");
  check_status_counts(0, 0, "after drain");
  env.check_reg(REG_CPL_DATA, 0, "completion queue empty");
  for (int c = 0; c < CONTEXTS; c++)
    env.check_bank(c, 100_000, $sformatf("random_abort: context %0d", c));
endtask
