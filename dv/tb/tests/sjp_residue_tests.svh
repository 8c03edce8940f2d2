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
endtask
