// Working memory left behind by private loads and jobs, included into tb_sjp_top

localparam int RESIDUE_CONTEXT = 1;

// Checks the words a private job of context c may have used, after its completion
task automatic residue_check_job(int c, string what);
  int words[RESIDUE_KINDS];
  residue_job_words(c, words);
  foreach (words[k])
    if (words[k] != 0)
      tb_error($sformatf("%s: %0d non-zero words in %s at the completion", what, words[k],
                         residue_kind_name(k)));
endtask

// Checks the words a private load may have used, after its completion
task automatic residue_check_load(string what);
  int words[RESIDUE_KINDS];
  residue_load_words(words);
  foreach (words[k])
    if (words[k] != 0)
      tb_error($sformatf("%s: %0d non-zero words in %s at the completion", what, words[k],
                         residue_kind_name(k)));
endtask

// Sum of the non-zero words a probe sees, to show that it reads live data
function automatic int residue_total(int words[RESIDUE_KINDS]);
  int total = 0;
  foreach (words[k]) total += words[k];
  return total;
endfunction

// Waits until the given command's operand or blob words have been read, then
// a little longer, so that lane work is under way
task automatic residue_wait_running(sjp_cmd cmd, int words, int extra, string what);
  int waited = 0;
  while (env.mem.read_watch_beats < words && waited < DRAIN_LONG) begin
    wait_cycles(10);
    waited += 10;
  end
  if (env.mem.read_watch_beats < words)
    tb_error($sformatf("%s: only %0d of %0d words read", what, env.mem.read_watch_beats, words));
  wait_cycles(extra);
  if (cmd.observed_status >= 0) tb_error($sformatf("%s: completed before the probe", what));
endtask

task automatic residue_load(int c, sjp_key key, int expected, string what);
  sjp_cmd load = env.make_load(c, key);
  if (expected >= 0) load.status_mask = 8'(1 << expected);
  env.push_expect_ok(load);
  env.drain_until(load, DRAIN_LONG, what);
  residue_check_load(what);
endtask

task automatic residue_job(int c, sjp_cmd job, string what);
  env.push_expect_ok(job);
  env.drain_until(job, DRAIN_LONG + private_limit(1024), what);
  residue_check_job(c, what);
endtask

// Every ending of a private load and a private job, one at a time on an idle block
task automatic test_private_residues();
  sjp_key good = private_key_of(1024);
  sjp_key bad_dp = good.copy("private 1024, dp corrupted");
  sjp_key bad_qinv = good.copy("private 1024, qinv not the inverse");
  int c = RESIDUE_CONTEXT % CONTEXTS;
  int words[RESIDUE_KINDS];
  sjp_context_state saved;
  sjp_cmd load;
  sjp_cmd job;
  bad_dp.dp = good.dp ^ (big_t'(1) << 7);
  bad_qinv.qinv = env.model.reduce(good.qinv + 1, good.p);
  env.wait_ready(READY_LIMIT);

  // load OK, with the setup words seen live in mid-load
  load = env.make_load(c, good);
  env.mem.watch_reads(load.src, good.blob_words());
  env.push_expect_ok(load);
  residue_wait_running(load, good.blob_words(), 200, "private load");
  residue_load_words(words);
  if (residue_total(words) == 0)
    tb_error("the probe sees no setup word in mid-load, so the load checks are void");
  env.drain_until(load, DRAIN_LONG, "private load");
  residue_check_load("private load OK");
  env.push_expect_ok(env.make_commit(c));
  env.drain(DRAIN_SHORT, "commit");

  // job OK, with the context's words seen live in mid-ladder
  job = env.make_signing_job(c, good, 0);
  env.mem.watch_reads(job.src, job.words);
  env.push_expect_ok(job);
  env.track_signature(job);
  residue_wait_running(job, job.words, 5000, "private job");
  residue_job_words(c, words);
  if (residue_total(words) == 0)
    tb_error("the probe sees no working word in mid-ladder, so the job checks are void");
  env.drain_until(job, DRAIN_LONG + private_limit(1024), "private job");
  residue_check_job(c, "private job OK");

  // job BUS_ERROR on its result write
  job = env.make_private_job(c, env.model.random_below(good.n), good.words());
  job.status_mask = 8'(1 << ST_BUS_ERROR);
  job.check_untouched = 0;
  env.mem.add_error(job.dst + 8 * 9, job.dst + 8 * 9 + 7, 0, 1);
  residue_job(c, job, "private job BUS_ERROR");
  env.mem.clear_errors();

  // job ABORTED in mid-ladder
  job = env.make_private_job(c, env.model.random_below(good.n), good.words());
  env.mem.watch_reads(job.src, job.words);
  env.push_expect_ok(job);
  residue_wait_running(job, job.words, 5000, "private job to abort");
  env.host.write_ok(REG_ABORT, 32'(c));
  job.status_mask  = 8'(1 << ST_ABORTED);
  job.check_result = 0;
  env.drain_until(job, DRAIN_LONG, "aborted private job");
  residue_check_job(c, "private job ABORTED");

  // load KEY_INVALID, which fails after the primes' setup
  residue_load(c, bad_qinv, -1, "private load KEY_INVALID");

  // load BUS_ERROR on the last blob word
  load = env.make_load(c, good);
  load.status_mask = 8'(1 << ST_BUS_ERROR);
  env.mem.add_error(load.src + 8 * (good.blob_words() - 1), load.src + 8 * good.blob_words() - 1,
                    1, 0);
  env.push_expect_ok(load);
  env.drain_until(load, DRAIN_LONG, "private load BUS_ERROR");
  residue_check_load("private load BUS_ERROR");
  env.mem.clear_errors();

  // load ABORTED after its blob is fetched
  saved = env.ctx_state[c].copy();
  load  = env.make_load(c, good);
  env.mem.watch_reads(load.src, good.blob_words());
  env.push_expect_ok(load);
  residue_wait_running(load, good.blob_words(), 200, "private load to abort");
  env.host.write_ok(REG_ABORT, 32'(c));
  load.status_mask = 8'(1 << ST_ABORTED);
  env.ctx_state[c] = saved;
  env.drain_until(load, DRAIN_LONG, "aborted private load");
  residue_check_load("private load ABORTED");

  // job VERIFY_FAIL on a wrong dp
  env.load_and_commit(c, bad_dp);
  env.drain(DRAIN_LONG, "wrong dp");
  residue_check_load("private load OK with a wrong dp");
  job = env.make_private_job(c, env.model.random_below(good.n), good.words());
  env.push_expect_ok(job);
  if (job.status_mask != 8'(1 << ST_VERIFY_FAIL))
    tb_error("the model does not expect VERIFY_FAIL from the wrong dp");
  env.drain_until(job, DRAIN_LONG + private_limit(1024), "private job VERIFY_FAIL");
  residue_check_job(c, "private job VERIFY_FAIL");

  env.drain(DRAIN_LONG, "private_residues");
  env.check_signatures();
endtask

// The job slots' temporaries after a private job, alone on the block
task automatic test_slot_residues();
  sjp_key good = private_key_of(1024);
  int c = RESIDUE_CONTEXT % CONTEXTS;
  int words[RESIDUE_KINDS];
  sjp_cmd job;
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(c, good);
  env.drain(DRAIN_LONG, "key");
  job = env.make_signing_job(c, good, 1);
  env.mem.watch_reads(job.src, job.words);
  env.push_expect_ok(job);
  env.track_signature(job);
  residue_wait_running(job, job.words, 5000, "private job");
  residue_slot_words(words);
  if (residue_total(words) == 0)
    tb_error("the probe sees no job slot word in mid-ladder, so the check is void");
  env.drain_until(job, DRAIN_LONG + private_limit(1024), "private job");
  residue_slot_words(words);
  foreach (words[k])
    if (words[k] != 0)
      tb_error($sformatf("%0d non-zero words in %s at the private job's completion", words[k],
                         residue_kind_name(k)));
  env.check_signatures();
endtask

// Reset in mid-ladder of a private job, then every working word is zero once READY is set
task automatic test_reset_residues();
  sjp_key good = private_key_of(1024);
  int c = RESIDUE_CONTEXT % CONTEXTS;
  int words[RESIDUE_KINDS];
  int wram_words;
  int rs_words;
  int keystore_words;
  logic [31:0] status;
  int waited = 0;
  sjp_cmd job;
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(c, good);
  env.drain(DRAIN_LONG, "key");
  job = env.make_private_job(c, env.model.random_below(good.n), good.words());
  env.mem.watch_reads(job.src, job.words);
  env.push_expect_ok(job);
  residue_wait_running(job, job.words, 5000, "private job before the reset");
  residue_job_words(c, words);
  wram_nonzero_all(wram_words);
  if (residue_total(words) == 0 || wram_words == 0)
    tb_error("the probe sees no working word in mid-ladder, so the reset check is void");

  apply_reset();
  forever begin
    env.host.read(REG_STATUS, status);
    if (status[0]) break;
    waited += 4;
    if (waited > READY_LIMIT) begin
      tb_error("READY not set after the reset");
      break;
    end
  end
  wram_nonzero_all(wram_words);
  rs_words = rs_nonzero_words(0, RS_DEPTH);
  keystore_words = keystore_range_nonzero(0, KS_DEPTH);
  if (wram_words != 0)
    tb_error($sformatf("%0d working RAM words non-zero when READY is first read 1", wram_words));
  if (rs_words != 0)
    tb_error($sformatf("%0d redundant store entries non-zero when READY is first read 1", rs_words));
  if (keystore_words != 0)
    tb_error($sformatf("%0d key store words non-zero when READY is first read 1", keystore_words));
  residue_slot_words(words);
  if (words[8] != 0)
    tb_error($sformatf("%0d job slot script register words non-zero when READY is first read 1",
                       words[8]));
endtask

// Job slot words at a completion, against the count from before the job
task automatic slot_check_after(string what, int earlier[RESIDUE_KINDS]);
  int words[RESIDUE_KINDS];
  residue_slot_words(words);
  foreach (words[k])
    if (words[k] != 0)
      tb_error($sformatf("%s: %0d non-zero words in %s at the completion (%0d before the job)",
                         what, words[k], residue_kind_name(k), earlier[k]));
endtask

// Temporaries left by the case before have failed it already. A reset clears
// the working RAM that holds them, so we reset and load the key again to judge
// each ending on its own.
task automatic slot_case_start(int c, sjp_key key, string what, output int earlier[RESIDUE_KINDS]);
  residue_slot_words(earlier);
  if (earlier[7] == 0) return;
  $display("%s: %0d job slot temporaries left from the case before, reset first", what,
           earlier[7]);
  apply_reset();
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(c, key);
  env.drain(DRAIN_LONG, {what, ", key after the reset"});
  residue_slot_words(earlier);
endtask

// The job slots after every ending of a private job other than OK, alone on the block
task automatic test_slot_residue_endings();
  sjp_key good = private_key_of(1024);
  sjp_key bad_dp = good.copy("private 1024, dp corrupted");
  int c = RESIDUE_CONTEXT % CONTEXTS;
  int earlier[RESIDUE_KINDS];
  int words[RESIDUE_KINDS];
  sjp_cmd job;
  bad_dp.dp = good.dp ^ (big_t'(1) << 7);
  env.wait_ready(READY_LIMIT);
  residue_slot_words(words);
  $display("job slots at READY: %0d temporaries, %0d script register words", words[7], words[8]);
  env.load_and_commit(c, good);
  env.drain(DRAIN_LONG, "key");
  residue_slot_words(words);
  $display("job slots after the key load: %0d temporaries, %0d script register words", words[7],
           words[8]);

  // INPUT_RANGE, the input equal to N
  slot_case_start(c, good, "private job INPUT_RANGE", earlier);
  job = env.make_private_job(c, good.n, good.words());
  env.push_expect_ok(job);
  env.drain_until(job, DRAIN_LONG, "private job INPUT_RANGE");
  slot_check_after("private job INPUT_RANGE", earlier);

  // BUS_ERROR on the last operand word
  slot_case_start(c, good, "private job BUS_ERROR on its operand", earlier);
  job = env.make_private_job(c, env.model.random_below(good.n), good.words());
  job.status_mask = 8'(1 << ST_BUS_ERROR);
  job.check_untouched = 0;
  env.mem.add_error(job.src + 8 * (job.words - 1), job.src + 8 * job.words - 1, 1, 0);
  env.push_expect_ok(job);
  env.drain_until(job, DRAIN_LONG, "private job BUS_ERROR on its operand");
  env.mem.clear_errors();
  slot_check_after("private job BUS_ERROR on its operand", earlier);

  // BUS_ERROR on a result write, after the verify step
  slot_case_start(c, good, "private job BUS_ERROR on its result", earlier);
  job = env.make_private_job(c, env.model.random_below(good.n), good.words());
  job.status_mask = 8'(1 << ST_BUS_ERROR);
  job.check_untouched = 0;
  env.mem.add_error(job.dst + 8 * 9, job.dst + 8 * 9 + 7, 0, 1);
  env.push_expect_ok(job);
  env.drain_until(job, DRAIN_LONG + private_limit(1024), "private job BUS_ERROR on its result");
  env.mem.clear_errors();
  slot_check_after("private job BUS_ERROR on its result", earlier);

  // ABORTED in mid-ladder, with the slot words seen live before the abort
  slot_case_start(c, good, "private job ABORTED", earlier);
  job = env.make_private_job(c, env.model.random_below(good.n), good.words());
  env.mem.watch_reads(job.src, job.words);
  env.push_expect_ok(job);
  residue_wait_running(job, job.words, 5000, "private job to abort");
  residue_slot_words(words);
  if (residue_total(words) == 0)
    tb_error("the probe sees no job slot word in mid-ladder, so the checks are void");
  env.host.write_ok(REG_ABORT, 32'(c));
  job.status_mask  = 8'(1 << ST_ABORTED);
  job.check_result = 0;
  env.drain_until(job, DRAIN_LONG, "private job ABORTED");
  slot_check_after("private job ABORTED", earlier);

  // VERIFY_FAIL on a wrong dp
  env.load_and_commit(c, bad_dp);
  env.drain(DRAIN_LONG, "wrong dp");
  slot_case_start(c, bad_dp, "private job VERIFY_FAIL", earlier);
  job = env.make_private_job(c, env.model.random_below(good.n), good.words());
  env.push_expect_ok(job);
  if (job.status_mask != 8'(1 << ST_VERIFY_FAIL))
    tb_error("the model does not expect VERIFY_FAIL from the wrong dp");
  env.drain_until(job, DRAIN_LONG + private_limit(1024), "private job VERIFY_FAIL");
  slot_check_after("private job VERIFY_FAIL", earlier);
  env.drain(DRAIN_LONG, "slot_residue_endings");
endtask

// A context streaming RSA_PUBLIC jobs beside another context's private
// jobs, which hold job slots for their clears at every end
task automatic test_private_neighbour();
  sjp_key signing_key = private_key_of(1024);
  sjp_key public_key = env.key_of(1024);
  int signer = RESIDUE_CONTEXT % CONTEXTS;
  int streamer = (signer + 1) % CONTEXTS;
  int private_jobs = 3;
  int intervals = 3;
  int products = ladder_products(public_key.ebits);
  int pushed = 0;
  int phase = 0;
  longint unsigned unloaded_at[$];
  longint unsigned loaded_at[$];
  longint unsigned ends_at[$];
  longint unsigned start;
  real unloaded_interval;
  real unloaded_rate;
  real loaded_rate;
  real ratio;
  real worst_end_ratio = 0.0;
  int last;
  void'($value$plusargs("NEIGHBOUR_JOBS=%d", private_jobs));
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(signer, signing_key);
  env.load_and_commit(streamer, public_key);
  env.drain(DRAIN_LONG, "keys");

  // two public jobs queued, refilled on each completion
  repeat (2)
  env.push_expect_ok(env.make_job(streamer, perf_operand(public_key), public_key.words()));
  start = cycle;

  // phase 0 the streamer alone, 1 beside the private jobs, 2 done
  while (phase < 2) begin
    logic [31:0] word;
    env.host.read(REG_CPL_DATA, word);
    if (word[31]) begin
      longint unsigned now = cycle;
      int ctx = int'(word[11:8]);
      int opcode = int'(word[15:12]);
      env.host.write_ok(REG_CPL_POP, 0);
      env.sb.completion(word);
      if (ctx == streamer && opcode == OP_RSA_PUBLIC) begin
        if (phase == 0) unloaded_at.push_back(now);
        else loaded_at.push_back(now);
        env.push_expect_ok(env.make_job(streamer, perf_operand(public_key), public_key.words()));
      end else if (ctx == signer && opcode == OP_RSA_PRIVATE) begin
        ends_at.push_back(now);
        if (pushed < private_jobs) begin
          env.push_signing_job(signer, signing_key, pushed % 2);
          pushed++;
        end
      end

      if (phase == 0 && unloaded_at.size() > intervals) begin
        repeat (2) begin
          env.push_signing_job(signer, signing_key, pushed % 2);
          pushed++;
        end
        phase = 1;
      end else if (phase == 1 && ends_at.size() == private_jobs && loaded_at.size() > 1 &&
                   loaded_at[loaded_at.size()-1] > ends_at[private_jobs-1]) begin
        phase = 2;
      end
    end else if (cycle - start > PERF_POLL_LIMIT) begin
      tb_error($sformatf("private_neighbour: not done after %0d cycles", PERF_POLL_LIMIT));
      break;
    end
  end
  env.drain(DRAIN_LONG, "private_neighbour");
  env.check_signatures();
  if (phase < 2) return;

  // rates in products per thousand cycles, over the window and at each private job's end
  last = unloaded_at.size() - 1;
  unloaded_interval = real'(unloaded_at[last] - unloaded_at[0]) / real'(last);
  unloaded_rate = 1000.0 * real'(products) / unloaded_interval;
  last = loaded_at.size() - 1;
  loaded_rate = 1000.0 * real'(last * products) / real'(loaded_at[last] - loaded_at[0]);
  ratio = loaded_rate / unloaded_rate;
  $display("MEASURE private_neighbour_window_cycles=%0d (%0d private jobs)",
           loaded_at[last] - loaded_at[0], private_jobs);
  $display("MEASURE private_neighbour_unloaded_products_per_kcycle=%0.3f", unloaded_rate);
  $display("MEASURE private_neighbour_loaded_products_per_kcycle=%0.3f", loaded_rate);
  $display("MEASURE private_neighbour_ratio=%0.3f", ratio);
  if (ratio < PERF_RATE_SHARE)
    tb_error($sformatf(
             "the streamer keeps %0.3f of its unloaded product rate beside the private jobs, target %0.2f",
             ratio,
             PERF_RATE_SHARE
             ));

  // the streamer's job intervals that meet each private job's end
  foreach (ends_at[e]) begin
    for (int i = 1; i <= last; i++) begin
      real share;
      bit holds_end = loaded_at[i-1] < ends_at[e] && ends_at[e] <= loaded_at[i];
      bit before_end = i < last && loaded_at[i] < ends_at[e] && ends_at[e] <= loaded_at[i+1];
      if (!holds_end && !before_end) continue;
      share = unloaded_interval / real'(loaded_at[i] - loaded_at[i-1]);
      if (worst_end_ratio == 0.0 || share < worst_end_ratio) worst_end_ratio = share;
      if (share < PERF_RATE_SHARE)
        tb_error($sformatf(
                 "the streamer's job ending at cycle %0d, next to the end of private job %0d, took %0d cycles against %0.0f unloaded",
                 loaded_at[i],
                 e,
                 loaded_at[i] - loaded_at[i-1],
                 unloaded_interval
                 ));
    end
  end
  $display("MEASURE private_neighbour_worst_end_interval_ratio=%0.3f", worst_end_ratio);
endtask

// Every residue the probes reach after a reset, when READY is first read 1
task automatic reset_residue_check(string what, sjp_key key);
  int wram_words;
  int rs_words;
  int keystore_words;
  int bank_words;
  int bank_lanes;
  int constant_words = 0;
  int constant_banks = 0;
  logic [31:0] registers[SCRIPT_REGISTERS];
  wram_nonzero_all(wram_words);
  rs_words = rs_nonzero_words(0, RS_DEPTH);
  keystore_words = keystore_range_nonzero(0, KS_DEPTH);
  if (wram_words != 0)
    tb_error($sformatf("%s: %0d working RAM words non-zero at READY", what, wram_words));
  if (rs_words != 0)
    tb_error($sformatf("%s: %0d redundant store entries non-zero at READY", what, rs_words));
  if (keystore_words != 0)
    tb_error($sformatf("%s: %0d key store words non-zero at READY", what, keystore_words));
  for (int bank = 0; bank < 2 * CONTEXTS; bank++) begin
    probe_bank(bank, keystore_words, bank_words, bank_lanes);
    if (bank_lanes != 0) begin
      constant_words += bank_words;
      constant_banks++;
    end
  end
  if (constant_banks != 0)
    tb_error($sformatf("%s: %0d constant RAM words non-zero in %0d banks at READY", what,
                       constant_words, constant_banks));

  // script registers of the three job slots and the service slot
  for (int slot = 0; slot < SLOTS; slot++) begin
    string held = "";
    script_registers(slot, registers);
    foreach (registers[i]) begin
      string source = "";
      if (registers[i] === '0) continue;
      if (key != null && registers[i] === key.p[31:0]) source = ", p mod 2^32";
      else if (key != null && registers[i] === key.q[31:0]) source = ", q mod 2^32";
      else if (key != null && registers[i] === key.n[31:0]) source = ", N mod 2^32";
      held = {held, $sformatf(" %s=0x%08x%s", script_register_name(i), registers[i], source)};
    end
    if (held != "")
      tb_error($sformatf("%s: %s slot %0d script registers non-zero at READY:%s", what,
                         (slot == SLOTS - 1) ? "service" : "job", slot, held));
  end
  for (int c = 0; c < CONTEXTS; c++)
    env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h100, $sformatf("%s: BANK[%0d]", what, c));
endtask

// Resets and polls STATUS until READY is read 1
task automatic reset_until_ready(string what);
  logic [31:0] status;
  int waited = 0;
  apply_reset();
  forever begin
    env.host.read(REG_STATUS, status);
    if (status[0]) break;
    waited += 4;
    if (waited > READY_LIMIT) begin
      tb_error($sformatf("%s: READY not set after the reset", what));
      break;
    end
  end
endtask

// Reset at three points of a private KEY_LOAD (fetching, converting, late in
// its checks), then every working word, bank and slot script must be zero at
// READY, and a load and a job after the last reset must work
task automatic test_reset_mid_load();
  sjp_key key = private_key_of(1024);
  int c = RESIDUE_CONTEXT % CONTEXTS;
  int convert_delay = 30;
  int check_percent = 85;
  int words[RESIDUE_KINDS];
  longint unsigned fetch_cycles;
  longint unsigned load_cycles;
  longint unsigned start;
  longint unsigned finish;
  longint unsigned point[3];
  string point_name[3] = '{"early, fetching its blob", "converting", "late, in its checks"};
  sjp_cmd load;
  sjp_cmd job;
  if (key == null) return;
  void'($value$plusargs("RESET_CONVERT_DELAY=%d", convert_delay));
  void'($value$plusargs("RESET_CHECK_PERCENT=%d", check_percent));
  env.wait_ready(READY_LIMIT);

  // the state a reset leaves with no load behind it
  $display("reset_mid_load: at the first READY the job slots hold %0d and the service slot %0d non-zero script words",
           script_nonzero(0) + script_nonzero(1) + script_nonzero(2), script_nonzero(3));

  // one load alone gives the end of its fetch and its length
  load = env.make_load(c, key);
  env.mem.watch_reads(load.src, key.blob_words());
  env.push_expect_ok(load);
  start = cycle;
  while (env.mem.read_watch_beats < key.blob_words() && cycle - start < DRAIN_SHORT) wait_cycles(1);
  fetch_cycles = cycle - start;
  perf_wait(load, start, finish);
  load_cycles = finish - start;
  env.drain(DRAIN_SHORT, "first load");
  if (load.observed_status != ST_OK) begin
    tb_error("the private key does not load on an idle block, so the reset points are void");
    return;
  end
  point[0] = 0;
  point[1] = fetch_cycles + longint'(convert_delay);
  point[2] = load_cycles * longint'(check_percent) / 100;
  $display("MEASURE reset_mid_load_fetch_cycles=%0d", fetch_cycles);
  $display("MEASURE reset_mid_load_load_cycles=%0d", load_cycles);
  if (point[2] <= point[1]) tb_error("the late reset point is not after the converting one");

  // the first load left its key READY, so a reset gives every point the same start
  reset_until_ready("reset after the first load");
  foreach (point[p]) begin
    string what = $sformatf("reset %s", point_name[p]);
    logic [31:0] bank;
    load = env.make_load(c, key);
    env.mem.watch_reads(load.src, key.blob_words());
    env.push_expect_ok(load);
    start = cycle;
    if (p == 0) begin
      while (env.mem.read_watch_beats < 2 && cycle - start < DRAIN_SHORT) wait_cycles(1);
      if (env.mem.read_watch_beats >= key.blob_words())
        tb_error($sformatf("%s: the whole blob was read before the reset", what));
    end else begin
      while (cycle - start < point[p]) wait_cycles(1);
    end

    // the load must still run, and its words be seen, or the point is void
    env.host.read(REG_BANK_STATE + 12'(4 * c), bank);
    residue_load_words(words);
    $display("%s at cycle %0d of %0d (%0d of %0d blob words read): BANK 0x%03x, %0d setup vector, %0d service temporary, %0d redundant store and %0d service script words non-zero",
             what, cycle - start, load_cycles, env.mem.read_watch_beats, key.blob_words(),
             bank[8:0], words[3], words[4], words[5], words[6]);
    if (slot_state(bank, 1) != BANK_LOADING)
      tb_error($sformatf("%s: BANK[%0d] reads 0x%03x, the load is not running", what, c, bank[8:0]));
    if (p > 0 && residue_total(words) == 0)
      tb_error($sformatf("%s: the probe sees no setup word, so the check is void", what));

    reset_until_ready(what);
    reset_residue_check(what, key);
  end

  // the block works after the last reset
  env.load_and_commit(c, key);
  env.drain(DRAIN_LONG, "load after the resets");
  residue_check_load("load after the resets");
  job = env.make_signing_job(c, key, 0);
  env.push_expect_ok(job);
  env.track_signature(job);
  env.drain(DRAIN_LONG + private_limit(1024), "job after the resets");
  if (job.observed_status != ST_OK) tb_error("the private job after the resets did not complete OK");
  env.check_signatures();
endtask

localparam int CLEAR_MAX_SIGNERS = 4;

// Contexts sign 1,024-bit private jobs, each ending with the clear of the job
// slots, while context 0 loads, commits and uses 2,048-bit private keys over
// and over
task automatic test_clear_beside_load();
  sjp_key signing_key = private_key_of(1024);
  sjp_key base = env.key_of(2048);
  sjp_key top = env.case_key("top_2048");
  sjp_key rotation[2];
  int loader = 0;
  int signers = 2;
  int intervals = 1;
  int min_loads = 3;
  int signed_count = 0;
  int round = 0;
  int phase = 0;
  int loader_jobs = 0;
  longint unsigned unloaded_at[CLEAR_MAX_SIGNERS][$];
  longint unsigned loaded_at[CLEAR_MAX_SIGNERS][$];
  longint unsigned setup_cycles[$];
  longint unsigned setup_sum = 0;
  longint unsigned worst_setup = 0;
  longint unsigned unloaded_setup;
  longint unsigned load_pushed = 0;
  longint unsigned loads_start = 0;
  longint unsigned start;
  longint unsigned finish;
  real worst_ratio = 0.0;
  sjp_cmd load;
  if (signing_key == null || base == null || top == null) begin
    tb_error("no 1,024-bit or 2,048-bit keys in this build");
    return;
  end
  void'($value$plusargs("CLEAR_SIGNERS=%d", signers));
  void'($value$plusargs("PERF_INTERVALS=%d", intervals));
  void'($value$plusargs("CLEAR_LOADS=%d", min_loads));
  if (signers > CLEAR_MAX_SIGNERS) signers = CLEAR_MAX_SIGNERS;
  if (signers > CONTEXTS - 1) signers = CONTEXTS - 1;

  // The loader's own job is RSA_PUBLIC with e = 3, three short products, so
  // its lane time stays small beside its key setup.
  rotation[0] = base.as_private("rsa_2048 private, e = 3");
  rotation[1] = top.as_private("top_2048 private, e = 3");
  foreach (rotation[r]) begin
    rotation[r].e = 64'd3;
    rotation[r].ebits = 2;
  end
  env.wait_ready(READY_LIMIT);

  // one setup alone
  load = env.make_load(loader, rotation[1]);
  env.push_expect_ok(load);
  start = cycle;
  perf_wait(load, start, finish);
  unloaded_setup = finish - start;
  env.push_expect_ok(env.make_commit(loader));
  for (int s = 1; s <= signers; s++) env.load_and_commit(s, signing_key);
  env.drain(DRAIN_LONG, "keys");
  if (load.observed_status != ST_OK) begin
    tb_error("the 2,048-bit private key does not load on an idle block, so nothing is measured");
    return;
  end

  // two private jobs queued on every signer, refilled on each completion
  for (int s = 1; s <= signers; s++) begin
    repeat (2) begin
      env.push_signing_job(s, signing_key, signed_count % 2);
      signed_count++;
    end
  end
  start = cycle;

  // phase 0 the signers alone, 1 beside the loads, 2 done
  while (phase < 2) begin
    logic [31:0] word;
    env.host.read(REG_CPL_DATA, word);
    if (word[31]) begin
      longint unsigned now = cycle;
      int ctx = int'(word[11:8]);
      int opcode = int'(word[15:12]);
      bit all_done = 1;
      env.host.write_ok(REG_CPL_POP, 0);
      env.sb.completion(word);
      if (ctx >= 1 && ctx <= signers && opcode == OP_RSA_PRIVATE) begin
        if (phase == 0) unloaded_at[ctx-1].push_back(now);
        else loaded_at[ctx-1].push_back(now);
        env.push_signing_job(ctx, signing_key, signed_count % 2);
        signed_count++;
      end else if (ctx == loader && opcode == OP_KEY_LOAD) begin
        setup_cycles.push_back(now - load_pushed);
        if (word[18:16] != ST_OK) begin
          tb_error("a private key setup beside the private jobs failed, so the rates are not measured");
          break;
        end
        env.push_expect_ok(env.make_commit(loader));
        env.push_expect_ok(env.make_job(loader, env.model.random_below(rotation[round%2].n),
                                        rotation[round%2].words()));
      end else if (ctx == loader && opcode == OP_RSA_PUBLIC) begin
        loader_jobs++;
        if (phase == 1) begin
          round++;
          env.push_expect_ok(env.make_load(loader, rotation[round%2]));
          load_pushed = cycle;
        end
      end

      for (int s = 0; s < signers; s++) begin
        if ((phase == 0 ? unloaded_at[s].size() : loaded_at[s].size()) < intervals + 1)
          all_done = 0;
      end
      if (all_done && phase == 0) begin
        env.push_expect_ok(env.make_load(loader, rotation[0]));
        load_pushed = cycle;
        loads_start = cycle;
        phase = 1;
      end else if (all_done && phase == 1 && setup_cycles.size() >= min_loads) begin
        phase = 2;
      end
    end else if (cycle - start > 2 * PERF_POLL_LIMIT) begin
      tb_error($sformatf("clear_beside_load: not done after %0d cycles", 2 * PERF_POLL_LIMIT));
      break;
    end
  end
  env.drain(DRAIN_LONG + 4 * private_limit(1024), "clear_beside_load");
  env.check_signatures();
  if (phase < 2) return;

  // key setup beside the private jobs
  foreach (setup_cycles[i]) begin
    setup_sum += setup_cycles[i];
    if (setup_cycles[i] > worst_setup) worst_setup = setup_cycles[i];
  end
  $display("MEASURE clear_load_setup_2048_unloaded_cycles=%0d", unloaded_setup);
  $display("MEASURE clear_load_setup_2048_loaded_cycles=%0d worst, %0d mean of %0d (%0d contexts on 1024-bit private jobs)",
           worst_setup, setup_sum / setup_cycles.size(), setup_cycles.size(), signers);
  $display("MEASURE clear_load_loader_jobs=%0d window=%0d", loader_jobs, cycle - loads_start);
  if (!PERF_LARGE) $display("note: the key setup target applies to the large build only");
  else if (worst_setup > PERF_KEY_SETUP_TARGET)
    tb_error($sformatf(
             "private key setup beside %0d contexts' private jobs takes %0d cycles, target %0d",
             signers,
             worst_setup,
             PERF_KEY_SETUP_TARGET
             ));

  // the signers' completion rates, alone and beside the loads
  for (int s = 0; s < signers; s++) begin
    int last;
    real unloaded_interval;
    real loaded_interval;
    real ratio;
    last = unloaded_at[s].size() - 1;
    unloaded_interval = real'(unloaded_at[s][last] - unloaded_at[s][0]) / real'(last);
    last = loaded_at[s].size() - 1;
    loaded_interval = real'(loaded_at[s][last] - loaded_at[s][0]) / real'(last);
    ratio = unloaded_interval / loaded_interval;
    if (s == 0 || ratio < worst_ratio) worst_ratio = ratio;
    $display("MEASURE clear_load_ctx%0d_unloaded_interval_cycles=%0.0f", s + 1, unloaded_interval);
    $display("MEASURE clear_load_ctx%0d_loaded_interval_cycles=%0.0f", s + 1, loaded_interval);
    $display("MEASURE clear_load_ctx%0d_ratio=%0.3f", s + 1, ratio);
    if (ratio < PERF_RATE_SHARE)
      tb_error($sformatf(
               "context %0d keeps %0.3f of its unloaded private job rate beside the key loads, target %0.2f",
               s + 1,
               ratio,
               PERF_RATE_SHARE
               ));
  end
endtask
