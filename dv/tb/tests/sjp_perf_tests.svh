// Throughput and latency tests against the stated targets, included into tb_sjp_top

localparam bit PERF_LARGE = (LANES == 32 && CONTEXTS == 16 && MAX_BITS == 4096);
localparam int PERF_PRODUCT_TARGET = 340;
localparam int PERF_KEY_SETUP_TARGET = 25_000;
localparam real PERF_RATE_SHARE = 0.5;
localparam int PERF_POLL_LIMIT = 6_000_000;
localparam int PERF_SETTLE = 20_000;

// Montgomery products of one RSA_PUBLIC job
function automatic int ladder_products(int ebits);
  return 2 + 2 * (ebits - 1) + 1;
endfunction

function automatic sjp_key perf_key(sjp_key base, logic [63:0] e);
  sjp_key key = base.copy($sformatf("%0d bits, e = 0x%0h", base.bits, e));
  key.e = e;
  key.ebits = sjp_key::bit_length(e);
  return key;
endfunction

function automatic big_t perf_operand(sjp_key key);
  return big_mod(wide_t'(random_big(key.bits)), key.n);
endfunction

// Polls CPL_DATA until the completion of cmd arrives and returns the cycle
// at which it was read. Every completion on the way goes to the scoreboard.
task automatic perf_wait(sjp_cmd cmd, longint unsigned start, output longint unsigned finish);
  logic [31:0] word;
  forever begin
    env.host.read(REG_CPL_DATA, word);
    if (word[31]) begin
      finish = cycle;
      env.host.write_ok(REG_CPL_POP, 0);
      env.sb.completion(word);
      if (word[11:8] == 4'(cmd.context_index) && word[7:0] == 8'(cmd.tag) &&
          word[15:12] == 4'(cmd.opcode))
        return;
    end else if (cycle - start > PERF_POLL_LIMIT) begin
      tb_error($sformatf("%s: no completion after %0d cycles", cmd.describe(), PERF_POLL_LIMIT));
      finish = cycle;
      return;
    end
  end
endtask

// Loads and commits a key on each of the first count contexts
task automatic perf_load_contexts(int count, sjp_key key);
  for (int c = 0; c < count; c++) begin
    env.load_and_commit(c, key);
    if (env.sb.outstanding >= 12) env.drain(DRAIN_LONG);
  end
  env.drain(DRAIN_LONG);
endtask

// Product issue-to-issue time of one context, from two jobs of different ebits
task automatic test_perf_product_2048();
  sjp_key base = env.key_of(2048);
  sjp_key keys[2];
  int used[2];
  real mean[2] = '{0.0, 0.0};
  real per_product;
  int repeats = 3;
  if (base == null) begin
    tb_error("no 2,048-bit key in this build");
    return;
  end
  void'($value$plusargs("PERF_REPEATS=%d", repeats));
  keys[0] = perf_key(base, '1);
  keys[1] = perf_key(base, 64'd3);
  used[0] = $urandom % CONTEXTS;
  used[1] = (used[0] + 1) % CONTEXTS;
  env.wait_ready(READY_LIMIT);
  foreach (keys[k]) env.load_and_commit(used[k], keys[k]);
  env.drain(DRAIN_LONG);

  // one job at a time, the two keys alternating
  for (int i = 0; i < repeats; i++) begin
    foreach (keys[k]) begin
      sjp_cmd job = env.make_job(used[k], perf_operand(keys[k]), keys[k].words());
      longint unsigned start;
      longint unsigned finish;
      env.push_expect_ok(job);
      start = cycle;
      perf_wait(job, start, finish);
      $display("perf: ebits %0d job %0d on context %0d: %0d cycles", keys[k].ebits, i, used[k],
               finish - start);
      mean[k] += real'(finish - start) / real'(repeats);
    end
  end

  per_product = (mean[0] - mean[1]) / real'(ladder_products(64) - ladder_products(2));
  $display("MEASURE product_2048_job_ebits64_cycles=%0d", longint'(mean[0]));
  $display("MEASURE product_2048_job_ebits2_cycles=%0d", longint'(mean[1]));
  $display("MEASURE product_2048_cycles=%0.1f", per_product);
  if (!PERF_LARGE) $display("note: the product target applies to the large build only");
  else if (per_product > real'(PERF_PRODUCT_TARGET))
    tb_error($sformatf(
             "2,048-bit product takes %0.1f cycles issue to issue, target %0d",
             per_product,
             PERF_PRODUCT_TARGET
             ));
endtask

// Product rate of busy contexts, unloaded and while another context rotates its key
task automatic test_perf_half_rate();
  sjp_key base = env.key_of(2048);
  sjp_key job_key;
  int busy = (CONTEXTS > 4) ? 4 : CONTEXTS - 1;
  int loader = CONTEXTS - 1;
  int intervals = 2;
  int products = ladder_products(64);
  longint unsigned unloaded_at[16][$];
  longint unsigned loaded_at[16][$];
  longint unsigned start;
  longint unsigned loaded_start = 0;
  longint unsigned loaded_end = 0;
  int phase = 0;
  int commits = 0;
  int loads = 0;
  if (base == null) begin
    tb_error("no 2,048-bit key in this build");
    return;
  end
  void'($value$plusargs("PERF_INTERVALS=%d", intervals));
  job_key = perf_key(base, '1);
  env.wait_ready(READY_LIMIT);
  perf_load_contexts(busy, job_key);

  // two jobs queued on every busy context, refilled on each completion
  for (int c = 0; c < busy; c++)
    repeat (2) env.push_expect_ok(env.make_job(c, perf_operand(job_key), job_key.words()));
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
      if (ctx < busy && opcode == OP_RSA_PUBLIC) begin
        if (phase == 0) unloaded_at[ctx].push_back(now);
        else loaded_at[ctx].push_back(now);
        env.push_expect_ok(env.make_job(ctx, perf_operand(job_key), job_key.words()));
      end else if (ctx == loader && opcode == OP_KEY_LOAD) begin
        loads++;
      end else if (ctx == loader && opcode == OP_KEY_COMMIT) begin
        commits++;
        env.load_and_commit(loader, base);
      end

      for (int c = 0; c < busy; c++) begin
        if ((phase == 0 ? unloaded_at[c].size() : loaded_at[c].size()) < intervals + 1)
          all_done = 0;
      end
      if (all_done && phase == 0) begin
        // two load and commit pairs queued keep key setup busy without a gap
        env.load_and_commit(loader, base);
        loaded_start = cycle;
        env.load_and_commit(loader, base);
        phase = 1;
      end else if (all_done && phase == 1) begin
        loaded_end = now;
        phase = 2;
      end
    end else if (cycle - start > PERF_POLL_LIMIT) begin
      tb_error($sformatf("half rate: measurement not done after %0d cycles", PERF_POLL_LIMIT));
      break;
    end
  end
  $display("perf: %0d loads and %0d commits finished in the loaded window of %0d cycles", loads,
           commits, loaded_end - loaded_start);
  $display("MEASURE half_rate_commits=%0d", commits);
  if (phase == 2 && commits == 0)
    tb_error("no key commit finished while the loaded rates were measured");

  // rates in products per thousand cycles
  if (phase == 2) begin
    for (int c = 0; c < busy; c++) begin
      longint unsigned first_time = unloaded_at[c][0];
      int last = unloaded_at[c].size() - 1;
      real unloaded_rate;
      real loaded_rate;
      real ratio;
      unloaded_rate = 1000.0 * real'(last * products) / real'(unloaded_at[c][last] - first_time);
      last = loaded_at[c].size() - 1;
      loaded_rate = 1000.0 * real'(last * products) / real'(loaded_at[c][last] - loaded_at[c][0]);
      ratio = loaded_rate / unloaded_rate;
      $display("MEASURE half_rate_ctx%0d_unloaded_products_per_kcycle=%0.3f", c, unloaded_rate);
      $display("MEASURE half_rate_ctx%0d_loaded_products_per_kcycle=%0.3f", c, loaded_rate);
      $display("MEASURE half_rate_ctx%0d_ratio=%0.3f", c, ratio);
      if (ratio < PERF_RATE_SHARE)
        tb_error($sformatf(
                 "context %0d keeps %0.3f of its unloaded product rate during key rotation, target %0.2f",
                 c,
                 ratio,
                 PERF_RATE_SHARE
                 ));
    end
  end
  env.drain(DRAIN_LONG * 2, "half rate");
endtask

// Key setup time of a 2,048-bit key, alone and with every other context busy
task automatic test_perf_key_setup_loaded();
  sjp_key load_key = env.key_of(2048);
  sjp_key job_key = perf_key(env.keys[env.keys.size()-1], '1);
  int loader = CONTEXTS - 1;
  sjp_cmd load;
  sjp_cmd jobs[$];
  longint unsigned start;
  longint unsigned finish;
  longint unsigned unloaded;
  longint unsigned loaded;
  int beats_before;
  if (load_key == null) begin
    tb_error("no 2,048-bit key in this build");
    return;
  end
  env.wait_ready(READY_LIMIT);

  // no other traffic
  load = env.make_load(loader, load_key);
  env.push_expect_ok(load);
  start = cycle;
  perf_wait(load, start, finish);
  unloaded = finish - start;
  env.push_expect_ok(env.make_commit(loader));
  env.drain(DRAIN_SHORT);

  // every other context on a long job of the largest size
  perf_load_contexts(loader, job_key);
  beats_before = env.mem.beats_read;
  for (int c = 0; c < loader; c++) begin
    sjp_cmd job = env.make_job(c, perf_operand(job_key), job_key.words());
    jobs.push_back(job);
    env.push_expect_ok(job);
  end
  wait_cycles(PERF_SETTLE);

  // every job must have read its operand, so all of them are running
  if (env.mem.beats_read - beats_before < loader * job_key.words())
    tb_error($sformatf(
             "only %0d operand beats read before the load, %0d jobs of %0d words pushed",
             env.mem.beats_read - beats_before,
             loader,
             job_key.words()
             ));
  load = env.make_load(loader, load_key);
  env.push_expect_ok(load);
  start = cycle;
  perf_wait(load, start, finish);
  loaded = finish - start;

  // end the jobs early, they have served as load
  foreach (jobs[i]) jobs[i].status_mask |= 8'(1 << ST_ABORTED);
  foreach (jobs[i])
    if (jobs[i].observed_status >= 0)
      tb_error($sformatf("%s finished before the loaded key setup did", jobs[i].describe()));
  for (int c = 0; c < loader; c++) env.host.write_ok(REG_ABORT, 32'(c));
  env.drain(DRAIN_LONG, "key setup loaded");

  $display("MEASURE key_setup_2048_unloaded_cycles=%0d", unloaded);
  $display("MEASURE key_setup_2048_loaded_cycles=%0d (%0d contexts on %0d-bit jobs)", loaded,
           loader, job_key.bits);
  if (!PERF_LARGE) $display("note: the key setup target applies to the large build only");
  else begin
    if (unloaded > PERF_KEY_SETUP_TARGET)
      tb_error($sformatf(
               "unloaded key setup takes %0d cycles, target %0d", unloaded, PERF_KEY_SETUP_TARGET));
    if (loaded > PERF_KEY_SETUP_TARGET)
      tb_error($sformatf(
               "key setup with %0d busy contexts takes %0d cycles, target %0d",
               loader,
               loaded,
               PERF_KEY_SETUP_TARGET
               ));
  end
endtask
