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
