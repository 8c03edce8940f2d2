// Directed and random tests, included into tb_sjp_top

localparam int DRAIN_SHORT = 200_000;
localparam int DRAIN_LONG = 4_000_000;
localparam int READY_LIMIT = 2_000_000;

bit traffic_stop = 0;
bit traffic_private = 0;
sjp_key traffic_private_keys[$];

logic [31:0] config_value = 32'(LANES) | (32'(CONTEXTS) << 8) | (32'(MAX_BITS / 64) << 16);

// Reads ID with ARVALID raised in the cycle after rst_n is first sampled
// high (edge 1). ARREADY must rise after edge 3, so the read is accepted at
// edge 4.
task automatic read_first_cycle(string what);
  logic [31:0] data = 0;
  int accept_cycle = -1;
  int waited = 0;
  env.host.lock.get();
  @(posedge clk);
  @(negedge clk);
  host_if.araddr  = REG_ID;
  host_if.arprot  = 0;
  host_if.arvalid = 1;
  host_if.rready  = 1;
  #1;
  if (host_if.arready) tb_error($sformatf("%s: ARREADY high in the first cycle after reset", what));
  for (int i = 1; i <= 100; i++) begin
    @(negedge clk);
    #1;
    if (host_if.arready) begin
      accept_cycle = i;
      break;
    end
  end
  if (accept_cycle != 2)
    tb_error(
        $sformatf(
        "%s: read raised in the reset window accepted %0d cycles after it ended", what, accept_cycle
        ));
  @(negedge clk);
  host_if.arvalid = 0;
  forever begin
    #1;
    if (host_if.rvalid) begin
      data = host_if.rdata;
      break;
    end
    @(negedge clk);
    if (++waited > 100) break;
  end
  @(negedge clk);
  host_if.rready = 0;
  env.host.lock.put();
  if (data !== SJP_ID_VALUE)
    tb_error($sformatf("%s: first read of ID returned 0x%08x after %0d cycles", what, data, waited
             ));
endtask

task automatic check_status_counts(int outstanding, int completions, string what);
  logic [31:0] status;
  env.host.read(REG_STATUS, status);
  if (int'(status[12:8]) != outstanding || int'(status[20:16]) != completions)
    tb_error($sformatf(
             "%s: STATUS 0x%08x, expected %0d outstanding and %0d completions",
             what,
             status,
             outstanding,
             completions
             ));
endtask

task automatic wait_cycles(int count);
  repeat (count) @(negedge clk);
endtask

function automatic big_t top_value(int bits);
  return (big_t'(1) << bits) - 1;
endfunction

// Registers
task automatic test_registers();
  logic [31:0] value;
  env.wait_ready(READY_LIMIT);
  env.check_reg(REG_ID, SJP_ID_VALUE, "ID");
  env.check_reg(REG_VERSION, SJP_VERSION_VALUE, "VERSION");
  env.check_reg(REG_CONFIG, config_value, "CONFIG");
  env.check_reg(REG_STATUS, 32'h1, "STATUS idle");
  env.check_reg(REG_ERROR, 0, "ERROR");
  env.check_reg(REG_CPL_DATA, 0, "CPL_DATA empty");
  for (int c = 0; c < CONTEXTS; c++)
    env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h100, $sformatf("BANK[%0d] after reset", c));

  env.check_reg(12'h014, 0, "unmapped 0x014");
  env.check_reg(12'h0fc, 0, "unmapped 0x0fc");
  env.check_reg(12'hffc, 0, "unmapped 0xffc");
  if (CONTEXTS < 16) env.check_reg(REG_BANK_STATE + 12'(4 * CONTEXTS), 0, "BANK beyond CONTEXTS");

  env.host.write_ok(REG_ID, 32'h1234_5678);
  env.host.write_ok(12'h014, 32'hffff_ffff);
  env.host.write_ok(REG_CPL_POP, 0);
  env.check_reg(REG_ID, SJP_ID_VALUE, "ID after write");

  env.host.write_ok(REG_CMD_OP, 32'h00ab_0f03);
  env.host.write_ok(REG_CMD_SRC, 32'h1234_5678);
  env.host.write_ok(REG_CMD_DST, 32'h9abc_def0);
  env.check_reg(REG_CMD_SRC, 32'h1234_5678, "CMD_SRC readback");
  env.check_reg(REG_CMD_DST, 32'h9abc_def0, "CMD_DST readback");
  env.host.read(REG_CMD_OP, value);
  if (value[23:16] != 8'hab || value[11:8] != 4'hf || value[3:0] != 4'h3)
    tb_error($sformatf("CMD_OP readback 0x%08x", value));
  env.host.forget_shadow();

  // READY_EVENT and the interrupt
  env.host.read(REG_IRQ_STATUS, value);
  if (value[2:0] != 3'b100) tb_error($sformatf("IRQ_STAT 0x%08x after READY, expected 0x4", value));
  if (host_if.irq) tb_error("irq high with IRQ_EN 0");
  env.host.write_ok(REG_IRQ_ENABLE, 32'h4);
  env.check_reg(REG_IRQ_ENABLE, 32'h4, "IRQ_EN readback");
  wait_cycles(3);
  if (!host_if.irq) tb_error("irq low with READY_EVENT enabled");
  env.host.write_ok(REG_IRQ_STATUS, 32'h4);
  wait_cycles(3);
  if (host_if.irq) tb_error("irq high after READY_EVENT cleared");
  env.check_reg(REG_IRQ_STATUS, 0, "IRQ_STAT cleared");

  // CPL level bit
  env.host.write_ok(REG_IRQ_ENABLE, 32'h1);
  env.push_expect_ok(env.make(4'd9, 0));
  wait_cycles(200);
  env.host.read(REG_IRQ_STATUS, value);
  if (!value[0]) tb_error("IRQ_STAT.CPL not set with a completion queued");
  if (!host_if.irq) tb_error("irq low with CPL enabled and a completion queued");
  env.host.write_ok(REG_IRQ_STATUS, 32'h1);
  env.host.read(REG_IRQ_STATUS, value);
  if (!value[0]) tb_error("IRQ_STAT.CPL cleared by a write");
  env.drain(DRAIN_SHORT);
  wait_cycles(3);
  if (host_if.irq) tb_error("irq high with the completion queue empty");
  env.host.write_ok(REG_IRQ_ENABLE, 0);
endtask

// Reset and READY
task automatic test_reset_and_ready();
  logic [31:0] status;
  sjp_key key = env.key_of(1024);
  sjp_cmd job;
  read_first_cycle("reset_and_ready");
  env.host.read(REG_STATUS, status);
  if (status[0]) tb_error("READY already set right after reset");

  env.load_and_commit(0, key);
  job = env.make_job(0, key.sig[0], key.words());
  env.push_expect_ok(job);
  env.push_expect_ok(env.make_job(1 % CONTEXTS, 5, 16));
  env.push_expect_ok(env.make(4'd14, 2 % CONTEXTS));

  env.host.read(REG_STATUS, status);
  if (status[0]) tb_error("READY rose before the early commands could be checked");
  else begin
    check_status_counts(5, 0, "before READY");
    env.check_reg(REG_CPL_DATA, 0, "CPL_DATA before READY");
    env.check_reg(REG_BANK_STATE, 32'h100, "BANK[0] before READY");
  end

  env.wait_ready(READY_LIMIT);
  env.host.read(REG_IRQ_STATUS, status);
  if (!status[2]) tb_error("READY_EVENT not set after READY rose");
  env.drain(DRAIN_LONG);
  if (job.observed_status == ST_OK && env.mem.read_big(job.dst, key.words()) != key.em[0])
    tb_error("early job result differs from the vector's encoded message");
  check_status_counts(0, 0, "after drain");
endtask

// Key load and commit
task automatic test_key_load_commit_1024();
  sjp_key key = env.key_of(1024);
  int c = $urandom % CONTEXTS;
  int other = (c + 1) % CONTEXTS;
  env.wait_ready(READY_LIMIT);
  env.check_bank(c, 10, "reset");

  env.push_expect_ok(env.make_load(c, key));
  env.drain(DRAIN_LONG);
  env.check_bank(c, 1000, "after KEY_LOAD");
  env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h120, "slot 1 READY");

  env.push_expect_ok(env.make_commit(c));
  env.drain(DRAIN_SHORT);
  env.check_bank(c, 1000, "after KEY_COMMIT");
  env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h030, "slot 1 ACTIVE, shadow 0");
  env.push_expect_ok(env.make_job(c, 2, key.words()));
  env.drain(DRAIN_LONG);

  // two loads in a row replace the staged key
  env.push_expect_ok(env.make_load(c, key));
  env.push_expect_ok(env.make_load(c, key));
  env.drain(DRAIN_LONG);
  env.check_bank(c, 1000, "after two loads");
  env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h032, "slot 0 READY");

  env.push_expect_ok(env.make_commit(c));
  env.push_expect_ok(env.make_job(c, key.sig[1], key.words()));
  env.drain(DRAIN_LONG);
  env.check_bank(c, 50_000, "after second commit");
  env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h103, "slot 0 ACTIVE, old slot zeroized");

  env.push_expect_ok(env.make_commit(c));
  env.drain(DRAIN_SHORT);
  env.check_bank(c, 1000, "after commit without a READY slot");
  env.check_bank(other, 10, "other context untouched");
endtask

// RSA_PUBLIC on 1,024 bits
task automatic test_rsa_public_1024();
  sjp_key key = env.key_of(1024);
  sjp_cmd jobs[$];
  big_t inputs[$];
  int c = $urandom % CONTEXTS;
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(c, key);

  inputs = '{0, 1, key.n - 1, 2, key.sig[0], key.sig[1]};
  repeat (4) inputs.push_back(big_mod(wide_t'(random_big(1024)), key.n));
  foreach (inputs[i]) begin
    sjp_cmd job = env.make_job(c, inputs[i], key.words());
    jobs.push_back(job);
    env.push_expect_ok(job);
  end
  env.drain(DRAIN_LONG);
  if (env.model.modexp(key.sig[0], key.e, key.n) != key.em[0])
    tb_error("model disagrees with the vector file on sig0");
  if (jobs[4].observed_status == ST_OK && env.mem.read_big(jobs[4].dst, 16) != key.em[0])
    tb_error("RSA_PUBLIC(sig0) differs from EM0 of the vector file");
  if (jobs[5].observed_status == ST_OK && env.mem.read_big(jobs[5].dst, 16) != key.em[1])
    tb_error("RSA_PUBLIC(sig1) differs from EM1 of the vector file");
endtask

// RSA_PUBLIC at every size of the build, one context each
task automatic test_rsa_public_sizes();
  sjp_cmd jobs[$];
  sjp_key used[$];
  int index = 0;
  env.wait_ready(READY_LIMIT);
  foreach (env.keys[i]) begin
    sjp_key key = env.keys[i];
    int c = index % CONTEXTS;
    sjp_cmd job;
    env.load_and_commit(c, key);
    job = env.make_job(c, key.sig[0], key.words());
    env.push_expect_ok(job);
    jobs.push_back(job);
    used.push_back(key);
    env.push_expect_ok(env.make_job(c, key.n - 1, key.words()));
    index++;
    if (index % 4 == 0) env.drain(DRAIN_LONG);
  end
  env.drain(DRAIN_LONG);
  foreach (jobs[i]) begin
    if (jobs[i].observed_status == ST_OK && env.mem.read_big(
            jobs[i].dst, used[i].words()
        ) != used[i].em[0])
      tb_error($sformatf("%0d bits: result differs from the vector's EM", used[i].bits));
  end

  // one context changing size between back-to-back jobs
  if (env.keys.size() > 1) begin
    sjp_key small_key = env.keys[0];
    sjp_key large_key = env.keys[env.keys.size()-1];
    int c = CONTEXTS - 1;
    env.load_and_commit(c, small_key);
    env.push_expect_ok(env.make_job(c, small_key.sig[1], small_key.words()));
    env.load_and_commit(c, large_key);
    env.push_expect_ok(env.make_job(c, large_key.sig[1], large_key.words()));
    env.load_and_commit(c, small_key);
    env.push_expect_ok(env.make_job(c, small_key.n - 2, small_key.words()));
    env.drain(DRAIN_LONG);
  end
endtask

// Exponents 1, 3 and all ones, and N at the top of the size
task automatic test_exponents();
  sjp_key base = env.key_of(1024);
  logic [63:0] exponents[3] = '{64'd1, 64'd3, 64'hffff_ffff_ffff_ffff};
  sjp_key top_key = base.copy("N = 2^1024 - 1");
  int c = $urandom % CONTEXTS;
  env.wait_ready(READY_LIMIT);
  foreach (exponents[i]) begin
    sjp_key key = base.copy($sformatf("e = 0x%0h", exponents[i]));
    key.e = exponents[i];
    key.ebits = sjp_key::bit_length(exponents[i]);
    env.load_and_commit(c, key);
    env.push_expect_ok(env.make_job(c, 0, 16));
    env.push_expect_ok(env.make_job(c, 1, 16));
    env.push_expect_ok(env.make_job(c, key.n - 1, 16));
    env.push_expect_ok(env.make_job(c, random_big(1023), 16));
    env.drain(DRAIN_LONG);
  end

  // the model gives the load's status, and the jobs run on whichever key is then ACTIVE
  top_key.n  = top_value(1024);
  top_key.r2 = env.model.r2_of(1024, top_key.n);
  env.load_and_commit(c, top_key);
  env.push_expect_ok(env.make_job(c, top_key.n - 1, 16));
  env.push_expect_ok(env.make_job(c, big_mod(wide_t'(random_big(1024)), top_key.n), 16));
  env.drain(DRAIN_LONG);
endtask

// NO_KEY
task automatic test_no_key();
  sjp_key key = env.key_of(1024);
  int c = $urandom % CONTEXTS;
  env.wait_ready(READY_LIMIT);
  env.push_expect_ok(env.make_job(c, 3, 16));
  env.push_expect_ok(env.make_load(c, key));
  env.push_expect_ok(env.make_job(c, 3, 16));
  env.drain(DRAIN_LONG);
  env.push_expect_ok(env.make_commit(c));
  env.push_expect_ok(env.make_job(c, 3, 16));
  env.push_expect_ok(env.make_job((c + 1) % CONTEXTS, 3, 16));
  env.drain(DRAIN_LONG);
endtask

// BAD_COMMAND and context numbers taken modulo CONTEXTS
task automatic test_bad_command();
  sjp_key key = env.key_of(1024);
  int opcodes[$] = '{0, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
  env.wait_ready(READY_LIMIT);
  foreach (opcodes[i]) env.push_expect_ok(env.make(opcodes[i], i % CONTEXTS));
  env.drain(DRAIN_SHORT);

  if (CONTEXTS < 16) begin
    sjp_cmd cmd = env.make(4'd12, 1);
    cmd.context_field = CONTEXTS + 1;
    env.push_expect_ok(cmd);
    cmd = env.make_job(0, 9, 16);
    cmd.context_field = CONTEXTS;
    env.push_expect_ok(cmd);
    env.drain(DRAIN_LONG);
  end

  env.load_and_commit(0, key);
  env.push_expect_ok(env.make_job(0, 7, 16));
  env.push_expect_ok(env.make(4'd15, 0));
  env.push_expect_ok(env.make_job(0, 8, 16));
  env.drain(DRAIN_LONG);
endtask

// Command queue full: SLVERR and OVERFLOW
task automatic test_queue_full();
  logic [1:0] resp;
  logic [31:0] value;
  sjp_cmd extra;
  for (int i = 0; i < 16; i++) env.push_expect_ok(env.make(4'd13, i % CONTEXTS));
  env.host.read(REG_STATUS, value);
  if (value[0]) tb_error("READY rose before the queue could be filled");
  check_status_counts(16, 0, "16 pushed before READY");

  extra = env.make(4'd13, 0);
  env.push(extra, resp);
  if (resp != RESP_SLVERR) tb_error($sformatf("push 17 answered %0d, expected SLVERR", resp));
  env.check_reg(REG_ERROR, 1, "ERROR.OVERFLOW");
  env.host.read(REG_IRQ_STATUS, value);
  if (!value[1]) tb_error("IRQ_STAT.OVERFLOW not set");
  if (host_if.irq) tb_error("irq high with IRQ_EN 0");
  env.host.write_ok(REG_ERROR, 1);
  env.check_reg(REG_ERROR, 0, "ERROR after W1C");
  env.host.read(REG_IRQ_STATUS, value);
  if (value[1]) tb_error("IRQ_STAT.OVERFLOW still set after ERROR cleared");

  env.host.write_ok(REG_IRQ_ENABLE, 32'h2);
  env.push(extra, resp);
  if (resp != RESP_SLVERR) tb_error($sformatf("push 18 answered %0d, expected SLVERR", resp));
  wait_cycles(3);
  if (!host_if.irq) tb_error("irq low with OVERFLOW enabled");
  env.host.write_ok(REG_IRQ_STATUS, 32'h2);
  env.check_reg(REG_ERROR, 0, "ERROR after IRQ_STAT W1C");
  wait_cycles(3);
  if (host_if.irq) tb_error("irq high after OVERFLOW cleared");
  env.host.write_ok(REG_IRQ_ENABLE, 0);
  check_status_counts(16, 0, "refused pushes dropped");

  env.wait_ready(READY_LIMIT);
  env.drain(DRAIN_SHORT);
  check_status_counts(0, 0, "after drain");
endtask

// Completion queue full: completions wait, nothing is dropped
task automatic test_cpl_queue_full();
  logic [1:0] resp;
  logic [31:0] status;
  int waited = 0;
  env.wait_ready(READY_LIMIT);

  for (int i = 0; i < 16; i++) env.push_expect_ok(env.make(4'd11, i % 3));
  do begin
    wait_cycles(50);
    env.host.read(REG_STATUS, status);
    waited += 50;
  end while (status[20:16] != 16 && waited < DRAIN_SHORT);
  check_status_counts(0, 16, "16 completions queued");

  for (int i = 0; i < 16; i++) begin
    if (i % 4 == 1) env.push_expect_ok(env.make_job(1 % CONTEXTS, 100 + i, 16));
    else env.push_expect_ok(env.make(4'd11, i % 3));
  end
  wait_cycles(2000);
  check_status_counts(16, 16, "both queues full");
  env.push(env.make(4'd11, 0), resp);
  if (resp != RESP_SLVERR) tb_error($sformatf("push 33 answered %0d, expected SLVERR", resp));
  env.host.write_ok(REG_ERROR, 1);
  env.drain(DRAIN_LONG);
  check_status_counts(0, 0, "after drain");
endtask

// KEY_INVALID
task automatic test_key_invalid();
  sjp_key good = env.key_of(1024);
  sjp_key bad[$];
  sjp_key key;
  int c = $urandom % CONTEXTS;
  env.wait_ready(READY_LIMIT);

  key = good.copy("even N");
  key.n = good.n - 1;
  key.r2 = env.model.r2_of(1024, key.n);
  bad.push_back(key);
  key = good.copy("S = 1000");
  key.header_bits = 1000;
  bad.push_back(key);
  key = good.copy("S = 512");
  key.header_bits = 512;
  bad.push_back(key);
  key = good.copy("S above MAX_BITS");
  key.header_bits = MAX_BITS + 512;
  bad.push_back(key);
  key = good.copy("wrong R2");
  key.r2 = big_mod(wide_t'(good.r2 + 1), good.n);
  bad.push_back(key);
  key = good.copy("R2 = N");
  key.r2 = good.n;
  bad.push_back(key);
  key = good.copy("ebits 65");
  key.ebits = 65;
  bad.push_back(key);
  key = good.copy("ebits 0");
  key.ebits = 0;
  bad.push_back(key);
  key = good.copy("ebits 16 for 65537");
  key.ebits = 16;
  bad.push_back(key);
  key = good.copy("ebits 18 for 65537");
  key.ebits = 18;
  bad.push_back(key);
  key = good.marked_private("private key type, private fields zero");
  bad.push_back(key);
  key = good.copy("N = 1");
  key.n = 1;
  key.r2 = 0;
  bad.push_back(key);
  key = good.copy("N shares left channel 0");
  key.n = (random_big(992) | (big_t'(1) << 991) | 1) * big_t'(env.model.left_modulus(0));
  key.r2 = env.model.r2_of(1024, key.n);
  bad.push_back(key);
  key = good.copy("N shares left channel 32");
  key.n = (random_big(992) | (big_t'(1) << 991) | 1) * big_t'(env.model.left_modulus(32));
  key.r2 = env.model.r2_of(1024, key.n);
  bad.push_back(key);

  foreach (bad[i]) begin
    env.push_expect_ok(env.make_load(c, bad[i]));
    env.drain(DRAIN_LONG, bad[i].name);
    env.check_bank(c, 50_000, bad[i].name);
  end
  env.push_expect_ok(env.make_commit(c));
  env.drain(DRAIN_SHORT);

  // a failed load empties a READY slot
  env.push_expect_ok(env.make_load(c, good));
  env.push_expect_ok(env.make_load(c, bad[4]));
  env.push_expect_ok(env.make_commit(c));
  env.drain(DRAIN_LONG);
  env.check_bank(c, 50_000, "failed load over READY");

  env.load_and_commit(c, good);
  env.push_expect_ok(env.make_job(c, good.sig[0], 16));
  env.push_expect_ok(env.make_load(c, bad[0]));
  env.push_expect_ok(env.make_commit(c));
  env.push_expect_ok(env.make_job(c, good.sig[1], 16));
  env.drain(DRAIN_LONG);
  env.check_bank(c, 50_000, "ACTIVE kept");
endtask

// INPUT_RANGE
task automatic test_input_range();
  sjp_key key = env.key_of(1024);
  int c = $urandom % CONTEXTS;
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(c, key);
  env.push_expect_ok(env.make_job(c, key.n, 16));
  env.push_expect_ok(env.make_job(c, key.n + 1, 16));
  env.push_expect_ok(env.make_job(c, top_value(1024), 16));
  env.push_expect_ok(env.make_job(c, key.n - 1, 16));
  env.push_expect_ok(env.make_job(c, key.n + 12345, 16));
  env.drain(DRAIN_LONG);
endtask

// BUS_ERROR on operand reads, result writes and key reads
task automatic test_bus_error();
  sjp_key key = env.key_of(1024);
  int c = 0;
  int other = 1 % CONTEXTS;
  sjp_cmd job;
  sjp_cmd load;
  sjp_cmd neighbour;
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(c, key);
  if (other != c) env.load_and_commit(other, key);
  env.drain(DRAIN_LONG);

  job = env.make_job(c, 11, 16);
  job.status_mask = 8'(1 << ST_BUS_ERROR);
  job.check_untouched = 0;
  env.mem.add_error(job.src + 8 * 5, job.src + 8 * 5 + 7, 1, 0);
  env.push_expect_ok(job);
  neighbour = env.make_job(other, 12, 16);
  env.push_expect_ok(neighbour);
  env.push_expect_ok(env.make_job(c, 13, 16));
  env.drain(DRAIN_LONG, "read error");

  job = env.make_job(c, 14, 16);
  job.status_mask = 8'(1 << ST_BUS_ERROR);
  job.check_untouched = 0;
  env.mem.add_error(job.dst + 8 * 9, job.dst + 8 * 9 + 7, 0, 1);
  env.push_expect_ok(job);
  env.push_expect_ok(env.make_job(other, 15, 16));
  env.push_expect_ok(env.make_job(c, 16, 16));
  env.drain(DRAIN_LONG, "write error");

  load = env.make_load(c, key);
  load.status_mask = 8'(1 << ST_BUS_ERROR);
  env.mem.add_error(load.src + 8 * 7, load.src + 8 * 7 + 7, 1, 0);
  env.push_expect_ok(load);
  env.push_expect_ok(env.make_job(c, 17, 16));
  env.push_expect_ok(env.make_commit(c));
  env.push_expect_ok(env.make_job(other, 18, 16));
  env.drain(DRAIN_LONG, "key read error");
  env.check_bank(c, 50_000, "after key read error");

  env.mem.clear_errors();
  env.load_and_commit(c, key);
  env.push_expect_ok(env.make_job(c, 19, 16));
  env.drain(DRAIN_LONG, "after errors");
endtask

// Abort of waiting commands, pushed before READY
task automatic test_abort_waiting();
  sjp_key key = env.key_of(1024);
  int c = 2 % CONTEXTS;
  int other = 3 % CONTEXTS;
  sjp_context_state saved = env.ctx_state[c].copy();
  logic [31:0] status;

  env.load_and_commit(c, key);
  env.push_expect_ok(env.make_job(c, 21, 16));
  env.push_expect_ok(env.make(4'd15, c));
  env.push_expect_ok(env.make_job(c, 22, 16));
  env.push_expect_ok(env.make(4'd10, other));
  env.push_expect_ok(env.make_job(other, 23, 16));
  env.host.read(REG_STATUS, status);
  if (status[0]) tb_error("READY rose before the abort could be tested");

  env.host.write_ok(REG_ABORT, 32'(c));
  foreach (env.sb.pending[c][i]) begin
    env.sb.pending[c][i].status_mask  = 8'(1 << ST_ABORTED);
    env.sb.pending[c][i].check_result = 0;
  end
  env.ctx_state[c] = saved;

  env.push_expect_ok(env.make_job(c, 24, 16));
  env.push_expect_ok(env.make(4'd9, c));
  env.wait_ready(READY_LIMIT);
  env.drain(DRAIN_LONG, "aborted before READY");

  // abort of an idle context does nothing
  env.host.write_ok(REG_ABORT, 32'(other));
  wait_cycles(500);
  check_status_counts(0, 0, "abort of an idle context");
  env.check_reg(REG_CPL_DATA, 0, "no completion from an idle abort");

  env.load_and_commit(c, key);
  env.push_expect_ok(env.make_job(c, 25, 16));
  env.drain(DRAIN_LONG);
  env.check_bank(c, 50_000, "after abort and reload");
endtask

// Abort with a job running mid-ladder
task automatic test_abort_running();
  sjp_key key = env.keys[env.keys.size()-1];
  int c = $urandom % CONTEXTS;
  int other = (c + 1) % CONTEXTS;
  sjp_cmd jobs[$];
  sjp_cmd after;
  bit seen_abort = 0;
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(c, key);
  env.load_and_commit(other, key);
  env.drain(DRAIN_LONG);

  for (int i = 0; i < 4; i++) begin
    sjp_cmd job = env.make_job(c, random_big(key.bits - 1), key.words());
    jobs.push_back(job);
    env.push_expect_ok(job);
  end
  env.push_expect_ok(env.make_job(other, 31, key.words()));
  wait_cycles(3000);
  env.host.write_ok(REG_ABORT, 32'(c));
  foreach (jobs[i]) jobs[i].status_mask |= 8'(1 << ST_ABORTED);
  after = env.make_job(c, key.sig[0], key.words());
  env.push_expect_ok(after);
  env.drain(DRAIN_LONG);

  foreach (jobs[i]) begin
    if (jobs[i].observed_status == ST_ABORTED) seen_abort = 1;
    else if (seen_abort)
      tb_error($sformatf(
               "%s finished %s after an earlier job was aborted",
               jobs[i].describe(),
               status_name(
                   jobs[i].observed_status
               )
               ));
  end
  if (!seen_abort) tb_error("every job finished before the abort arrived, so none was aborted");
  if (after.observed_status == ST_OK && env.mem.read_big(after.dst, key.words()) != key.em[0])
    tb_error("job after the abort differs from the vector's EM");
endtask

// Random traffic

// Operand of a random job on the key the model holds ACTIVE, or on fallback
task automatic traffic_operand(sjp_key active, sjp_key fallback, int input_kind,
                               output big_t operand, output int words);
  big_t limit = (active != null) ? active.n : fallback.n;
  words = (active != null) ? active.words() : fallback.words();
  case (input_kind)
    0: operand = 0;
    1: operand = 1;
    2: operand = limit - 1;
    3: operand = big_mod(wide_t'(random_big(words * 64)), limit);
    default: operand = limit + $urandom_range(999, 0);
  endcase
  if (operand >= (big_t'(1) << (64 * words))) operand = limit - 1;
endtask

task automatic random_traffic(int count);
  sjp_cmd_gen gen = new(CONTEXTS);
  for (int i = 0; i < count && !traffic_stop; i++) begin
    sjp_cmd cmd;
    logic [1:0] resp;
    sjp_key key;
    sjp_key active;
    big_t operand;
    int words;
    if (!gen.randomize()) tb_error("randomize failed");
    key = env.keys[gen.key_pick%env.keys.size()];
    active = env.ctx_state[gen.context_index].active;

    // the private mix draws private keys on even picks
    if (traffic_private && gen.key_pick % 2 == 0)
      key = traffic_private_keys[(gen.key_pick/2)%traffic_private_keys.size()];
    if (gen.kind == 0 || (traffic_private && gen.kind == 5))
      traffic_operand(active, key, gen.input_kind, operand, words);
    case (gen.kind)
      0: begin
        if (traffic_private && active != null && active.is_private() && gen.key_pick % 2 == 0)
          cmd = env.make_private_job(gen.context_index, operand, words);
        else cmd = env.make_job(gen.context_index, operand, words);
      end
      1: cmd = env.make_load(gen.context_index, key);
      2: begin
        sjp_key broken = key.copy("random bad key");
        if (key.is_private()) begin
          case (gen.bad_pick)
            0: broken.q = key.q + 2;
            1: broken.qinv = env.model.reduce(key.qinv + 1, key.p);
            2: broken.r2p = env.model.reduce(key.r2p + 1, key.p);
            3: broken.r2q = key.q;
            4: broken.p = (key.p >> 1) | 1;
            default: begin
              broken.name = "random key with a wrong dp";
              broken.dp   = key.dp ^ 2;
            end
          endcase
        end else begin
          case (gen.bad_pick)
            0: broken.n = key.n - 1;
            1: broken.r2 = big_mod(wide_t'(key.r2 + 1), key.n);
            2: broken.ebits = 65;
            3: broken.header_bits = key.bits + 64;
            4: broken = key.marked_private("random bad key");
            default: broken.r2 = key.n;
          endcase
        end
        cmd = env.make_load(gen.context_index, broken);
      end
      3: cmd = env.make_commit(gen.context_index);
      4: cmd = env.make(4'(5 + gen.bad_pick), gen.context_index);
      default: begin
        if (traffic_private) cmd = env.make_private_job(gen.context_index, operand, words);
        else cmd = env.make(4'(5 + gen.bad_pick), gen.context_index);
      end
    endcase
    env.push(cmd, resp);
    if (resp == RESP_SLVERR) begin
      env.host.write_ok(REG_ERROR, 1);
      i--;
      wait_cycles(200);
    end else if (resp != RESP_OKAY) break;
    wait_cycles(gen.gap);
  end
endtask

task automatic drain_loop();
  while (!traffic_stop) begin
    logic [31:0] word;
    env.host.read(REG_CPL_DATA, word);
    if (!rst_n || traffic_stop) break;
    if (word[31]) begin
      env.host.write_ok(REG_CPL_POP, 0);
      if (!rst_n) break;
      env.sb.completion(word);
    end else wait_cycles(30);
  end
endtask

task automatic test_random();
  int count = 80;
  traffic_stop = 0;
  void'($value$plusargs("RANDOM_COUNT=%d", count));
  env.mem.ready_percent = 50;
  env.mem.valid_percent = 60;
  env.mem.b_delay_max   = 8;
  env.wait_ready(READY_LIMIT);
  for (int c = 0; c < CONTEXTS && c < 12; c += 2) begin
    if (traffic_private && c % 4 == 0)
      env.load_and_commit(c, traffic_private_keys[(c/4)%traffic_private_keys.size()]);
    else env.load_and_commit(c, env.keys[c%env.keys.size()]);
  end
  fork
    drain_loop();
  join_none
  random_traffic(count);
  for (int waited = 0; env.sb.outstanding > 0; waited += 100) begin
    if (waited > DRAIN_LONG * 4) begin
      tb_error($sformatf("random: %0d commands still outstanding", env.sb.outstanding));
      env.sb.report_left();
      env.sb.clear();
      break;
    end
    wait_cycles(100);
  end
  traffic_stop = 1;
  wait_cycles(200);
  env.mem.ready_percent = 70;
  env.mem.valid_percent = 75;
  env.mem.b_delay_max   = 4;
  $display("random: %0d completions checked, %0d refused pushes, %0d read and %0d write bursts",
           env.sb.checked, env.overflow_count, env.mem.bursts_read, env.mem.bursts_written);
endtask

// Reset in mid-traffic, an access in the first cycle after it, then a full job
task automatic test_reset_mid_traffic();
  sjp_key key = env.key_of(1024);
  traffic_stop = 0;
  env.wait_ready(READY_LIMIT);
  for (int c = 0; c < CONTEXTS && c < 6; c++) env.load_and_commit(c, env.keys[c%env.keys.size()]);
  fork
    drain_loop();
    random_traffic(1000);
  join_none
  wait_cycles(20_000 + $urandom % 20_000);
  traffic_stop = 1;
  apply_reset();
  read_first_cycle("reset in mid-traffic");
  wait_cycles(100);
  for (int c = 0; c < CONTEXTS; c++)
    env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h100, $sformatf("BANK[%0d] after reset", c));
  check_status_counts(0, 0, "after reset");
  env.check_reg(REG_CPL_DATA, 0, "CPL_DATA after reset");
  env.check_reg(REG_ERROR, 0, "ERROR after reset");
  env.push_expect_ok(env.make_job(0, 3, 16));
  env.push_expect_ok(env.make(4'd8, 1 % CONTEXTS));
  env.wait_ready(READY_LIMIT);
  env.drain(DRAIN_SHORT, "after reset");
  env.load_and_commit(0, key);
  env.push_expect_ok(env.make_job(0, key.sig[0], 16));
  env.drain(DRAIN_LONG);
endtask

// Largest key of the build with e all ones, so its jobs run long
function automatic sjp_key long_key();
  sjp_key key = env.keys[env.keys.size()-1].copy("largest N, e all ones");
  key.e = '1;
  key.ebits = 64;
  return key;
endfunction

function automatic sjp_key key_with_e(int bits, logic [63:0] e);
  sjp_key key = env.key_of(bits).copy($sformatf("%0d bits, e = %0d", bits, e));
  key.e = e;
  key.ebits = sjp_key::bit_length(e);
  return key;
endfunction

task automatic wait_bank(int c, logic [8:0] expected, int max_cycles, string what);
  logic [31:0] value;
  int waited = 0;
  forever begin
    env.host.read(REG_BANK_STATE + 12'(4 * c), value);
    if (value[8:0] == expected) break;
    wait_cycles(20);
    waited += 24;
    if (waited > max_cycles) begin
      tb_error($sformatf(
               "%s: BANK[%0d] reads 0x%03x, expected 0x%03x within %0d cycles",
               what,
               c,
               value[8:0],
               expected,
               max_cycles
               ));
      break;
    end
  end
endtask

task automatic expect_no_completion(string what);
  logic [31:0] status;
  env.host.read(REG_STATUS, status);
  if (status[20:16] != 0)
    tb_error($sformatf("%s: %0d completions already queued", what, status[20:16]));
endtask

// Commits queued behind a running job, as in the Command order example
task automatic test_load_commit_order();
  sjp_key k0 = long_key();
  sjp_key k1 = env.key_of(1024);
  sjp_key k2 = key_with_e(1536, 17);
  int c = 0;
  sjp_cmd j1;
  sjp_cmd j2;
  sjp_cmd j3;
  sjp_cmd j4;
  sjp_cmd commits[2];
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(c, k0);
  env.drain(DRAIN_LONG, "K0");

  j1 = env.make_job(c, random_big(k0.bits - 1), k0.words());
  env.push_expect_ok(j1);
  wait_cycles(2000);

  j2 = env.make_job(c, random_big(k0.bits - 1), k0.words());
  env.push_expect_ok(j2);
  env.push_expect_ok(env.make_load(c, k1));
  commits[0] = env.make_commit(c);
  env.push_expect_ok(commits[0]);
  j3 = env.make_job(c, k1.sig[0], k1.words());
  env.push_expect_ok(j3);
  env.push_expect_ok(env.make_load(c, k2));
  commits[1] = env.make_commit(c);
  env.push_expect_ok(commits[1]);
  j4 = env.make_job(c, big_mod(wide_t'(random_big(1536)), k2.n), k2.words());
  env.push_expect_ok(j4);
  expect_no_completion("J1 still running when the queue was pushed");

  env.drain(DRAIN_LONG, "load_commit_order");
  foreach (commits[i])
    if (commits[i].observed_status != ST_OK)
      tb_error($sformatf("commit %0d completed %s", i, status_name(commits[i].observed_status)));
  if (j3.observed_status == ST_OK && env.mem.read_big(j3.dst, k1.words()) != k1.em[0])
    tb_error("J3 did not run on K1");
  if (j2.observed_status != ST_OK || j4.observed_status != ST_OK)
    tb_error("J2 or J4 did not complete OK");
  env.check_bank(c, 50_000, "after both commits");
endtask

// A load waiting for its own pinned slot holds back no other context
task automatic test_load_waits_own_slot();
  sjp_key k0 = long_key();
  sjp_key staged = env.key_of(1024);
  sjp_key waiting_key = key_with_e(1024, 3);
  sjp_key other_key = key_with_e(1024, 5);
  int c = 0;
  int other = 1;
  sjp_cmd long_job;
  sjp_cmd other_job;
  sjp_cmd check_job;
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(c, k0);
  env.drain(DRAIN_LONG, "K0");
  env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h030, "K0 ACTIVE in slot 1");

  long_job = env.make_job(c, random_big(k0.bits - 1), k0.words());
  env.push_expect_ok(long_job);
  wait_cycles(1000);
  env.load_and_commit(c, staged);
  wait_bank(c, 9'h143, 400_000, "swap while the long job holds slot 1");

  // slot 1 is RETIRED and pinned, so this load must wait
  env.push_expect_ok(env.make_load(c, waiting_key));
  wait_cycles(500);
  env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h143, "second load waits for its RETIRED slot");

  env.push_expect_ok(env.make_load(other, other_key));
  env.push_expect_ok(env.make_commit(other));
  other_job = env.make_job(other, other_key.sig[1], other_key.words());
  env.push_expect_ok(other_job);
  env.drain_until(other_job, DRAIN_LONG, "context 1 behind a waiting load");
  if (long_job.observed_status >= 0)
    tb_error("context 0's long job completed before context 1's job");
  else
    env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h143,
                  "slot 1 still RETIRED with the job running");

  env.drain(DRAIN_LONG, "load_waits_own_slot");
  if (env.sb.finish_index(other_job) > env.sb.finish_index(long_job))
    tb_error($sformatf(
             "context 1's job completed at position %0d, after context 0's long job at %0d",
             env.sb.finish_index(
                 other_job
             ),
             env.sb.finish_index(
                 long_job
             )
             ));
  env.check_bank(c, 50_000, "waiting load staged after the pin was released");
  env.check_bank(other, 1000, "context 1");

  check_job = env.make_job(c, staged.sig[0], staged.words());
  env.push_expect_ok(check_job);
  env.push_expect_ok(env.make_commit(c));
  env.push_expect_ok(env.make_job(c, 7, waiting_key.words()));
  env.drain(DRAIN_LONG, "after the waiting load");
  env.check_bank(c, 50_000, "final");
endtask

// Two loads into an empty context, then commits with and without a READY slot
task automatic test_no_active_two_loads();
  sjp_key k1 = env.key_of(1536);
  sjp_key k2 = key_with_e(1024, 17);
  int c = 2 % CONTEXTS;
  int next = 3 % CONTEXTS;
  sjp_cmd job;
  sjp_cmd commit;
  env.wait_ready(READY_LIMIT);
  env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h100, "both slots EMPTY after reset");

  env.push_expect_ok(env.make_load(c, k1));
  env.drain(DRAIN_LONG, "K1");
  env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h120, "K1 READY in slot 1");
  env.push_expect_ok(env.make_load(c, k2));
  env.drain(DRAIN_LONG, "K2");
  env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h120, "K2 READY in slot 1");
  env.push_expect_ok(env.make_commit(c));
  env.drain(DRAIN_SHORT, "commit");
  env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h030, "K2 ACTIVE in slot 1");

  job = env.make_job(c, k2.sig[0], k2.words());
  env.push_expect_ok(job);
  env.drain(DRAIN_LONG, "job on K2");
  if (job.observed_status == ST_OK && env.mem.read_big(
          job.dst, k2.words()
      ) != env.model.modexp(
          k2.sig[0], 17, k2.n
      ))
    tb_error("job after two loads did not use K2");

  commit = env.make_commit(c);
  env.push_expect_ok(commit);
  env.drain(DRAIN_SHORT, "commit without a load");
  if (commit.observed_status != ST_KEY_INVALID)
    tb_error($sformatf("second commit completed %s", status_name(commit.observed_status)));
  env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h030, "failed commit changes nothing");
  env.push_expect_ok(env.make_job(c, big_mod(wide_t'(random_big(1024)), k2.n), k2.words()));
  env.drain(DRAIN_LONG, "job after the failed commit");
  env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h030, "K2 still ACTIVE");

  // the same sequence pushed back to back on another context
  if (next != c) begin
    env.push_expect_ok(env.make_load(next, k1));
    env.push_expect_ok(env.make_load(next, k2));
    env.push_expect_ok(env.make_commit(next));
    env.push_expect_ok(env.make_job(next, k2.sig[1], k2.words()));
    env.push_expect_ok(env.make_commit(next));
    env.push_expect_ok(env.make_job(next, 2, k2.words()));
    env.drain(DRAIN_LONG, "back to back");
    env.check_reg(REG_BANK_STATE + 12'(4 * next), 32'h030, "back to back: K2 ACTIVE");
  end
endtask

// Backdoor counts of the non-zero words of one bank
task automatic probe_bank(int bank, output int keystore_words, output int cram_words,
                          output int cram_lanes);
  keystore_words = keystore_nonzero_words(bank);
  foreach (cram_nonzero[l]) cram_nonzero[l] = -1;
  cram_probe_bank = bank;
  wait_cycles(3);
  cram_probe_bank = -1;
  wait_cycles(1);
  cram_words = 0;
  cram_lanes = 0;
  foreach (cram_nonzero[l]) begin
    if (cram_nonzero[l] != 0) begin
      cram_lanes++;
      cram_words += (cram_nonzero[l] < 0) ? 1 : cram_nonzero[l];
    end
  end
endtask

task automatic check_bank_zero(int bank, string what);
  int keystore_words;
  int cram_words;
  int cram_lanes;
  probe_bank(bank, keystore_words, cram_words, cram_lanes);
  if (keystore_words != 0)
    tb_error($sformatf("%s: key store bank %0d holds %0d non-zero words", what, bank, keystore_words
             ));
  if (cram_lanes != 0)
    tb_error($sformatf(
             "%s: constant RAM bank %0d holds %0d non-zero words in %0d lanes",
             what,
             bank,
             cram_words,
             cram_lanes
             ));
endtask

// Abort while KEY_LOAD is still fetching its blob from slow memory
task automatic test_abort_load_slow_memory();
  sjp_key key = env.keys[env.keys.size()-1];
  int c = 3 % CONTEXTS;
  sjp_context_state saved;
  sjp_cmd load;
  sjp_cmd job;
  int waited = 0;
  env.wait_ready(READY_LIMIT);
  saved = env.ctx_state[c].copy();

  env.mem.read_latency = 150;
  env.mem.valid_percent = 25;
  env.mem.ar_ready_percent = 20;
  env.mem.ar_gap = 60;
  load = env.make_load(c, key);
  env.mem.watch_reads(load.src, key.blob_words());
  env.push_expect_ok(load);
  while (env.mem.read_watch_beats < 3 && waited < 200_000) begin
    wait_cycles(1);
    waited++;
  end
  if (env.mem.read_watch_beats < 3) tb_error("KEY_LOAD did not start fetching its blob");
  env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h110, "slot 1 LOADING while fetching");
  env.host.write_ok(REG_ABORT, 32'(c));
  if (env.mem.read_watch_beats >= key.blob_words())
    tb_error("the whole blob was fetched before the abort was written");
  $display("abort after %0d of %0d blob words", env.mem.read_watch_beats, key.blob_words());
  load.status_mask = 8'(1 << ST_ABORTED);
  env.ctx_state[c] = saved;

  env.drain(DRAIN_LONG, "aborted load");
  env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h100, "slot EMPTY after the aborted load");
  check_bank_zero(2 * c, "aborted load, slot 0");
  check_bank_zero(2 * c + 1, "aborted load, slot 1");

  env.mem.restore_speed();
  env.load_and_commit(c, key);
  job = env.make_job(c, key.sig[0], key.words());
  env.push_expect_ok(job);
  env.drain(DRAIN_LONG, "reload after the abort");
  if (job.observed_status == ST_OK && env.mem.read_big(job.dst, key.words()) != key.em[0])
    tb_error("job after the reload differs from the vector's EM");
  env.check_bank(c, 50_000, "after the reload");

  // the same probe must see the reloaded key, or the zero check proves nothing
  begin
    int keystore_words;
    int cram_words;
    int cram_lanes;
    int active_bank = 2 * c + int'(!env.ctx_state[c].shadow_pointer);
    probe_bank(active_bank, keystore_words, cram_words, cram_lanes);
    $display("ACTIVE bank %0d: %0d key store words and %0d constant words in %0d lanes non-zero",
             active_bank, keystore_words, cram_words, cram_lanes);
    if (keystore_words == 0 || cram_lanes == 0)
      tb_error("backdoor probe does not see the ACTIVE key, so the zero check is void");
  end
endtask

// A commit that swapped behind a running job keeps OK through an abort
task automatic test_abort_after_swap();
  sjp_key k0 = long_key();
  sjp_key k1 = env.key_of(1024);
  int c = 1 % CONTEXTS;
  sjp_cmd running;
  sjp_cmd load;
  sjp_cmd commit;
  sjp_cmd waiting;
  sjp_cmd after;
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(c, k0);
  env.drain(DRAIN_LONG, "K0");

  running = env.make_job(c, random_big(k0.bits - 1), k0.words());
  env.push_expect_ok(running);
  wait_cycles(1000);
  load = env.make_load(c, k1);
  commit = env.make_commit(c);
  waiting = env.make_job(c, k1.sig[1], k1.words());
  env.push_expect_ok(load);
  env.push_expect_ok(commit);
  env.push_expect_ok(waiting);
  wait_bank(c, 9'h143, 400_000, "commit swaps behind the running job");
  expect_no_completion("long job still running at the abort");

  env.host.write_ok(REG_ABORT, 32'(c));
  running.status_mask = 8'(1 << ST_ABORTED);
  running.check_result = 0;
  waiting.status_mask = 8'(1 << ST_ABORTED);
  waiting.check_result = 0;
  after = env.make_job(c, k1.sig[0], k1.words());
  env.push_expect_ok(after);
  env.drain(DRAIN_LONG, "abort after swap");

  if (load.observed_status != ST_OK || commit.observed_status != ST_OK)
    tb_error($sformatf(
             "load completed %s and commit %s, both took effect before the abort",
             status_name(
                 load.observed_status
             ),
             status_name(
                 commit.observed_status
             )
             ));
  if (after.observed_status == ST_OK && env.mem.read_big(after.dst, k1.words()) != k1.em[0])
    tb_error("job after the abort did not use K1");
  env.check_bank(c, 50_000, "old slot zeroized after the aborted job");
endtask

// Reset while jobs write results and a load fetches its blob
task automatic test_reset_during_job();
  sjp_key key = env.key_of(1024);
  sjp_key big = env.keys[env.keys.size()-1];
  int other = 1 % CONTEXTS;
  int loader = 2 % CONTEXTS;
  sjp_cmd load;
  sjp_cmd jobs[$];
  int waited = 0;
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(0, key);
  env.load_and_commit(other, key);
  env.drain(DRAIN_LONG, "keys");

  for (int i = 0; i < 3; i++) begin
    env.push_expect_ok(env.make_job(0, big_mod(wide_t'(random_big(1024)), key.n), 16));
    env.push_expect_ok(env.make_job(other, big_mod(wide_t'(random_big(1024)), key.n), 16));
  end
  load = env.make_load(loader, big);
  env.mem.watch_reads(load.src, big.blob_words());
  env.push_expect_ok(load);

  // reset with the load under way and a write burst open
  while (!(env.mem.read_watch_beats > 0 && env.mem.writes_open > 0) && waited < 1_000_000) begin
    wait_cycles(1);
    waited++;
  end
  if (env.mem.read_watch_beats == 0 || env.mem.writes_open == 0)
    tb_error($sformatf(
             "no cycle with both a blob read and a write burst open (%0d blob beats)",
             env.mem.read_watch_beats
             ));
  $display("reset with %0d writes open, %0d read bursts open, %0d of %0d blob words read",
           env.mem.writes_open, env.mem.read_queue.size(), env.mem.read_watch_beats,
           big.blob_words());
  apply_reset();
  read_first_cycle("reset during a job");
  wait_cycles(100);
  for (int c = 0; c < CONTEXTS; c++)
    env.check_reg(REG_BANK_STATE + 12'(4 * c), 32'h100, $sformatf("BANK[%0d] after reset", c));
  check_status_counts(0, 0, "after reset");
  env.check_reg(REG_CPL_DATA, 0, "CPL_DATA after reset");

  env.load_and_commit(0, key);
  jobs.push_back(env.make_job(0, key.sig[0], key.words()));
  env.push_expect_ok(jobs[0]);
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(loader, big);
  jobs.push_back(env.make_job(loader, big.sig[1], big.words()));
  env.push_expect_ok(jobs[1]);
  env.drain(DRAIN_LONG, "after reset");
  if (jobs[0].observed_status != ST_OK || env.mem.read_big(jobs[0].dst, key.words()) != key.em[0])
    tb_error("1,024-bit job after reset differs from the vector's EM");
  if (jobs[1].observed_status != ST_OK || env.mem.read_big(jobs[1].dst, big.words()) != big.em[1])
    tb_error("largest job after reset differs from the vector's EM");
endtask

// Abort while the job writes its result
task automatic test_abort_writeback();
  sjp_key key = key_with_e(env.keys[env.keys.size()-1].bits, 3);
  int c = 2 % CONTEXTS;
  sjp_cmd job;
  sjp_cmd after;
  realtime cut;
  int late = 0;
  int early = 0;
  int blank = 0;
  int waited = 0;
  realtime first_late = 0;
  logic [31:0] first_late_addr = 0;
  env.wait_ready(READY_LIMIT);
  env.load_and_commit(c, key);
  env.drain(DRAIN_LONG, "key");

  env.mem.w_ready_percent = 10;
  job = env.make_job(c, random_big(key.bits - 1), key.words());
  env.mem.watch_writes(job.dst, key.words());
  env.push_expect_ok(job);
  while (env.mem.write_watch_data_beats == 0 && waited < 2_000_000) begin
    wait_cycles(1);
    waited++;
  end
  if (env.mem.write_watch_data_beats == 0) tb_error("the job never wrote its result");
  env.host.write_ok(REG_ABORT, 32'(c));
  cut = env.host.last_accept_time;
  job.status_mask = 8'(1 << ST_ABORTED);
  job.check_result = 0;
  job.check_untouched = 0;
  after = env.make_job(c, key.sig[0], key.words());
  env.push_expect_ok(after);
  env.drain(DRAIN_LONG, "abort during writeback");

  foreach (env.mem.write_watch_log[i]) begin
    if (env.mem.write_watch_log[i].strobe == 0) blank++;
    // the specification allows 8 cycles (10 ns each here) for the abort to
    // reach the write channel
    else if (env.mem.write_watch_log[i].presented > cut + 80) begin
      if (late == 0) begin
        first_late = env.mem.write_watch_log[i].presented;
        first_late_addr = env.mem.write_watch_log[i].addr;
      end
      late++;
    end else early++;
  end
  $display(
      "writeback: %0d beats presented before the abort, %0d with strobe 0, %0d data beats after it",
      early, blank, late);
  if (late > 0)
    tb_error($sformatf(
             "%0d result beats with a non-zero strobe first presented more than 8 cycles after the abort was accepted, the first (word %0d) %0.0f ns later",
             late,
             (first_late_addr - job.dst) / 8,
             first_late - cut
             ));
  if (early >= key.words()) tb_error("the whole result was written before the abort");
  if (after.observed_status == ST_OK && env.mem.read_big(
          after.dst, key.words()
      ) != env.model.modexp(
          key.sig[0], 3, key.n
      ))
    tb_error("job after the abort differs from the model");
  env.mem.restore_speed();
endtask
