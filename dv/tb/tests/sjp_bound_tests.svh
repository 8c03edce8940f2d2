// Moduli at the top of each size's bound, included into tb_sjp_top

// Odd candidates tried below 2^S before the test gives up
localparam int BOUND_CANDIDATES = 1024;

// A ladder for e all ones has 129 products against 35 for e = 65537, so we
// run it at one size only, 2,048 bits in both builds.
localparam int BOUND_ALL_ONES_BITS = 2048;

function automatic sjp_key bound_key(int bits, big_t n, logic [63:0] e);
  sjp_key key = new();
  key.name = $sformatf("N = 2^%0d - %0d, e = 0x%0h", bits, int'(top_value(bits) - n) + 1, e);
  key.bits = bits;
  key.header_bits = bits;
  key.key_type = 0;
  key.e = e;
  key.ebits = sjp_key::bit_length(e);
  key.n = n;
  key.r2 = env.model.r2_of(bits, n);
  key.has_vectors = 0;
  return key;
endfunction

// Pops completions until count more commands fit in the command queue
task automatic make_room(int count, string what);
  int waited = 0;
  while (env.sb.outstanding + count > 16) begin
    logic [31:0] word;
    env.host.read(REG_CPL_DATA, word);
    if (word[31]) begin
      env.host.write_ok(REG_CPL_POP, 0);
      env.sb.completion(word);
      waited = 0;
    end else begin
      wait_cycles(20);
      waited += 24;
      if (waited > DRAIN_LONG) begin
        tb_error($sformatf(
                 "%s: %0d commands outstanding, no completion for %0d cycles",
                 what,
                 env.sb.outstanding,
                 DRAIN_LONG
                 ));
        return;
      end
    end
  end
endtask

// Load, commit and the four bases 0, 1, N-1 and a random value below N
task automatic bound_jobs(int c, sjp_key key);
  big_t operand = big_mod(wide_t'(random_big(key.bits)), key.n);
  env.push_expect_ok(env.make_load(c, key));
  env.push_expect_ok(env.make_commit(c));
  env.push_expect_ok(env.make_job(c, 0, key.words()));
  env.push_expect_ok(env.make_job(c, 1, key.words()));
  env.push_expect_ok(env.make_job(c, key.n - 1, key.words()));
  env.push_expect_ok(env.make_job(c, operand, key.words()));
endtask

// N at the top of every size of the build
task automatic test_modulus_at_bound();
  int index = 0;
  bit all_ones_run = 0;
  env.wait_ready(READY_LIMIT);

  for (int bits = 1024; bits <= MAX_BITS; bits += 512) begin
    int   c = index % CONTEXTS;
    big_t top = top_value(bits);
    big_t n = env.model.largest_modulus(bits, BOUND_CANDIDATES);
    int   shared = env.model.shared_channel(bits, top);
    index++;

    // 2^S - 1 itself, with the status the model expects
    make_room(7, $sformatf("%0d bits", bits));
    if (n != top) begin
      sjp_key top_key = bound_key(bits, top, 64'h1_0001);
      int expected = env.model.key_status(bits, 0, 17, top_key.e, top_key.n, top_key.r2);
      env.push_expect_ok(env.make_load(c, top_key));
      $display("%0d bits: 2^%0d - 1 shares a factor with left channel %0d, its load expects %s",
               bits, bits, shared, status_name(expected));
    end
    if (n == 0) begin
      tb_error(
          $sformatf(
          "%0d bits: none of the %0d largest odd N passes the key check", bits, BOUND_CANDIDATES));
      continue;
    end
    if (n == top) $display("%0d bits: N = 2^%0d - 1 passes the key check", bits, bits);
    else
      $display(
          "%0d bits: N = 2^%0d - %0d is the largest that passes", bits, bits, int'(top - n) + 1
      );

    bound_jobs(c, bound_key(bits, n, 64'h1_0001));
    make_room(6, $sformatf("%0d bits", bits));
    bound_jobs(c, bound_key(bits, n, 64'd1));
    if (bits == BOUND_ALL_ONES_BITS) begin
      make_room(6, $sformatf("%0d bits, e all ones", bits));
      bound_jobs(c, bound_key(bits, n, '1));
      all_ones_run = 1;
    end
  end

  env.drain(DRAIN_LONG * 2, "modulus_at_bound");
  if (!all_ones_run)
    tb_error($sformatf(
             "no size of this build is %0d bits, so e all ones never ran", BOUND_ALL_ONES_BITS));
endtask
