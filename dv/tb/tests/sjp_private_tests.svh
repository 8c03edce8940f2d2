// RSA_PRIVATE and private key tests, included into tb_sjp_top after the perf tests

localparam longint PRIVATE_TARGET = PERF_LARGE ? 450_000 : 1_600_000;
localparam int PRIVATE_RANDOM_BITS = 1536;

// Cycle bound of one private job, twice the 2,048-bit target scaled by the
// square of the size, because the ladders get both longer and wider
function automatic longint private_limit(int bits);
  return 2 * PRIVATE_TARGET * longint'(bits / 512) * longint'(bits / 512) / 16;
endfunction

function automatic sjp_key private_key_of(int bits);
  sjp_key key = env.key_of(bits);
  if (key == null) begin
    tb_error($sformatf("no %0d-bit key in this build", bits));
    return null;
  end
  return key.as_private($sformatf("private %0d", bits));
endfunction

function automatic sjp_key private_case(string name);
  sjp_key key = env.case_key(name);
  if (key == null) return null;
  return key.as_private($sformatf("private %s", name));
endfunction

// The same key with p and q swapped, which the specification allows
function automatic sjp_key swapped_key(sjp_key key);
  sjp_key other = key.copy({key.name, ", p below q"});
  other.p = key.q;
  other.q = key.p;
  other.dp = key.dq;
  other.dq = key.dp;
  other.r2p = key.r2q;
  other.r2q = key.r2p;
  other.qinv = env.model.modexp_big(key.p, key.q - 2, key.q);
  return other;
endfunction

// Vector keys of every size as private keys, the package's signatures and random inputs
// Sizes from PRIVATE_MIN_BITS to PRIVATE_MAX_BITS only, so that a build's
// sizes can be split over several runs
function automatic bit private_size_selected(int bits);
  int min_bits = 0;
  int max_bits = MAX_BITS;
  void'($value$plusargs("PRIVATE_MIN_BITS=%d", min_bits));
  void'($value$plusargs("PRIVATE_MAX_BITS=%d", max_bits));
  return bits >= min_bits && bits <= max_bits;
endfunction

task automatic test_rsa_private_sizes();
  longint budget = 0;
  env.wait_ready(READY_LIMIT);
  foreach (env.keys[i]) begin
    sjp_key key = env.keys[i].as_private($sformatf("private %0d", env.keys[i].bits));
    int c = i % CONTEXTS;
    int jobs_pushed = 1;
    if (!private_size_selected(key.bits)) continue;

    make_room(5, key.name);
    env.load_and_commit(c, key);
    env.push_signing_job(c, key, 0);

    // A job above 2,048 bits takes over half a million cycles, so those
    // sizes sign EM0 only.
    if (key.bits <= 2048) begin
      env.push_signing_job(c, key, 1);
      env.push_expect_ok(env.make_private_job(c, env.model.random_below(key.n), key.words()));
      jobs_pushed += 2;
    end
    budget += jobs_pushed * private_limit(key.bits) + DRAIN_SHORT;
  end
  env.drain(budget, "rsa_private_sizes");
  env.check_signatures();
endtask

// Bases 0, 1 and N-1, e = 1, 3 and all ones, N at the top, p below q, size changes
task automatic test_private_corners();
  string names[$] = '{"1024", "e3_1024", "emax_1024", "top_1024", "top_2048"};
  sjp_key key;
  sjp_key small_key;
  sjp_key mid_key;
  sjp_key public_key = env.keys[env.keys.size()-1];
  sjp_cmd first;
  sjp_cmd second;
  sjp_cmd long_job;
  int first_position;
  int long_position;
  longint budget = 0;
  int c;
  if (MAX_BITS > 2048) names.push_back($sformatf("top_%0d", MAX_BITS));
  env.wait_ready(READY_LIMIT);

  // one key per context, with the package's signature on each
  foreach (names[i]) begin
    key = private_case(names[i]);
    if (key == null) continue;
    if (!private_size_selected(key.bits)) continue;
    c = i % CONTEXTS;
    make_room(6, key.name);
    env.load_and_commit(c, key);
    env.push_signing_job(c, key, 0);
    if (names[i] == "1024") begin
      env.push_expect_ok(env.make_private_job(c, 0, key.words()));
      env.push_expect_ok(env.make_private_job(c, 1, key.words()));
      env.push_expect_ok(env.make_private_job(c, key.n - 1, key.words()));
    end else if (key.bits <= 2048) begin
      env.push_expect_ok(env.make_private_job(c, key.n - 1, key.words()));
    end
    budget += 4 * private_limit(key.bits);
  end
  env.drain(budget, "corner keys");
  if ($test$plusargs("CORNER_KEYS_ONLY")) begin
    env.check_signatures();
    return;
  end

  // p below q, and e = 1 with dp = dq = 1, which gives the input back
  key = swapped_key(private_key_of(1024));
  c   = names.size() % CONTEXTS;
  env.load_and_commit(c, key);
  env.push_signing_job(c, key, 1);
  env.push_expect_ok(env.make_private_job(c, key.n - 1, key.words()));
  key = private_key_of(1024).copy("private 1024, e = 1");
  key.e = 1;
  key.ebits = 1;
  key.dp = 1;
  key.dq = 1;
  c = (c + 1) % CONTEXTS;
  env.load_and_commit(c, key);
  env.push_expect_ok(env.make_private_job(c, key.n - 1, key.words()));
  env.push_expect_ok(env.make_private_job(c, env.model.random_below(key.n), 16));
  env.drain(DRAIN_LONG + 4 * private_limit(1024), "p below q and e = 1");

  // one context changing size between back-to-back private and public jobs
  small_key = private_key_of(1024);
  mid_key = private_key_of(1536);
  c = CONTEXTS - 1;
  env.load_and_commit(c, small_key);
  env.push_signing_job(c, small_key, 1);
  env.load_and_commit(c, public_key);
  env.push_expect_ok(env.make_job(c, public_key.sig[0], public_key.words()));
  env.load_and_commit(c, mid_key);
  env.push_signing_job(c, mid_key, 0);
  env.push_expect_ok(env.make_job(c, mid_key.sig[1], mid_key.words()));
  env.push_expect_ok(env.make_private_job(c, env.model.random_below(mid_key.n), mid_key.words()));
  env.drain(DRAIN_LONG + 4 * private_limit(1536), "size changes");

  // two contexts of different sizes running private jobs at once
  key = private_key_of(2048);
  env.load_and_commit(0, key);
  env.load_and_commit(1, small_key);
  env.drain(DRAIN_LONG, "keys for the concurrent jobs");
  long_job = env.make_signing_job(0, key, 1);
  env.push_expect_ok(long_job);
  env.track_signature(long_job);
  first  = env.make_private_job(1, env.model.random_below(small_key.n), 16);
  second = env.make_signing_job(1, small_key, 0);
  env.push_expect_ok(first);
  env.push_expect_ok(second);
  env.track_signature(second);
  env.drain(private_limit(2048) + 2 * private_limit(1024), "concurrent private jobs");

  // Products are granted round-robin across contexts, so when the first short
  // job ends the long one has run about as many products, half of its own.
  // The second short job needs as many as the whole long job and can finish
  // on either side of it.
  first_position = env.sb.finish_index(first);
  long_position  = env.sb.finish_index(long_job);
  if (long_job.observed_status != ST_OK || first.observed_status != ST_OK)
    tb_error("a concurrent private job failed, so their order is not checked");
  else if (first_position > long_position)
    tb_error($sformatf(
             "the first 1,024-bit job completed at position %0d, after the 2,048-bit job at %0d",
             first_position,
             long_position
             ));
  env.check_signatures();
endtask

// A wrong dp or dq passes KEY_LOAD, and the verify step stops the result
task automatic test_verify_fail();
  sjp_key good = private_key_of(1024);
  sjp_key bad_dp = good.copy("private 1024, dp corrupted");
  sjp_key bad_dq = good.copy("private 1024, dq corrupted");
  int c = $urandom % CONTEXTS;
  int other = (c + 1) % CONTEXTS;
  sjp_cmd failing;
  bad_dp.dp = good.dp ^ (big_t'(1) << 7);
  bad_dq.dq = good.dq ^ (big_t'(1) << 300);
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(c, bad_dp);
  env.load_and_commit(other, bad_dq);
  env.drain(DRAIN_LONG, "corrupted keys");

  failing = env.make_private_job(c, env.model.random_below(good.n), 16);
  env.mem.watch_writes(failing.dst, 16);
  env.push_expect_ok(failing);
  if (failing.status_mask != 8'(1 << ST_VERIFY_FAIL))
    tb_error($sformatf(
             "the model expects %s from a wrong dp, the input must be changed",
             mask_names(
                 failing.status_mask
             )
             ));
  env.push_expect_ok(env.make_signing_job(c, bad_dp, 0));

  // 1 raised to any power is 1, so this one passes its check
  env.push_expect_ok(env.make_private_job(c, 1, 16));
  env.push_expect_ok(env.make_private_job(other, env.model.random_below(good.n), 16));
  env.drain(5 * private_limit(1024), "wrong dp and dq");
  if (env.mem.write_watch_log.size() != 0)
    tb_error($sformatf(
             "%0d beats were written to the result buffer of a VERIFY_FAIL job",
             env.mem.write_watch_log.size()
             ));

  // a correct key on the same context after a reload
  env.load_and_commit(c, good);
  env.push_signing_job(c, good, 0);
  env.push_signing_job(c, good, 1);
  env.drain(DRAIN_LONG + 2 * private_limit(1024), "after the reload");
  env.check_signatures();
endtask

// Finds a key whose field plus its modulus still fits S/2 bits, so that only
// the range check fails. Returns 0 and leaves the value if none does.
function automatic bit congruent_above(sjp_key candidates[$], bit use_qinv, output sjp_key found);
  foreach (candidates[i]) begin
    sjp_key key = candidates[i];
    big_t   limit;
    if (key == null) continue;
    limit = big_t'(1) << (key.bits / 2);
    if (use_qinv ? (key.qinv + key.p < limit) : (key.r2q + key.q < limit)) begin
      found = key.copy({key.name, use_qinv ? ", qinv + p" : ", R2q + q"});
      if (use_qinv) found.qinv = key.qinv + key.p;
      else found.r2q = key.r2q + key.q;
      return 1;
    end
  end
  return 0;
endfunction

// KEY_INVALID for each private field check, and NO_KEY for RSA_PRIVATE on a public key
task automatic test_private_key_invalid();
  sjp_key good = private_key_of(1024);
  sjp_key other = env.case_key("top_1024");
  sjp_key public_key = env.key_of(1024);
  sjp_key candidates[$];
  sjp_key bad[$];
  sjp_key key;
  sjp_cmd probe;
  int c = $urandom % CONTEXTS;
  int spare = (c + 1) % CONTEXTS;
  string corner_names[2] = '{"e3_1024", "emax_1024"};
  foreach (env.keys[i]) candidates.push_back(env.keys[i].as_private(env.keys[i].name));
  foreach (corner_names[i]) candidates.push_back(private_case(corner_names[i]));
  env.wait_ready(READY_LIMIT);

  key = good.copy("key type 2");
  key.key_type = 2;
  bad.push_back(key);
  key = good.copy("p*q is not N");
  key.n = other.n;
  key.r2 = other.r2;
  bad.push_back(key);
  key = good.copy("p even");
  key.p = good.p - 1;
  key.r2p = env.model.r2_of(512, key.p);
  bad.push_back(key);
  key = good.copy("p of S/2-1 bits");
  key.p = (good.p >> 1) | 1;
  key.r2p = env.model.r2_of(512, key.p);
  bad.push_back(key);
  key = good.copy("qinv not the inverse");
  key.qinv = env.model.reduce(good.qinv + 1, good.p);
  bad.push_back(key);
  if (!congruent_above(candidates, 1, key)) begin
    key = good.copy("qinv = p");
    key.qinv = good.p;
  end
  bad.push_back(key);
  key = good.copy("R2p wrong");
  key.r2p = env.model.reduce(good.r2p + 1, good.p);
  bad.push_back(key);
  if (!congruent_above(candidates, 0, key)) begin
    key = good.copy("R2q = q");
    key.r2q = good.q;
  end
  bad.push_back(key);

  // every bad load leaves the ACTIVE key and an EMPTY slot
  env.load_and_commit(c, good);
  env.drain(DRAIN_LONG, "good key");
  foreach (bad[i]) begin
    $display("private_key_invalid: %s (%0d bits)", bad[i].name, bad[i].bits);
    env.push_expect_ok(env.make_load(c, bad[i]));
    env.drain(DRAIN_LONG, bad[i].name);
    env.check_bank(c, 50_000, bad[i].name);
  end
  env.push_expect_ok(env.make_commit(c));
  env.push_signing_job(c, good, 0);
  env.drain(DRAIN_LONG + private_limit(1024), "ACTIVE kept");

  // RSA_PRIVATE on an empty context and on a public key reads nothing
  probe = env.make_private_job(spare, 5, 16);
  env.mem.watch_reads(probe.src, 16);
  env.push_expect_ok(probe);
  env.drain(DRAIN_SHORT, "RSA_PRIVATE without a key");
  if (env.mem.read_watch_beats != 0)
    tb_error($sformatf("RSA_PRIVATE without a key read %0d operand words", env.mem.read_watch_beats
             ));
  env.load_and_commit(spare, public_key);
  probe = env.make_private_job(spare, public_key.em[0], 16);
  env.mem.watch_reads(probe.src, 16);
  env.push_expect_ok(probe);
  env.push_expect_ok(env.make_job(spare, public_key.sig[0], 16));
  env.drain(DRAIN_LONG, "RSA_PRIVATE on a public key");
  if (env.mem.read_watch_beats != 0)
    tb_error($sformatf(
             "RSA_PRIVATE on a public key read %0d operand words", env.mem.read_watch_beats));
  env.check_signatures();
endtask

// A commit and an abort arriving mid-ladder of a private job
task automatic test_private_commit_abort();
  sjp_key k0 = private_key_of(2048);
  sjp_key k1 = private_case("e3_1024");
  sjp_key stream_key = perf_key(env.key_of(2048), '1);
  int c = 0;
  int victim = 1;
  int neighbour = 2;
  int streamer = 3;
  sjp_cmd running;
  sjp_cmd next;
  sjp_cmd aborted[$];
  sjp_cmd after;
  sjp_cmd loads[2];
  longint unsigned before_at[2][$];
  longint unsigned after_at[2][$];
  longint unsigned start;
  int needed[2] = '{2, 3};
  int phase = 0;
  env.wait_ready(READY_LIMIT);

  // commit: the running job keeps K0, the next job uses K1
  env.load_and_commit(c, k0);
  env.drain(DRAIN_LONG, "K0");
  running = env.make_signing_job(c, k0, 0);
  env.mem.watch_reads(running.src, running.words);
  env.push_expect_ok(running);
  env.track_signature(running);
  env.wait_operand_read(running, DRAIN_SHORT, "commit mid-ladder");
  if (env.mem.read_watch_beats >= running.words) begin
    wait_cycles(5000);
    env.push_expect_ok(env.make_load(c, k1));
    env.push_expect_ok(env.make_commit(c));
    next = env.make_signing_job(c, k1, 1);
    env.push_expect_ok(next);
    env.track_signature(next);
    wait_bank(c, 9'h143, int'(private_limit(2048)), "commit swaps behind the running private job");
    expect_no_completion("private job still running at the swap");
  end
  env.drain(DRAIN_LONG + 2 * private_limit(2048), "commit mid-ladder");

  // abort: a neighbour on private jobs and a streamer on public jobs keep going
  loads[0] = env.make_load(victim, k0);
  loads[1] = env.make_load(neighbour, k1);
  env.push_expect_ok(loads[0]);
  env.push_expect_ok(env.make_commit(victim));
  env.push_expect_ok(loads[1]);
  env.push_expect_ok(env.make_commit(neighbour));
  env.load_and_commit(streamer, stream_key);
  env.drain(DRAIN_LONG, "keys for the abort");
  if (loads[0].observed_status != ST_OK || loads[1].observed_status != ST_OK) begin
    tb_error("the private keys for the abort did not load, so the abort is not tried");
    env.check_signatures();
    return;
  end
  running = env.make_private_job(victim, env.model.random_below(k0.n), k0.words());
  env.mem.watch_reads(running.src, running.words);
  env.mem.watch_writes(running.dst, running.words);
  env.push_expect_ok(running);
  aborted.push_back(running);
  aborted.push_back(env.make_signing_job(victim, k0, 1));
  env.push_expect_ok(aborted[1]);

  // The neighbour's first interval runs from its push. Two of its jobs take
  // as many products as the victim's one, and products are granted
  // round-robin, so its first completion comes about half way through the
  // victim's ladders and a second one only near their end.
  repeat (2) begin
    env.push_expect_ok(env.make_private_job(neighbour, env.model.random_below(k1.n), k1.words()));
    if (before_at[0].size() == 0) before_at[0].push_back(cycle);
    env.push_expect_ok(env.make_job(
                       streamer, env.model.random_below(stream_key.n), stream_key.words()));
  end
  start = cycle;

  // phase 0 before the abort, 1 after it, 2 done
  while (phase < 2) begin
    logic [31:0] word;
    env.host.read(REG_CPL_DATA, word);
    if (word[31]) begin
      longint unsigned now = cycle;
      int ctx = int'(word[11:8]);
      int index = (ctx == neighbour) ? 0 : 1;
      env.host.write_ok(REG_CPL_POP, 0);
      env.sb.completion(word);
      if ((ctx == neighbour || ctx == streamer) && word[18:16] != ST_OK) begin
        tb_error("a neighbour's job failed, so its rate cannot be measured");
        break;
      end else if (ctx == neighbour || ctx == streamer) begin
        if (phase == 0) before_at[index].push_back(now);
        else after_at[index].push_back(now);
        if (ctx == neighbour)
          env.push_expect_ok(env.make_private_job(
                             neighbour, env.model.random_below(k1.n), k1.words()));
        else
          env.push_expect_ok(env.make_job(
                             streamer, env.model.random_below(stream_key.n), stream_key.words()));
      end else if (ctx == victim && phase == 0) begin
        tb_error($sformatf(
                 "the victim's job completed %s before the abort", status_name(int'(word[18:16]))));
        break;
      end
    end else if (cycle - start > 8 * private_limit(2048)) begin
      tb_error("abort mid-ladder: measurement not done");
      break;
    end
    if (phase == 0 && env.mem.write_watch_log.size() != 0) begin
      tb_error("the victim's job reached its writeback before the neighbours had run");
      break;
    end
    if (phase == 0 && before_at[0].size() >= needed[0] && before_at[1].size() >= needed[1] &&
        env.mem.read_watch_beats >= running.words) begin
      env.host.write_ok(REG_ABORT, 32'(victim));
      foreach (aborted[i]) begin
        aborted[i].status_mask  = 8'(1 << ST_ABORTED);
        aborted[i].check_result = 0;
      end
      phase = 1;
    end else if (phase == 1 && after_at[0].size() >= needed[0] &&
                 after_at[1].size() >= needed[1]) begin
      phase = 2;
    end
  end
  env.drain(DRAIN_LONG + 4 * private_limit(2048), "abort mid-ladder");
  if (env.mem.write_watch_log.size() != 0)
    tb_error($sformatf(
             "%0d beats were written for the aborted private job", env.mem.write_watch_log.size()));

  // job intervals of the neighbour and the streamer across the abort
  if (phase == 2) begin
    string names[2] = '{"neighbour", "streamer"};
    foreach (names[k]) begin
      int  last_before = before_at[k].size() - 1;
      int  last_after = after_at[k].size() - 1;
      real before_gap = real'(before_at[k][last_before] - before_at[k][0]) / real'(last_before);
      real after_gap = real'(after_at[k][last_after] - after_at[k][0]) / real'(last_after);
      real straddle = real'(after_at[k][0] - before_at[k][last_before]);
      $display("MEASURE abort_%s_cycles_per_job_before=%0.0f", names[k], before_gap);
      $display("MEASURE abort_%s_cycles_per_job_after=%0.0f", names[k], after_gap);
      $display("MEASURE abort_%s_cycles_across_abort=%0.0f", names[k], straddle);
      // one interval against a mean, so the bound across the abort is looser
      if (after_gap > 1.1 * before_gap || straddle > 1.25 * before_gap)
        tb_error($sformatf(
                 "%s slowed by the abort: %0.0f cycles per job before, %0.0f after, %0.0f across it",
                 names[k],
                 before_gap,
                 after_gap,
                 straddle
                 ));
    end
  end

  // the aborted context runs again
  after = env.make_signing_job(victim, k0, 0);
  env.push_expect_ok(after);
  env.track_signature(after);
  env.drain(DRAIN_LONG + private_limit(2048), "after the abort");
  env.check_signatures();
endtask

// RSA-2048 CRT private operation from its push to its completion
task automatic test_perf_crt_2048();
  sjp_key key = private_key_of(2048);
  int c = $urandom % CONTEXTS;
  longint unsigned worst = 0;
  if (key == null) return;
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(c, key);
  env.drain(DRAIN_LONG, "2,048-bit private key");

  // A job's cycle count does not depend on its input (crt_timing shows
  // it), so one job gives the figure. EM1 is signed in rsa_private_sizes.
  for (int index = 0; index < 1; index++) begin
    sjp_cmd job = env.make_signing_job(c, key, index);
    longint unsigned start;
    longint unsigned finish;
    env.push_expect_ok(job);
    start = cycle;
    perf_wait(job, start, finish);
    $display("perf: RSA-2048 CRT job %0d on context %0d: %0d cycles, %s", index, c, finish - start,
             status_name(job.observed_status));
    if (job.observed_status != ST_OK)
      tb_error($sformatf(
               "%s completed %s, so it gives no measurement",
               job.describe(),
               status_name(
                   job.observed_status
               )
               ));
    else if (env.mem.read_big(job.dst, key.words()) != key.sig[index])
      tb_error($sformatf("%s: result differs from the package's signature", job.describe()));
    else if (finish - start > worst) worst = finish - start;
  end

  if (worst > 0) begin
    $display("MEASURE crt_2048_cycles=%0d", worst);
    if (worst > PRIVATE_TARGET)
      tb_error($sformatf("RSA-2048 CRT takes %0d cycles, target %0d", worst, PRIVATE_TARGET));
  end
endtask

// Private 2,048-bit key setup while every other context runs jobs of the
// largest size. The jobs use an 8-bit e, so that each context completes a job
// every few hundred thousand cycles even with 15 contexts sharing the lanes.
// Key setups repeat back to back for as long as the loaded rates are measured,
// so a shorter job also means fewer setups.
task automatic test_perf_crt_key_setup_loaded();
  sjp_key load_key = private_key_of(2048);
  sjp_key job_key = perf_key(env.keys[env.keys.size()-1], 64'hff);
  int loader = CONTEXTS - 1;
  int intervals = 1;
  int products = ladder_products(8);
  longint unsigned unloaded_at[16][$];
  longint unsigned loaded_at[16][$];
  longint unsigned setup_cycles[$];
  longint unsigned unloaded_setup;
  longint unsigned worst_setup = 0;
  longint unsigned load_pushed = 0;
  longint unsigned start;
  longint unsigned finish;
  sjp_cmd load;
  int phase = 0;
  int commits = 0;
  if (load_key == null) return;
  void'($value$plusargs("PERF_INTERVALS=%d", intervals));
  env.wait_ready(READY_LIMIT);

  // no other traffic
  load = env.make_load(loader, load_key);
  env.push_expect_ok(load);
  start = cycle;
  perf_wait(load, start, finish);
  unloaded_setup = finish - start;
  env.push_expect_ok(env.make_commit(loader));
  env.drain(DRAIN_SHORT, "unloaded key setup");
  if (load.observed_status != ST_OK) begin
    tb_error("the private key did not load, so the loaded measurement is not tried");
    return;
  end

  // One job per busy context, refilled on each completion, leaves one place
  // in the command queue for the loader's load or commit.
  perf_load_contexts(loader, job_key);
  for (int c = 0; c < loader; c++)
    env.push_expect_ok(env.make_job(c, env.model.random_below(job_key.n), job_key.words()));
  start = cycle;

  // phase 0 unloaded, 1 loaded, 2 done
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
      if (ctx < loader && opcode == OP_RSA_PUBLIC) begin
        if (phase == 0) unloaded_at[ctx].push_back(now);
        else loaded_at[ctx].push_back(now);
        env.push_expect_ok(env.make_job(ctx, env.model.random_below(job_key.n), job_key.words()));
      end else if (ctx == loader && word[18:16] != ST_OK) begin
        tb_error("a loaded private key setup failed, so the rates are not measured");
        break;
      end else if (ctx == loader && opcode == OP_KEY_LOAD) begin
        setup_cycles.push_back(now - load_pushed);
        env.push_expect_ok(env.make_commit(loader));
      end else if (ctx == loader && opcode == OP_KEY_COMMIT) begin
        commits++;
        env.push_expect_ok(env.make_load(loader, load_key));
        load_pushed = cycle;
      end

      // The first unloaded completion of each context is not a sample,
      // because every context starts cold at once and their first jobs
      // queue for the reverse converter together.
      for (int c = 0; c < loader; c++) begin
        if ((phase == 0 ? unloaded_at[c].size() : loaded_at[c].size()) < intervals + 2 - phase)
          all_done = 0;
      end
      if (all_done && phase == 0) begin
        env.push_expect_ok(env.make_load(loader, load_key));
        load_pushed = cycle;
        phase = 1;
      end else if (all_done && phase == 1) begin
        phase = 2;
      end
    end else if (cycle - start > 2 * PERF_POLL_LIMIT) begin
      tb_error(
          $sformatf(
          "loaded private key setup: measurement not done after %0d cycles", 2 * PERF_POLL_LIMIT));
      break;
    end
  end

  // end the jobs early, they have served as load
  for (int c = 0; c < loader; c++) begin
    if (env.sb.pending.exists(c))
      foreach (env.sb.pending[c][i]) env.sb.pending[c][i].status_mask |= 8'(1 << ST_ABORTED);
    env.host.write_ok(REG_ABORT, 32'(c));
  end
  env.drain(DRAIN_LONG, "private key setup loaded");

  foreach (setup_cycles[i]) if (setup_cycles[i] > worst_setup) worst_setup = setup_cycles[i];
  $display("MEASURE crt_key_setup_2048_unloaded_cycles=%0d", unloaded_setup);
  $display(
      "MEASURE crt_key_setup_2048_loaded_cycles=%0d (worst of %0d, %0d contexts on %0d-bit jobs)",
      worst_setup, setup_cycles.size(), loader, job_key.bits);
  $display("MEASURE crt_key_setup_commits=%0d", commits);
  if (phase == 2 && setup_cycles.size() == 0)
    tb_error("no private key setup finished while the loaded rates were measured");
  if (!PERF_LARGE) $display("note: the key setup target applies to the large build only");
  else begin
    if (unloaded_setup > PERF_KEY_SETUP_TARGET)
      tb_error($sformatf(
               "unloaded private key setup takes %0d cycles, target %0d",
               unloaded_setup,
               PERF_KEY_SETUP_TARGET
               ));
    if (worst_setup > PERF_KEY_SETUP_TARGET)
      tb_error($sformatf(
               "private key setup with %0d busy contexts takes %0d cycles, target %0d",
               loader,
               worst_setup,
               PERF_KEY_SETUP_TARGET
               ));
  end

  // rates in products per thousand cycles
  if (phase == 2) begin
    for (int c = 0; c < loader; c++) begin
      int  last = unloaded_at[c].size() - 1;
      real unloaded_rate;
      real loaded_rate;
      real ratio;
      unloaded_rate = 1000.0 * real'((last - 1) * products) / real'(unloaded_at[c][last] -
                                                                    unloaded_at[c][1]);
      last = loaded_at[c].size() - 1;
      loaded_rate = 1000.0 * real'(last * products) / real'(loaded_at[c][last] - loaded_at[c][0]);
      ratio = loaded_rate / unloaded_rate;
      $display("MEASURE crt_setup_ctx%0d_unloaded_products_per_kcycle=%0.3f", c, unloaded_rate);
      $display("MEASURE crt_setup_ctx%0d_loaded_products_per_kcycle=%0.3f", c, loaded_rate);
      $display("MEASURE crt_setup_ctx%0d_ratio=%0.3f", c, ratio);
      if (ratio < PERF_RATE_SHARE)
        tb_error($sformatf(
                 "context %0d keeps %0.3f of its unloaded product rate during private key setup, target %0.2f",
                 c,
                 ratio,
                 PERF_RATE_SHARE
                 ));
    end
  end
endtask

// Random traffic with private keys, private jobs and bad private loads
task automatic test_random_private();
  foreach (env.keys[i]) begin
    if (env.keys[i].bits <= PRIVATE_RANDOM_BITS)
      traffic_private_keys.push_back(env.keys[i].as_private(
                                     $sformatf("private %0d", env.keys[i].bits)));
  end
  traffic_private = 1;
  test_random();
  traffic_private = 0;
endtask

// The timing test runs 2,048 bits in the large build and 1,024 in the small
// one. The specification sets the lane work of RSA_PRIVATE by S and ebits
// alone, and with the random waits of the testbench off, every other part of
// a job repeats exactly, so no difference in cycles is allowed.
localparam int TIMING_BITS = MAX_BITS / 2;
localparam int TIMING_TOLERANCE = 0;

function automatic sjp_key timing_variant(sjp_key key, string label, big_t dp, big_t dq);
  sjp_key other = key.copy({key.name, ", ", label});
  other.dp = dp;
  other.dq = dq;
  return other;
endfunction

// Pops the head completion, and refills the background context, if there is
// one, when the completion is one of its jobs
task automatic timing_serve(int background, sjp_key background_key,
                            output longint unsigned read_at);
  logic [31:0] word;
  env.host.read(REG_CPL_DATA, word);
  read_at = cycle;
  if (!word[31]) return;
  env.host.write_ok(REG_CPL_POP, 0);
  env.sb.completion(word);
  if (background >= 0 && int'(word[11:8]) == background)
    env.push_expect_ok(
        env.make_job(background, env.model.random_below(background_key.n), background_key.words()));
endtask

// Waits for the completion of cmd. The finish is the cycle at which irq rose
// for it, or the cycle at which it was read if another completion was queued
// ahead of it.
task automatic timing_wait(sjp_cmd cmd, int background, sjp_key background_key, longint limit,
                           output longint unsigned finish);
  longint unsigned start = cycle;
  longint unsigned raised_at = cycle;
  bit fresh = 0;
  finish = cycle;
  while (cmd.observed_status < 0) begin
    longint unsigned read_at;
    if (!host_if.irq) begin
      if (cycle - start > limit) begin
        tb_error($sformatf("%s: no completion after %0d cycles", cmd.describe(), limit));
        finish = cycle;
        return;
      end
      @(negedge clk);
      if (host_if.irq) begin
        fresh = 1;
        raised_at = cycle;
      end
      continue;
    end
    timing_serve(background, background_key, read_at);
    if (cmd.observed_status >= 0) finish = fresh ? raised_at : read_at;
    fresh = 0;
  end
endtask

// Loads and commits key on context c, then waits until the retired bank is
// zeroized, so that no service work overlaps the next job
task automatic timing_load(int c, sjp_key key, int background, sjp_key background_key,
                           output bit loaded);
  sjp_cmd load = env.make_load(c, key);
  sjp_cmd commit = env.make_commit(c);
  logic [31:0] expected;
  longint unsigned finish;
  longint unsigned start;
  env.push_expect_ok(load);
  env.push_expect_ok(commit);
  timing_wait(commit, background, background_key, DRAIN_LONG, finish);
  loaded = load.observed_status == ST_OK && commit.observed_status == ST_OK;
  if (!loaded) return;

  expected = env.ctx_state[c].bank_word();
  start = cycle;
  forever begin
    logic [31:0] value;
    env.host.read(REG_BANK_STATE + 12'(4 * c), value);
    if (value[8:0] == expected[8:0]) break;
    if (cycle - start > DRAIN_SHORT) begin
      tb_error($sformatf(
               "%s: BANK[%0d] reads 0x%03x, expected 0x%03x within %0d cycles",
               key.name,
               c,
               value[8:0],
               expected[8:0],
               DRAIN_SHORT
               ));
      loaded = 0;
      return;
    end
    if (host_if.irq) timing_serve(background, background_key, finish);
    else wait_cycles(20);
  end
endtask

// RSA_PRIVATE duration with dp and dq replaced, on the same input, alone on
// the block and then beside RSA_PUBLIC jobs of the largest size
task automatic test_crt_timing();
  sjp_key key = private_key_of(TIMING_BITS);
  sjp_key background_key = env.keys[env.keys.size()-1];
  sjp_key variants[$];
  string labels[$];
  longint unsigned alone[$];
  bit measured[$];
  int c = 0;
  int background = CONTEXTS - 1;
  int host_ready = env.host.ready_percent;
  int half;
  int loaded_last;
  logic [31:0] operand_addr;
  big_t alternating = '0;
  sjp_key shifted_e;
  longint unsigned shortest = 0;
  longint unsigned longest = 0;
  int compared = 0;
  if (key == null) return;
  half = key.bits / 2;
  for (int i = 0; i < half; i += 2) alternating[i] = 1'b1;

  // Every job reads the same input from the same address, so its operand
  // bursts split at the same 4 KB edges.
  operand_addr = env.alloc(key.words());
  env.mem.write_big(operand_addr, key.em[0], key.words());

  // The real key signs and also runs first, so that no failing variant is the
  // first job after reset. With e + 2, which has the same length, the real dp
  // and dq fail the verify step like the other variants and can be compared.
  shifted_e   = key.copy({key.name, ", e + 2"});
  shifted_e.e = key.e + 2;
  if (sjp_key::bit_length(shifted_e.e) != key.ebits)
    tb_error($sformatf("e + 2 of %s is longer than e", key.name));
  variants = '{
      key,
      timing_variant(key, "dp and dq zero", '0, '0),
      timing_variant(key, "dp and dq all ones", top_value(half), top_value(half)),
      timing_variant(key, "dp and dq 0101", alternating, alternating),
      timing_variant(key, "dp and dq random", random_big(half), random_big(half)),
      shifted_e
  };
  labels = '{"real", "zero", "ones", "alternating", "random", "real_e_plus_2"};

  // In the large build a job beside the 4,096-bit stream takes several times
  // its unloaded duration, so only the zero and all-one exponents run there,
  // to stay within the time limit of one test run.
  loaded_last = PERF_LARGE ? 2 : variants.size() - 1;

  // Memory and register handshakes without random waits, so that every fixed
  // part of a job takes the same number of cycles
  env.mem.ready_percent = 100;
  env.mem.valid_percent = 100;
  env.mem.b_delay_max = 0;
  env.host.ready_percent = 100;
  env.wait_ready(READY_LIMIT);
  env.host.write_ok(REG_IRQ_ENABLE, 32'h1);

  // alone on the block
  foreach (variants[v]) begin
    sjp_cmd job;
    bit loaded;
    longint unsigned start;
    longint unsigned finish;
    timing_load(c, variants[v], -1, null, loaded);
    measured.push_back(0);
    alone.push_back(0);
    if (!loaded) continue;
    if (v == 0) job = env.make_signing_job(c, key, 0);
    else job = env.make_private_job(c, key.em[0], key.words());
    job.src  = operand_addr;
    job.note = variants[v].name;
    env.mem.watch_writes(job.dst, key.words());
    env.push_expect_ok(job);
    start = cycle;
    if (v == 0) env.track_signature(job);
    if (job.status_mask != 8'(1 << (v == 0 ? ST_OK : ST_VERIFY_FAIL)))
      tb_error($sformatf(
               "the model expects %s for %s, so the input must be changed",
               mask_names(
                   job.status_mask
               ),
               variants[v].name
               ));
    timing_wait(job, -1, null, private_limit(key.bits), finish);
    $display("perf: %s on context %0d alone: %0d cycles, %s", variants[v].name, c, finish - start,
             status_name(job.observed_status));
    if (v > 0 && env.mem.write_watch_log.size() != 0)
      tb_error($sformatf(
               "%0d beats were written to the result buffer of %s",
               env.mem.write_watch_log.size(),
               variants[v].name
               ));
    if (job.observed_status != (v == 0 ? ST_OK : ST_VERIFY_FAIL)) continue;
    alone[v] = finish - start;
    measured[v] = 1;
    $display("MEASURE crt_timing_%s_cycles=%0d", labels[v], alone[v]);
  end
  env.check_signatures();

  // every failing variant against the others
  for (int v = 1; v < variants.size(); v++) begin
    if (!measured[v]) continue;
    if (compared == 0 || alone[v] < shortest) shortest = alone[v];
    if (compared == 0 || alone[v] > longest) longest = alone[v];
    compared++;
  end
  if (compared < 2) begin
    tb_error($sformatf("%0d failing variants measured, so no durations were compared", compared));
  end else begin
    $display("MEASURE crt_timing_spread_cycles=%0d", longest - shortest);
    if (longest - shortest > TIMING_TOLERANCE)
      tb_error($sformatf(
               "RSA_PRIVATE takes %0d to %0d cycles depending on dp and dq, tolerance %0d",
               shortest,
               longest,
               TIMING_TOLERANCE
               ));
    if (measured[0])
      $display(
          "MEASURE crt_timing_pass_over_fail_cycles=%0d", longint'(alone[0]) - longint'(shortest)
      );
  end

  // beside a context streaming RSA_PUBLIC jobs, printed only
  env.load_and_commit(background, background_key);
  env.drain(DRAIN_LONG, "background key");
  repeat (2)
    env.push_expect_ok(
        env.make_job(background, env.model.random_below(background_key.n), background_key.words()));
  for (int v = 1; v <= loaded_last; v++) begin
    sjp_cmd job;
    bit loaded;
    longint unsigned start;
    longint unsigned finish;
    timing_load(c, variants[v], background, background_key, loaded);
    if (!loaded) continue;
    job = env.make_private_job(c, key.em[0], key.words());
    job.src = operand_addr;
    job.note = variants[v].name;
    env.mem.watch_writes(job.dst, key.words());
    env.push_expect_ok(job);
    start = cycle;
    timing_wait(job, background, background_key, 8 * private_limit(key.bits), finish);
    $display("perf: %s on context %0d beside %0d-bit jobs: %0d cycles, %s", variants[v].name, c,
             background_key.bits, finish - start, status_name(job.observed_status));
    if (env.mem.write_watch_log.size() != 0)
      tb_error($sformatf(
               "%0d beats were written to the result buffer of %s",
               env.mem.write_watch_log.size(),
               variants[v].name
               ));
    if (job.observed_status == ST_VERIFY_FAIL)
      $display("MEASURE crt_timing_loaded_%s_cycles=%0d", labels[v], finish - start);
  end
  env.drain(DRAIN_LONG, "background jobs");

  env.host.write_ok(REG_IRQ_ENABLE, 0);
  env.host.ready_percent = host_ready;
  env.mem.restore_speed();
endtask
