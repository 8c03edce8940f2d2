// Key rotation, zeroization, private key field and exponent tests, included into tb_sjp_top

localparam int BANK_SIGNERS = 3;
localparam int BANK_LOADERS = 2;
localparam int BANK_DEPTH = 3;
localparam int BANK_SLACK = 2_000;

// True once the last result word of a job no longer holds its sentinel
function automatic bit result_written(sjp_cmd cmd);
  logic [31:0] last = cmd.dst + 8 * (cmd.words - 1);
  return env.mem.read_word(last) !== (SENTINEL ^ 64'(cmd.words - 1));
endfunction

function automatic logic [2:0] slot_state(logic [31:0] bank, int slot);
  return (slot != 0) ? bank[6:4] : bank[2:0];
endfunction

// Mean spacing of the given times from index first on, or 0 without two samples
function automatic real mean_interval(longint unsigned times[$], int first);
  int last = times.size() - 1;
  if (last - first < 1) return 0.0;
  return real'(times[last] - times[first]) / real'(last - first);
endfunction

// Two contexts rotate 2,048-bit keys while they and a third context sign
task automatic test_two_loaders();
  sjp_key base = env.key_of(2048);
  sjp_key top = env.case_key("top_2048");
  sjp_key rotation[BANK_LOADERS][2];
  int intervals = 2;
  longint unsigned unloaded_at[BANK_SIGNERS][$];
  longint unsigned loaded_at[BANK_SIGNERS][$];
  longint unsigned results_at[BANK_SIGNERS][$];
  longint unsigned result_time[int];
  longint unsigned push_time[int];
  int job_ids[BANK_SIGNERS][$];
  sjp_cmd watched[$];
  sjp_cmd loads[BANK_LOADERS][$];
  longint unsigned load_pushed[BANK_LOADERS][$];
  longint unsigned load_done[BANK_LOADERS][$];
  int behind_id[$];
  int behind_prev[$];
  int behind_ctx[$];
  bit behind_wanted[BANK_LOADERS];
  int commits[BANK_LOADERS] = '{0, 0};
  int rounds[BANK_LOADERS] = '{0, 0};
  int waiting_results = 0;
  int overlap_seen = 0;
  bit wait_seen = 0;
  bit watching = 0;
  longint unsigned start;
  longint unsigned loaded_start = 0;
  longint unsigned loaded_end = 0;
  int phase = 0;
  if (base == null || top == null) begin
    tb_error("no 2,048-bit keys in this build");
    return;
  end
  if (base.ebits != top.ebits) tb_error("the two 2,048-bit keys differ in ebits");
  void'($value$plusargs("PERF_INTERVALS=%d", intervals));

  // context 0 rotates public keys, context 1 private ones
  rotation[0][0] = top.copy("top_2048 public");
  rotation[0][1] = base.copy("rsa_2048 public");
  rotation[1][0] = top.as_private("top_2048 private");
  rotation[1][1] = base.as_private("rsa_2048 private");

  env.wait_ready(READY_LIMIT);
  for (int c = 0; c < BANK_SIGNERS; c++) env.load_and_commit(c, base);
  env.drain(DRAIN_LONG, "two loaders: first keys");

  // Every operand is below 2^2047, so it is below every 2,048-bit N and the
  // model can predict a job on whichever key is ACTIVE when it is pushed.
  for (int c = 0; c < BANK_SIGNERS; c++) begin
    repeat (BANK_DEPTH) begin
      sjp_cmd job = env.make_job(c, random_big(2047), base.words());
      env.push_expect_ok(job);
      push_time[job.id] = cycle;
      job_ids[c].push_back(job.id);
      watched.push_back(job);
    end
  end
  start = cycle;

  // phase 0 unloaded, 1 with both contexts loading, 2 done
  while (phase < 2) begin
    logic [31:0] word;

    // result writes, which completion order does not delay
    for (int i = watched.size() - 1; i >= 0; i--) begin
      if (result_written(watched[i])) begin
        result_time[watched[i].id] = cycle;
        results_at[watched[i].context_index].push_back(cycle);
        watched.delete(i);
      end
    end

    // the oldest load runs first and alone, the other one waits
    if (watching) begin
      logic [31:0] first_bank;
      logic [31:0] second_bank;
      logic [31:0] again_bank;
      int first_slot = int'(env.ctx_state[0].shadow_pointer);
      int second_slot = int'(env.ctx_state[1].shadow_pointer);
      env.host.read(REG_BANK_STATE, first_bank);
      env.host.read(REG_BANK_STATE + 12'd4, second_bank);
      env.host.read(REG_BANK_STATE, again_bank);
      if (slot_state(
              first_bank, first_slot
          ) == BANK_LOADING && slot_state(
              again_bank, first_slot
          ) == BANK_LOADING) begin
        if (slot_state(second_bank, second_slot) == BANK_LOADING) overlap_seen++;
        else wait_seen = 1;
      end
      if (loads[0][0].observed_status >= 0) watching = 0;
    end

    env.host.read(REG_CPL_DATA, word);
    if (word[31]) begin
      longint unsigned now = cycle;
      int ctx = int'(word[11:8]);
      int opcode = int'(word[15:12]);
      int status = int'(word[18:16]);
      bit all_done = 1;
      env.host.write_ok(REG_CPL_POP, 0);
      env.sb.completion(word);
      if (ctx < BANK_SIGNERS && opcode == OP_RSA_PUBLIC) begin
        sjp_cmd job = env.make_job(ctx, random_big(2047), base.words());
        if (phase == 0) unloaded_at[ctx].push_back(now);
        else loaded_at[ctx].push_back(now);
        env.push_expect_ok(job);
        push_time[job.id] = cycle;
        watched.push_back(job);
        if (ctx < BANK_LOADERS && behind_wanted[ctx]) begin
          behind_id.push_back(job.id);
          behind_prev.push_back(job_ids[ctx][job_ids[ctx].size()-1]);
          behind_ctx.push_back(ctx);
          behind_wanted[ctx] = 0;
        end
        job_ids[ctx].push_back(job.id);
      end else if (ctx < BANK_LOADERS && status != ST_OK) begin
        tb_error($sformatf(
                 "context %0d: %s completed %s, the rates are not measured",
                 ctx,
                 (opcode == OP_KEY_LOAD) ? "KEY_LOAD" : "KEY_COMMIT",
                 status_name(
                     status
                 )
                 ));
        break;
      end else if (ctx < BANK_LOADERS && opcode == OP_KEY_LOAD) begin
        load_done[ctx].push_back(now);
        env.push_expect_ok(env.make_commit(ctx));
      end else if (ctx < BANK_LOADERS && opcode == OP_KEY_COMMIT) begin
        commits[ctx]++;
        if (phase == 1) begin
          sjp_cmd load = env.make_load(ctx, rotation[ctx][rounds[ctx]%2]);
          rounds[ctx]++;
          env.push_expect_ok(load);
          loads[ctx].push_back(load);
          load_pushed[ctx].push_back(cycle);
          behind_wanted[ctx] = 1;
        end
      end

      // the first unloaded completion is no sample, every context starts cold
      for (int c = 0; c < BANK_SIGNERS; c++) begin
        if (phase == 0 && unloaded_at[c].size() < intervals + 2) all_done = 0;
        if (phase == 1 && loaded_at[c].size() < intervals + 1) all_done = 0;
      end
      if (phase == 1 && (commits[0] == 0 || commits[1] == 0)) all_done = 0;
      if (all_done && phase == 0) begin
        loaded_start = cycle;
        for (int l = 0; l < BANK_LOADERS; l++) begin
          sjp_cmd load = env.make_load(l, rotation[l][0]);
          rounds[l] = 1;
          env.push_expect_ok(load);
          loads[l].push_back(load);
          load_pushed[l].push_back(cycle);
          behind_wanted[l] = 1;
        end
        watching = 1;
        phase = 1;
      end else if (all_done && phase == 1) begin
        loaded_end = now;
        phase = 2;
      end
    end else if (cycle - start > 2 * PERF_POLL_LIMIT) begin
      tb_error($sformatf("two loaders: measurement not done after %0d cycles", 2 * PERF_POLL_LIMIT
               ));
      break;
    end
  end
  env.drain(DRAIN_LONG * 2, "two loaders");
  for (int i = watched.size() - 1; i >= 0; i--) begin
    if (result_written(watched[i])) result_time[watched[i].id] = cycle;
  end

  // load times, push to completion
  for (int l = 0; l < BANK_LOADERS; l++) begin
    for (int i = 0; i < load_done[l].size(); i++)
    $display(
        "MEASURE two_loaders_ctx%0d_load%0d_cycles=%0d (%s)",
        l,
        i,
        load_done[l][i] - load_pushed[l][i],
        loads[l][i].key.name
    );
  end
  $display("MEASURE two_loaders_commits=%0d,%0d window=%0d", commits[0], commits[1],
           loaded_end - loaded_start);
  if (phase != 2) return;

  // context 1's load must wait while context 0's runs, and never overlap it
  if (overlap_seen > 0)
    tb_error($sformatf(
             "both loads read LOADING at once in %0d polls, only one load may run", overlap_seen));
  if (!wait_seen)
    tb_error("context 1's load was never seen waiting while context 0's load was LOADING");

  // completion intervals, unloaded and during the loads
  for (int c = 0; c < BANK_SIGNERS; c++) begin
    real unloaded = mean_interval(unloaded_at[c], 1);
    real loaded = mean_interval(loaded_at[c], 0);
    real ratio = (loaded > 0.0) ? unloaded / loaded : 0.0;
    $display("MEASURE two_loaders_ctx%0d_unloaded_interval_cycles=%0.0f", c, unloaded);
    $display("MEASURE two_loaders_ctx%0d_loaded_interval_cycles=%0.0f", c, loaded);
    $display("MEASURE two_loaders_ctx%0d_ratio=%0.3f (target %0.2f)", c, ratio, PERF_RATE_SHARE);
    if (ratio < PERF_RATE_SHARE)
      tb_error($sformatf(
               "context %0d keeps %0.3f of its unloaded job rate while two contexts load, target %0.2f",
               c,
               ratio,
               PERF_RATE_SHARE
               ));
  end

  // The first job pushed behind each load issues when its predecessor ends,
  // so at half rate its result follows within two unloaded intervals.
  foreach (behind_id[i]) begin
    int c = behind_ctx[i];
    longint unsigned unloaded_results[$];
    longint unsigned begin_at;
    longint unsigned limit;
    for (int t = 0; t < results_at[c].size(); t++)
    if (results_at[c][t] < loaded_start) unloaded_results.push_back(results_at[c][t]);
    limit = longint'(2.0 * mean_interval(unloaded_results, 1)) + BANK_SLACK;
    if (!result_time.exists(behind_id[i]) || !result_time.exists(behind_prev[i])) begin
      tb_error($sformatf("context %0d: job %0d behind a load wrote no result", c, behind_id[i]));
      continue;
    end
    begin_at = result_time[behind_prev[i]];
    if (push_time[behind_id[i]] > begin_at) begin_at = push_time[behind_id[i]];
    $display("MEASURE two_loaders_ctx%0d_behind_load_job%0d_cycles=%0d (limit %0d)", c, i,
             result_time[behind_id[i]] - begin_at, limit);
    if (result_time[behind_id[i]] - begin_at > limit)
      tb_error($sformatf(
               "context %0d: job behind a load wrote its result %0d cycles after its predecessor, limit %0d",
               c,
               result_time[behind_id[i]] - begin_at,
               limit
               ));
    if (c == 1 && loads[0].size() > 0 && load_done[0].size() > 0 &&
        result_time[behind_id[i]] < load_done[0][0] && push_time[behind_id[i]] < load_done[0][0])
      waiting_results++;
  end
  $display("MEASURE two_loaders_ctx1_results_while_its_load_waits=%0d", waiting_results);
  for (int c = 0; c < BANK_SIGNERS; c++) env.check_bank(c, 200_000, "two loaders, final banks");
endtask

// A commit swaps behind a running job, and the retired bank is cleared once the job ends
task automatic test_zeroize_after_commit();
  sjp_key k1 = key_with_e(2048, '1);
  sjp_key k2 = env.key_of(1024);
  sjp_key k3 = key_with_e(1024, 3);
  int c = 3 % CONTEXTS;
  sjp_cmd first;
  sjp_cmd running;
  sjp_cmd after[2];
  sjp_cmd last;
  int keystore_words;
  int cram_words;
  int cram_lanes;
  env.wait_ready(READY_LIMIT);

  env.load_and_commit(c, k1);
  first = env.make_job(c, random_big(2047), k1.words());
  env.push_expect_ok(first);
  env.drain(DRAIN_LONG, "K1 and its first job");
  env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h030, "K1 ACTIVE in slot 1");
  probe_bank(2 * c + 1, keystore_words, cram_words, cram_lanes);
  if (keystore_words == 0 || cram_lanes == 0)
    tb_error("backdoor probe does not see the ACTIVE K1 bank, so the zero check is void");

  // load and commit K2 while a K1 job runs
  running = env.make_job(c, random_big(2047), k1.words());
  env.mem.watch_reads(running.src, running.words);
  env.push_expect_ok(running);
  env.wait_operand_read(running, 200_000, "zeroize after commit");
  env.load_and_commit(c, k2);
  after[0] = env.make_job(c, k2.sig[0], k2.words());
  after[1] = env.make_job(c, env.model.random_below(k2.n), k2.words());
  foreach (after[i]) env.push_expect_ok(after[i]);
  wait_bank(c, 9'h143, 400_000, "K2 ACTIVE in slot 0, K1 RETIRED in slot 1");
  if (running.observed_status >= 0) tb_error("the K1 job ended before the commit swapped");
  expect_no_completion("K1 job still running after the swap");
  probe_bank(2 * c + 1, keystore_words, cram_words, cram_lanes);
  if (keystore_words == 0 || cram_lanes == 0)
    tb_error($sformatf(
             "RETIRED bank pinned by a running job reads %0d key store words in %0d lanes",
             keystore_words,
             cram_lanes
             ));

  env.drain_until(running, DRAIN_LONG, "K1 job");
  wait_bank(c, 9'h103, 200_000, "retired K1 slot EMPTY after its job");
  check_bank_zero(2 * c + 1, "retired K1 bank after its job");
  env.drain(DRAIN_LONG, "K2 jobs");
  if (running.observed_status == ST_OK) begin
    big_t got = env.mem.read_big(running.dst, k1.words());
    if (got != env.model.modexp(running.operand, k1.e, k1.n))
      tb_error("the job running across the commit did not use K1");
  end else tb_error($sformatf("K1 job completed %s", status_name(running.observed_status)));
  if (after[0].observed_status != ST_OK || env.mem.read_big(after[0].dst, k2.words()) != k2.em[0])
    tb_error("the first job after the commit did not use K2");
  probe_bank(2 * c, keystore_words, cram_words, cram_lanes);
  if (keystore_words == 0 || cram_lanes == 0)
    tb_error("backdoor probe does not see the ACTIVE K2 bank, so the zero check is void");

  // a commit with no job on the old bank clears it at once
  env.load_and_commit(c, k3);
  env.drain(DRAIN_LONG, "K3");
  wait_bank(c, 9'h030, 200_000, "K3 ACTIVE in slot 1, slot 0 EMPTY");
  check_bank_zero(2 * c, "K2 bank retired with no job holding it");
  last = env.make_job(c, k3.sig[1], k3.words());
  env.push_expect_ok(last);
  env.drain(DRAIN_LONG, "K3 job");
  env.check_bank(c, 50_000, "final");
endtask

// Private KEY_LOAD faults that only the later private checks can catch
task automatic test_private_key_fields();
  sjp_key good = private_key_of(1024);
  sjp_key bad[$];
  sjp_key key;
  int half;
  int c = 1 % CONTEXTS;
  if (good == null) return;
  half = good.bits / 2;
  env.wait_ready(READY_LIMIT);

  key = good.copy("R2q below q but wrong");
  key.r2q = env.model.reduce(good.r2q + 1, good.q);
  bad.push_back(key);
  key = good.copy("private, ebits 65");
  key.ebits = 65;
  bad.push_back(key);
  key = good.copy("q even");
  key.q = good.q - 1;
  key.r2q = env.model.r2_of(half, key.q);
  bad.push_back(key);
  key = good.copy("q of S/2-1 bits");
  key.q = (good.q >> 1) | 1;
  key.r2q = env.model.r2_of(half, key.q);
  bad.push_back(key);
  key = good.copy("q with bit S/2-1 clear");
  key.q = good.q & ~(big_t'(1) << (half - 1));
  key.r2q = env.model.r2_of(half, key.q);
  bad.push_back(key);
  key = good.copy("qinv = 0");
  key.qinv = 0;
  bad.push_back(key);
  key = good.copy("qinv = p^-1 mod q");
  key.qinv = env.model.reduce(env.model.modexp_big(good.p, good.q - 2, good.q), good.p);
  bad.push_back(key);

  // the model must agree that each of them fails
  foreach (bad[i]) begin
    if (env.model.key_status(
            bad[i].header_bits, bad[i].key_type, bad[i].ebits, bad[i].e, bad[i].n, bad[i].r2
        ) == int'(ST_OK) && env.model.private_key_status(
            bad[i].bits, bad[i].n, bad[i].p, bad[i].q, bad[i].qinv, bad[i].r2p, bad[i].r2q
        ) == int'(ST_OK))
      tb_error($sformatf("%s passes the model's checks, the fault must be changed", bad[i].name));
  end

  // each bad load next to an ACTIVE key leaves its slot EMPTY and cleared
  env.load_and_commit(c, good);
  env.drain(DRAIN_LONG, "good private key");
  foreach (bad[i]) begin
    sjp_cmd load = env.make_load(c, bad[i]);
    int slot = int'(env.ctx_state[c].shadow_pointer);
    $display("private_key_fields: %s", bad[i].name);
    env.push_expect_ok(load);
    env.drain(DRAIN_LONG, bad[i].name);
    env.check_bank(c, 1_000, bad[i].name);
    check_bank_zero(2 * c + slot, bad[i].name);
  end

  // a bad load over a READY key empties the slot as well
  foreach (bad[i]) begin
    int slot;
    if (i != 0 && i != 6) continue;
    env.push_expect_ok(env.make_load(c, good));
    env.drain(DRAIN_LONG, "staged good key");
    env.check_bank(c, 1_000, "good key READY");
    slot = int'(env.ctx_state[c].shadow_pointer);
    env.push_expect_ok(env.make_load(c, bad[i]));
    env.drain(DRAIN_LONG, {bad[i].name, " over READY"});
    env.check_bank(c, 1_000, {bad[i].name, " over READY"});
    check_bank_zero(2 * c + slot, {bad[i].name, " over READY"});
  end

  // the ACTIVE key still signs, a commit finds no READY slot, then a good load works
  env.push_signing_job(c, good, 0);
  env.push_expect_ok(env.make_commit(c));
  env.drain(DRAIN_LONG + private_limit(1024), "ACTIVE kept");
  env.load_and_commit(c, good.copy("private 1024, reloaded"));
  env.push_signing_job(c, good, 1);
  env.push_expect_ok(env.make_private_job(c, env.model.random_below(good.n), good.words()));
  env.drain(DRAIN_LONG + 2 * private_limit(1024), "good load after the faults");
  env.check_bank(c, 50_000, "final");
  env.check_signatures();
endtask

// Sizes from EXP_MIN_BITS to EXP_MAX_BITS only, so a build can split them over runs
function automatic bit exponent_size_selected(int bits);
  int min_bits = 0;
  int max_bits = MAX_BITS;
  void'($value$plusargs("EXP_MIN_BITS=%d", min_bits));
  void'($value$plusargs("EXP_MAX_BITS=%d", max_bits));
  return bits >= min_bits && bits <= max_bits;
endfunction

// e = 1 and e all ones at every size above 1,024 bits, bases 0, 1, N-1 and random
task automatic test_exponents_all_classes();
  logic [63:0] exponents[2] = '{64'd1, 64'hffff_ffff_ffff_ffff};
  int index = 0;
  env.wait_ready(READY_LIMIT);
  for (int bits = 1536; bits <= MAX_BITS; bits += 512) begin
    if (!exponent_size_selected(bits)) continue;
    foreach (exponents[i]) begin
      sjp_key key = key_with_e(bits, exponents[i]);
      make_room(6, key.name);
      bound_jobs(index % CONTEXTS, key);
      index++;
    end
  end
  if (index == 0) tb_error("no size selected");
  env.drain(DRAIN_LONG, "exponents at every class");
endtask
