// Requests that meet at one edge, included into tb_sjp_top

localparam int SAME_DELAY_LIMIT = 64;
localparam int SAME_LOAD_START = 64;

// Edges from a write's AW and W handshake to the rise of its bvalid, for
// CMD_PUSH and for every other register
int same_write_latency = -1;
int same_push_latency = -1;

function automatic int completions_of(logic [31:0] status);
  return int'(status[20:16]);
endfunction

function automatic int outstanding_of(logic [31:0] status);
  return int'(status[12:8]);
endfunction

// Writes that take effect at the given edges, and one read whose AR
// handshake falls at read_at (0 for none). Fails if the slave slips any of
// them. A refused push answers an edge sooner than a taken one, at the edge
// where it was decided, so it takes effect an edge before its target.
task automatic same_access(longint unsigned effect_at[$], logic [11:0] addr[$],
                           logic [31:0] data[$], longint unsigned read_at, logic [11:0] read_addr,
                           output logic [1:0] resp[$], output logic [31:0] read_data,
                           input string what);
  longint unsigned write_at[$];
  longint unsigned write_edge[$];
  longint unsigned read_edge;
  foreach (effect_at[i])
    write_at.push_back(effect_at[i] - longint'((addr[i] == REG_CMD_PUSH) ? same_push_latency :
                                                                            same_write_latency));
  env.host.timed_access(write_at, addr, data, read_at, read_addr, write_edge, resp, read_edge,
                        read_data);
  foreach (effect_at[i]) begin
    longint unsigned wanted = effect_at[i];
    if (addr[i] == REG_CMD_PUSH && i < resp.size() && resp[i] == RESP_SLVERR)
      wanted -= longint'(same_push_latency - same_write_latency);
    if (i >= write_edge.size() || write_edge[i] != wanted)
      tb_error($sformatf("%s: write %0d took effect at edge %0d, wanted %0d", what, i,
                         (i < write_edge.size()) ? write_edge[i] : 0, wanted));
  end
  if (read_at != 0 && read_edge != read_at)
    tb_error($sformatf("%s: read handshake at edge %0d, wanted %0d", what, read_edge, read_at));
endtask

// A push needs READY for its completion, so the ready test skips it
task automatic same_calibrate(bit with_push);
  longint unsigned write_at[$];
  longint unsigned write_edge[$];
  logic [11:0] addr[$] = '{REG_IRQ_ENABLE};
  logic [31:0] data[$] = '{32'h0};
  logic [1:0] resp[$];
  longint unsigned read_edge;
  logic [31:0] read_data;
  sjp_cmd cmd;
  write_at.push_back(env.host.edges + 4);
  env.host.timed_access(write_at, addr, data, 0, 0, write_edge, resp, read_edge, read_data);
  same_write_latency = int'(write_edge[0] - write_at[0]);
  $display("same_cycle: bvalid rises %0d edges after the AW and W handshake",
           same_write_latency);
  if (!with_push) return;
  cmd = same_bad(0);
  same_set_op(cmd);
  write_at[0] = env.host.edges + 4;
  addr[0] = REG_CMD_PUSH;
  env.host.timed_access(write_at, addr, data, 0, 0, write_edge, resp, read_edge, read_data);
  same_push_latency = int'(write_edge[0] - write_at[0]);
  same_accept(cmd);
  env.drain(DRAIN_SHORT, "push calibration");
  $display("same_cycle: bvalid of a push rises %0d edges after the AW and W handshake",
           same_push_latency);
endtask

task automatic same_wait_completions(int count, string what);
  logic [31:0] status;
  int waited = 0;
  forever begin
    env.host.read(REG_STATUS, status);
    if (completions_of(status) == count) break;
    wait_cycles(10);
    waited += 14;
    if (waited > DRAIN_SHORT) begin
      tb_error($sformatf("%s: STATUS 0x%08x, %0d completions never queued", what, status, count));
      break;
    end
  end
endtask

// Pops the head into the scoreboard
task automatic same_pop(string what);
  logic [31:0] word;
  env.host.read(REG_CPL_DATA, word);
  if (!word[31]) tb_error($sformatf("%s: completion queue empty", what));
  else begin
    env.host.write_ok(REG_CPL_POP, 0);
    env.sb.completion(word);
  end
endtask

// A pushed unknown opcode, which completes BAD_COMMAND without lane work
function automatic sjp_cmd same_bad(int c);
  sjp_cmd cmd = env.make(4'd13, c);
  cmd.id = env.next_id++;
  return cmd;
endfunction

task automatic same_set_op(sjp_cmd cmd);
  env.host.write_ok(REG_CMD_OP, cmd.op_word());
  env.host.shadow_op = cmd.op_word();
endtask

function automatic void same_accept(sjp_cmd cmd);
  env.predict(cmd);
  env.sb.add(cmd);
endfunction

// Edges from a push taking effect to its completion entering the queue,
// found with STATUS reads at chosen edges. The queue holds occupancy
// completions before and after each probe. Returns -1 if two probes of one
// edge disagree.
task automatic same_entry_delay(int c, int occupancy, output int delay);
  int low = 1;
  int high = SAME_DELAY_LIMIT;
  while (low < high) begin
    int middle = (low + high) / 2;
    bit entered;
    same_probe_entry(c, occupancy, middle, entered);
    if (entered) high = middle;
    else low = middle + 1;
  end
  delay = low - 1;
  for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
    bit entered_at;
    bit entered_before;
    same_probe_entry(c, occupancy, low, entered_at);
    same_probe_entry(c, occupancy, low - 1, entered_before);
    if (!entered_at || (low > 1 && entered_before)) delay = -1;
  end
endtask

// One push and a STATUS read offset edges after it takes effect
task automatic same_probe_entry(int c, int occupancy, int offset, output bit entered);
  sjp_cmd cmd = same_bad(c);
  logic [1:0] resp[$];
  logic [31:0] status;
  longint unsigned push_at;
  same_set_op(cmd);
  push_at = env.host.edges + 6;
  same_access('{push_at}, '{REG_CMD_PUSH}, '{32'h0}, push_at + offset, REG_STATUS, resp, status,
              "entry probe");
  if (resp[0] != RESP_OKAY) tb_error("entry probe: push refused");
  same_accept(cmd);
  entered = (completions_of(status) == occupancy + 1);
  same_wait_completions(occupancy + 1, "entry probe");
  same_pop("entry probe");
endtask

// Host port meetings: a read with a write, a pop with a completion entering,
// a push with a completion freeing its entry, and OVERFLOW against a push
task automatic test_same_cycle_registers();
  logic [1:0] resp[$];
  logic [31:0] value;
  logic [31:0] head;
  longint unsigned at;
  int delay_empty;
  int delay_one;
  int delay_full = -1;
  int earliest;
  int delay_busy;
  sjp_cmd cmd;
  sjp_cmd waiting[$];
  sjp_cmd stuck[$];
  sjp_key busy_key = long_key();
  int c = 0;
  int high_c = CONTEXTS - 1;
  int busy = 1;
  env.wait_ready(READY_LIMIT);
  same_calibrate(1);
  earliest = 2 + same_write_latency;

  // IRQ_EN read at the edge its write takes effect
  at = env.host.edges + 8;
  same_access('{at}, '{REG_IRQ_ENABLE}, '{32'h2}, at, REG_IRQ_ENABLE, resp, value, "IRQ_EN");
  if (value != 0) tb_error($sformatf("IRQ_EN read with its write returned 0x%08x, expected 0", value));
  env.check_reg(REG_IRQ_ENABLE, 32'h2, "IRQ_EN after the write");
  env.host.write_ok(REG_IRQ_ENABLE, 0);

  // CPL_DATA read at the edge of a CPL_POP returns the popped head
  for (int i = 0; i < 3; i++) env.push_expect_ok(env.make(4'd13, c));
  same_wait_completions(3, "three completions");
  env.host.read(REG_CPL_DATA, head);
  at = env.host.edges + 8;
  same_access('{at}, '{REG_CPL_POP}, '{32'h0}, at, REG_CPL_DATA, resp, value, "CPL_DATA with CPL_POP");
  if (value !== head)
    tb_error($sformatf("CPL_DATA read with CPL_POP returned 0x%08x, the head was 0x%08x", value, head));
  env.sb.completion(head);
  check_status_counts(0, 2, "after the pop");
  env.drain(DRAIN_SHORT, "CPL_DATA with CPL_POP");

  // CPL_POP at the edge a completion enters the queue
  same_entry_delay(c, 0, delay_empty);
  env.push_expect_ok(env.make(4'd13, c));
  same_wait_completions(1, "one queued");
  same_entry_delay(c, 1, delay_one);
  env.drain(DRAIN_SHORT, "entry delays");
  $display("same_cycle: a push's completion enters %0d edges after it (%0d with one queued)",
           delay_empty, delay_one);
  if (delay_empty < 0 || delay_one < 0)
    tb_error("same_cycle: completion entry is not at a repeatable edge, so the pop cannot be lined up");
  else if (delay_empty < earliest || delay_one < earliest)
    tb_error($sformatf("same_cycle: completion enters %0d edges after its push, before the next write can take effect",
                       delay_empty));
  else begin
    // one completion queued: the pop takes the old head and the new one stays
    env.push_expect_ok(env.make(4'd13, c));
    same_wait_completions(1, "old head");
    env.host.read(REG_CPL_DATA, head);
    cmd = same_bad(c);
    same_set_op(cmd);
    at = env.host.edges + 8;
    same_access('{at, at + delay_one}, '{REG_CMD_PUSH, REG_CPL_POP}, '{32'h0, 32'h0},
                at + delay_one + 1, REG_STATUS, resp, value, "pop with one queued");
    same_accept(cmd);
    env.sb.completion(head);
    if (completions_of(value) != 1 || outstanding_of(value) != 0)
      tb_error($sformatf("pop at the edge a completion enters behind one: STATUS 0x%08x, expected 1 queued", value));
    env.host.read(REG_CPL_DATA, value);
    if (!value[31] || value[7:0] != cmd.tag[7:0])
      tb_error($sformatf("pop at the edge a completion enters behind one: head 0x%08x, expected tag 0x%02x", value, cmd.tag));
    env.drain(DRAIN_SHORT, "pop with one queued");

    // empty queue: the pop is ignored and the new completion is the head
    cmd = same_bad(c);
    same_set_op(cmd);
    at = env.host.edges + 8;
    same_access('{at, at + delay_empty}, '{REG_CMD_PUSH, REG_CPL_POP}, '{32'h0, 32'h0},
                at + delay_empty + 1, REG_STATUS, resp, value, "pop of an empty queue");
    same_accept(cmd);
    if (completions_of(value) != 1)
      tb_error($sformatf("pop at the edge a completion enters an empty queue: STATUS 0x%08x, expected 1 queued", value));
    env.drain(DRAIN_SHORT, "pop of an empty queue");
  end

  // full queue: a waiting completion enters at a later edge than the pop
  for (int i = 0; i < 16; i++) env.push_expect_ok(env.make(4'd13, c));
  same_wait_completions(16, "full queue");
  cmd = env.make(4'd13, c);
  env.push_expect_ok(cmd);
  wait_cycles(200);
  check_status_counts(1, 16, "one completion waiting on the full queue");
  env.host.read(REG_CPL_DATA, head);
  at = env.host.edges + 8;
  same_access('{at}, '{REG_CPL_POP}, '{32'h0}, at + 1, REG_STATUS, resp, value, "pop of a full queue");
  env.sb.completion(head);
  if (completions_of(value) != 15 || outstanding_of(value) != 1)
    tb_error($sformatf("edge after a pop of the full queue: STATUS 0x%08x, expected 15 queued and 1 outstanding", value));

  // edges from that pop to the waiting completion entering
  for (int offset = 2; offset <= SAME_DELAY_LIMIT && delay_full < 0; offset++) begin
    same_wait_completions(16, "full again");
    cmd = env.make(4'd13, c);
    env.push_expect_ok(cmd);
    wait_cycles(100);
    env.host.read(REG_CPL_DATA, head);
    at = env.host.edges + 8;
    same_access('{at}, '{REG_CPL_POP}, '{32'h0}, at + offset, REG_STATUS, resp, value, "pop of a full queue");
    env.sb.completion(head);
    if (completions_of(value) == 16) delay_full = offset - 1;
  end
  $display("same_cycle: a waiting completion enters %0d edges after the pop that frees its entry",
           delay_full);
  same_wait_completions(16, "full before the waiting pushes");

  // 16 outstanding behind the full queue, alternately on a high and a low context
  for (int i = 0; i < 16; i++) begin
    cmd = env.make(4'd13, (i % 2 == 0) ? high_c : c);
    env.push_expect_ok(cmd);
    waiting.push_back(cmd);
  end
  wait_cycles(200);
  check_status_counts(16, 16, "16 waiting on the full queue");

  // OVERFLOW cleared after a refused push, and set by a push refused after the clear
  cmd = same_bad(c);
  same_set_op(cmd);
  at = env.host.edges + 8;
  same_access('{at, at + earliest}, '{REG_CMD_PUSH, REG_ERROR}, '{32'h0, 32'h1}, 0, 0, resp, value,
              "refused push, then ERROR clear");
  if (resp[0] != RESP_SLVERR) tb_error("push with 16 outstanding was not refused");
  env.check_reg(REG_ERROR, 0, "ERROR cleared right after a refused push");
  env.host.read(REG_IRQ_STATUS, value);
  if (value[1]) tb_error("IRQ_STAT.OVERFLOW set after ERROR was cleared");
  at = env.host.edges + 8;
  same_access('{at, at + 2 + same_push_latency}, '{REG_IRQ_STATUS, REG_CMD_PUSH}, '{32'h2, 32'h0}, 0, 0, resp,
              value, "IRQ_STAT clear, then refused push");
  if (resp[1] != RESP_SLVERR) tb_error("push with 16 outstanding was not refused");
  env.check_reg(REG_ERROR, 1, "OVERFLOW set by a push refused right after the clear");
  env.host.read(REG_IRQ_STATUS, value);
  if (!value[1]) tb_error("IRQ_STAT.OVERFLOW clear after a push refused right after its clear");
  at = env.host.edges + 8;
  same_access('{at, at + earliest}, '{REG_CMD_PUSH, REG_IRQ_STATUS}, '{32'h0, 32'h2}, 0, 0, resp,
              value, "refused push, then IRQ_STAT clear");
  if (resp[0] != RESP_SLVERR) tb_error("push with 16 outstanding was not refused");
  env.check_reg(REG_ERROR, 0, "OVERFLOW cleared through IRQ_STAT right after a refused push");
  env.overflow_count += 3;

  // the waiting completions enter in the order they became ready, across contexts
  env.drain(DRAIN_SHORT, "same_cycle_registers");
  for (int i = 1; i < waiting.size(); i++)
    if (env.sb.finish_index(waiting[i]) < env.sb.finish_index(waiting[i-1]))
      tb_error($sformatf("%s entered the queue before %s, which waited longer",
                         waiting[i].describe(), waiting[i-1].describe()));

  // A push at the edge a completion frees an entry is refused, and one edge
  // later it is taken. 15 jobs stay outstanding behind a long job of
  // another context, and an unknown opcode is the 16th.
  env.load_and_commit(busy, busy_key);
  env.drain(DRAIN_LONG, "long key");
  for (int i = 0; i < 15; i++) begin
    cmd = abort_job(busy, busy_key);
    env.push_expect_ok(cmd);
    stuck.push_back(cmd);
  end
  same_entry_delay(c, 0, delay_busy);
  $display("same_cycle: with 15 jobs outstanding a push's completion enters %0d edges after it",
           delay_busy);
  if (delay_busy + 1 < 2 + same_push_latency)
    tb_error($sformatf("same_cycle: completion enters %0d edges after its push, before a second push can take effect",
                       delay_busy));
  else begin
    for (int late = 0; late < 2; late++) begin
      sjp_cmd trigger = same_bad(c);
      sjp_cmd second = same_bad(c);
      same_set_op(trigger);
      second.tag = trigger.tag;
      at = env.host.edges + 8;
      same_access('{at, at + delay_busy + 1 + late}, '{REG_CMD_PUSH, REG_CMD_PUSH}, '{32'h0, 32'h0},
                  0, 0, resp, value, "push as an entry frees");
      same_accept(trigger);
      if (late == 0) begin
        if (resp[1] != RESP_SLVERR)
          tb_error($sformatf("push at the edge a completion freed its entry answered %0d, expected SLVERR", resp[1]));
        env.check_reg(REG_ERROR, 1, "OVERFLOW after the refused push");
        env.host.write_ok(REG_ERROR, 1);
      end else begin
        if (resp[1] != RESP_OKAY)
          tb_error($sformatf("push an edge after a completion freed its entry answered %0d, expected OKAY", resp[1]));
        else same_accept(second);
      end
      env.drain_until(trigger, DRAIN_SHORT, "push as an entry frees");
      if (late && resp[1] == RESP_OKAY) env.drain_until(second, DRAIN_SHORT, "push as an entry frees");
    end
  end
  env.host.write_ok(REG_ABORT, 32'(busy));
  foreach (stuck[i]) begin
    stuck[i].status_mask  = 8'(1 << ST_ABORTED);
    stuck[i].check_result = 0;
  end
  env.drain(DRAIN_LONG, "same_cycle_registers");
  check_status_counts(0, 0, "after drain");
endtask

// A write of IRQ_STAT that clears READY_EVENT at the edge READY rises. The
// first run finds the rise from irq, and each later run resets the block
// and writes one edge later, reading STATUS at the edge after the write.
// The write met the rise when that read is the first to see READY.
task automatic test_same_cycle_ready();
  longint unsigned base = env.host.edges;
  longint unsigned rise = 0;
  longint unsigned offset;
  logic [1:0] resp[$];
  logic [31:0] status;
  logic [31:0] event_bits;
  bit before_seen = 0;
  bit met = 0;
  same_calibrate(0);
  env.host.write_ok(REG_IRQ_ENABLE, 32'h4);
  for (int waited = 0; waited < READY_LIMIT && !host_if.irq; waited++) wait_cycles(1);
  if (!host_if.irq) begin
    tb_error("same_cycle_ready: irq never rose for READY_EVENT");
    return;
  end
  rise = env.host.edges - base;
  $display("same_cycle_ready: irq rose %0d edges after reset", rise);

  for (offset = rise - 3; offset <= rise + 1 && !met; offset++) begin
    apply_reset();
    base = env.host.edges;
    env.host.wait_edge(base + offset - 20);
    same_access('{base + offset}, '{REG_IRQ_STATUS}, '{32'h4}, base + offset + 1, REG_STATUS,
                resp, status, "IRQ_STAT write at the rise of READY");
    env.wait_ready(READY_LIMIT);
    env.host.read(REG_IRQ_STATUS, event_bits);
    if (!status[0]) begin
      before_seen = 1;
      if (!event_bits[2])
        tb_error($sformatf("READY_EVENT clear %0d edges after reset, before READY rose, left it clear",
                           offset));
    end else if (!before_seen) begin
      tb_error($sformatf("same_cycle_ready: READY already set %0d edges after reset, the write cannot be placed before it",
                         offset));
      break;
    end else begin
      met = 1;
      $display("same_cycle_ready: READY rose %0d edges after reset, with the IRQ_STAT write", offset);
      if (!event_bits[2]) tb_error("READY_EVENT cleared by a write at the edge READY rose");
    end
  end
  if (!met) tb_error("same_cycle_ready: the IRQ_STAT write never met the rise of READY");
  env.host.write_ok(REG_IRQ_ENABLE, 0);
  env.host.write_ok(REG_IRQ_STATUS, 32'h4);
endtask

// Loads the next key of the rotation into the shadow slot and waits for its completion
task automatic same_stage(int c, sjp_key key, string what);
  sjp_cmd load = env.make_load(c, key);
  env.push_expect_ok(load);
  env.drain_until(load, DRAIN_LONG, what);
  if (load.observed_status != ST_OK) tb_error($sformatf("%s: load completed %s", what,
                                                        status_name(load.observed_status)));
endtask

// Model state after a rotation's load, before its commit
sjp_context_state same_saved;

// A load pushed at a chosen edge with a commit right behind it, and a BANK
// read or an ABORT write at a given number of edges after the load's push
// (0 for none). Returns whether the read saw the swap.
task automatic same_rotation(int c, sjp_key key, int read_offset, int abort_offset,
                             output bit swapped, output sjp_cmd load, output sjp_cmd commit);
  logic [1:0] resp[$];
  logic [31:0] bank = 0;
  longint unsigned at;
  longint unsigned none[$];
  logic [11:0] no_addr[$];
  logic [31:0] no_data[$];
  bit pointer = env.ctx_state[c].shadow_pointer;
  load = env.make_load(c, key);
  env.host.write_ok(REG_CMD_SRC, load.src);
  env.host.shadow_src = load.src;
  same_set_op(load);
  at = env.host.edges + 8;
  same_access('{at}, '{REG_CMD_PUSH}, '{32'h0}, 0, 0, resp, bank, "rotation load");
  load.id = env.next_id++;
  same_accept(load);
  same_saved = env.ctx_state[c].copy();
  commit = env.make_commit(c);
  env.push_expect_ok(commit);
  if (read_offset > 0) begin
    env.host.wait_edge(at + read_offset - 20);
    same_access(none, no_addr, no_data, at + read_offset, REG_BANK_STATE + 12'(4 * c), resp, bank,
                "rotation read");
  end
  if (abort_offset > 0) begin
    env.host.wait_edge(at + abort_offset - 20);
    same_access('{at + abort_offset}, '{REG_ABORT}, '{32'(c)}, 0, 0, resp, bank, "rotation abort");
  end
  swapped = (bank[8] != pointer);
endtask

// Rotations until the next load goes into the given slot, each settled
task automatic same_rotate_to(int c, sjp_key keys[2], ref int round, input bit slot);
  bit swapped;
  sjp_cmd load;
  sjp_cmd commit;
  while (env.ctx_state[c].shadow_pointer != slot) begin
    same_rotation(c, keys[round++%2], 0, 0, swapped, load, commit);
    env.drain(DRAIN_LONG, "rotation");
    env.check_bank(c, 50_000, "rotation");
  end
endtask

// A load pushed at a chosen edge with BANK read offset edges later.
// Returns whether the read saw its slot READY.
task automatic same_probe_load(int c, sjp_key key, int offset, output bit ready);
  sjp_cmd load = env.make_load(c, key);
  logic [1:0] resp[$];
  logic [31:0] bank;
  longint unsigned at;
  int slot = int'(env.ctx_state[c].shadow_pointer);
  env.host.write_ok(REG_CMD_SRC, load.src);
  env.host.shadow_src = load.src;
  same_set_op(load);
  at = env.host.edges + 8;
  same_access('{at}, '{REG_CMD_PUSH}, '{32'h0}, at + offset, REG_BANK_STATE + 12'(4 * c), resp,
              bank, "load probe");
  load.id = env.next_id++;
  same_accept(load);
  ready = (slot_state(bank, slot) == BANK_READY);
  env.drain(DRAIN_LONG, "load probe");
endtask

// Context manager meetings: an abort at the edge of a commit swap and at the
// end of a load, and a load into a slot that is being zeroized
task automatic test_same_cycle_abort();
  sjp_key keys[2] = '{env.key_of(1024), key_with_e(1024, 3)};
  int c = 1 % CONTEXTS;
  int low = 1;
  int high = SAME_DELAY_LIMIT;
  int swap_delay;
  int load_delay;
  bit slot;
  int round = 0;
  int earliest;
  bit seen;
  bit seen_early;
  logic [1:0] resp[$];
  logic [31:0] value;
  longint unsigned at;
  sjp_context_state saved;
  sjp_cmd commit;
  sjp_cmd load;
  sjp_cmd job;
  env.mem.ready_percent = 100;
  env.mem.valid_percent = 100;
  env.mem.b_delay_max = 0;
  env.wait_ready(READY_LIMIT);
  same_calibrate(1);
  earliest = 2 + same_write_latency;
  env.load_and_commit(c, keys[1]);
  env.drain(DRAIN_LONG, "first key");

  // Edges from a load's push to the swap of a commit pushed behind it,
  // always into the same slot. A commit swaps one edge after its own push,
  // too soon for an ABORT write, so the load's end times the swap instead.
  slot = env.ctx_state[c].shadow_pointer;
  low = SAME_LOAD_START;
  high = 65536;
  while (low < high) begin
    int middle = (low + high) / 2;
    same_rotate_to(c, keys, round, slot);
    same_rotation(c, keys[round++%2], middle, 0, seen, load, commit);
    env.drain(DRAIN_LONG, "swap probe");
    env.check_bank(c, 50_000, "swap probe");
    if (seen) high = middle;
    else low = middle + 1;
  end
  swap_delay = low - 1;
  for (int probe = 0; probe < 2; probe++) begin
    same_rotate_to(c, keys, round, slot);
    same_rotation(c, keys[round++%2], swap_delay + probe, 0, seen, load, commit);
    env.drain(DRAIN_LONG, "swap probe");
    env.check_bank(c, 50_000, "swap probe");
    if (seen != (probe == 1)) swap_delay = -1;
  end
  $display("same_cycle_abort: a commit behind a load swaps %0d edges after the load's push",
           swap_delay);

  // the abort's edge is one after its bvalid, so the ABORT write takes effect an edge before the swap
  if (swap_delay < 0)
    tb_error("same_cycle_abort: the swap is not at a repeatable edge, so the abort cannot be lined up");
  else begin
    for (int late = 0; late < 2; late++) begin
      same_rotate_to(c, keys, round, slot);
      same_rotation(c, keys[round++%2], 0, swap_delay - 1 + late, seen, load, commit);
      if (late == 0) begin
        commit.status_mask = 8'(1 << ST_ABORTED);
        env.ctx_state[c] = same_saved;
      end
      env.drain(DRAIN_LONG, "abort at the swap");
      if (late) env.check_bank(c, 50_000, "commit swapped an edge before the abort");
      else begin
        env.check_reg(REG_BANK_STATE + 12'(4 * c), env.ctx_state[c].bank_word(),
                      "abort at the swap's edge keeps the loaded slot READY");
        env.push_expect_ok(env.make_commit(c));
        env.drain(DRAIN_SHORT, "commit after the abort");
        env.check_bank(c, 50_000, "commit after the abort");
      end
    end
  end

  // Edges from a load's push to its slot READY, then aborts around that
  // edge. Every probe reloads the READY shadow slot, which reads LOADING
  // well before edge SAME_LOAD_START, so READY after that means the end.
  same_stage(c, keys[round++%2], "first staged key");
  same_probe_load(c, keys[round++%2], SAME_LOAD_START, seen);
  if (seen) tb_error("same_cycle_abort: the load's slot is not LOADING when it is first probed");
  low  = SAME_LOAD_START;
  high = 65536;
  while (low < high) begin
    int middle = (low + high) / 2;
    same_probe_load(c, keys[round++%2], middle, seen);
    if (seen) high = middle;
    else low = middle + 1;
  end
  load_delay = low - 1;
  same_probe_load(c, keys[round++%2], low, seen);
  same_probe_load(c, keys[round++%2], low - 1, seen_early);
  if (!seen || seen_early) load_delay = -1;
  $display("same_cycle_abort: a 1,024-bit load sets its slot READY %0d edges after its push",
           load_delay);
  if (load_delay < 0) tb_error("same_cycle_abort: the load's end is not at a repeatable edge");
  else begin
    for (int shift = -2; shift <= 1; shift++) begin
      sjp_key key = keys[round++%2];
      int slot = int'(env.ctx_state[c].shadow_pointer);
      logic [31:0] bank;
      if (env.ctx_state[c].staged == null) same_stage(c, keys[round++%2], "restaged key");
      saved = env.ctx_state[c].copy();
      saved.staged = null;
      load  = env.make_load(c, key);
      env.host.write_ok(REG_CMD_SRC, load.src);
      env.host.shadow_src = load.src;
      same_set_op(load);
      at = env.host.edges + 8;
      same_access('{at}, '{REG_CMD_PUSH}, '{32'h0}, 0, 0, resp, value, "load before the abort");
      load.id = env.next_id++;
      same_accept(load);
      load.status_mask = 8'(1 << ST_OK) | 8'(1 << ST_ABORTED);
      env.host.wait_edge(at + load_delay - 20);
      same_access('{longint'(at) + longint'(load_delay) - 1 + longint'(shift)}, '{REG_ABORT},
                  '{32'(c)}, 0, 0, resp, value,
                  "abort at the load's end");
      env.drain(DRAIN_LONG, "abort at the load's end");
      env.host.read(REG_BANK_STATE + 12'(4 * c), bank);
      $display("same_cycle_abort: abort %0d edges from the load's READY edge, load %s, slot state %0d",
               shift, status_name(load.observed_status), slot_state(bank, slot));
      if (load.observed_status == ST_ABORTED) begin
        env.ctx_state[c] = saved;
        if (shift > 0) tb_error("abort after the load's slot was READY ended the load");
      end
      env.check_reg(REG_BANK_STATE + 12'(4 * c), env.ctx_state[c].bank_word(),
                    $sformatf("abort %0d edges from the load's end, load %s", shift,
                              status_name(load.observed_status)));
    end
  end

  // a load right behind a commit that zeroizes its slot keeps its own key
  env.push_expect_ok(env.make_commit(c));
  env.drain(DRAIN_SHORT, "commit before the rotation");
  same_stage(c, keys[0], "rotation");
  env.push_expect_ok(env.make_commit(c));
  env.push_expect_ok(env.make_load(c, keys[1]));
  env.push_expect_ok(env.make_commit(c));
  job = env.make_job(c, keys[1].em[0], keys[1].words());
  env.push_expect_ok(job);
  env.drain(DRAIN_LONG, "load into a zeroizing slot");
  if (job.observed_status != ST_OK) tb_error("job on the key loaded into a zeroizing slot failed");
  env.check_bank(c, 50_000, "after the rotation");
  env.mem.restore_speed();
endtask
