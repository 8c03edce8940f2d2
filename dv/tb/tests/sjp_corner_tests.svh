// Private corner cases at every size of the build, included into tb_sjp_top after the private tests

// Part 0 loads the key at the top of each size with e all ones, signs EM0
// with it and runs base N-1. Part 1 loads a copy with e = 1 and dp = dq = 1,
// which gives its input back, and runs bases 0 and 1. Without
// +CORNER_PART both parts run, on two contexts at once.
task automatic test_private_corner_sizes();
  longint budget = 0;
  int part = -1;
  int sizes = 0;
  int expected = 0;
  int index = 0;
  void'($value$plusargs("CORNER_PART=%d", part));
  env.wait_ready(READY_LIMIT);

  for (int bits = 1024; bits <= MAX_BITS; bits += 512) begin
    sjp_key key;
    sjp_key unit_key;
    int c = index % CONTEXTS;
    int unit_c = (index + 1) % CONTEXTS;
    index += 2;
    if (!private_size_selected(bits)) continue;
    key = private_case($sformatf("top_emax_%0d", bits));
    if (key == null) continue;
    if (key.ebits != 64 || key.n >> (bits - 1) != 1)
      tb_error($sformatf("%s: e is not all ones or N is not %0d bits", key.name, bits));
    sizes++;

    make_room(8, key.name);
    if (part != 1) begin
      env.load_and_commit(c, key);
      env.push_signing_job(c, key, 0);
      env.push_expect_ok(env.make_private_job(c, key.n - 1, key.words()));
      budget += 2 * private_limit(bits);
      expected += 2;
    end
    if (part != 0) begin
      unit_key = key.copy($sformatf("%s, e = 1", key.name));
      unit_key.e = 1;
      unit_key.ebits = 1;
      unit_key.dp = 1;
      unit_key.dq = 1;
      env.load_and_commit(unit_c, unit_key);
      env.push_expect_ok(env.make_private_job(unit_c, 0, key.words()));
      env.push_expect_ok(env.make_private_job(unit_c, 1, key.words()));
      budget += 2 * private_limit(bits);
      expected += 2;
    end
  end

  env.drain(budget + DRAIN_SHORT, "private_corner_sizes");
  env.check_signatures();
  if (sizes == 0) tb_error("private_corner_sizes: no size of the build selected");
  if (env.sb.compared != expected)
    tb_error($sformatf(
             "private_corner_sizes: %0d results compared, expected %0d", env.sb.compared, expected
             ));
endtask
