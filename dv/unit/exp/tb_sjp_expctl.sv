// Unit testbench of the exponentiation controller
`timescale 1ns / 1ps

module tb_sjp_expctl;
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;
  parameter SEED = 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The model keeps every vector as one integer below N, so its width only
  // bounds the test moduli and is independent of MAX_BITS.
  localparam MODEL_W = 512;
  typedef bit [MODEL_W-1:0] num_t;
  typedef bit [2*MODEL_W-1:0] wide_t;

  localparam TIMEOUT = 1000000;

  // abort plans
  typedef enum int {
    ABORT_NONE,
    ABORT_DELAY,
    ABORT_AT_PRODUCT,
    ABORT_AT_FC,
    ABORT_AT_RC,
    ABORT_IN_FLIGHT
  } abort_plan_t;

  // a product as granted: grant and start cycles relative to the job start
  typedef struct {
    int cycle;
    int start;
    bit [1:0] x_src;
    bit [1:0] y_src;
    bit square;
  } trace_t;

  // one job
  class exp_job;
    int id;
    int ctx;
    int bank;
    bit [3:0] op;
    bit [ADDR_W-1:0] src;
    bit [ADDR_W-1:0] dst;
    bit [WORDS_W-1:0] words;
    bit [CLASS_W-1:0] class_value;
    int ebits;
    bit [63:0] e;
    num_t x;
    bit fc_error;
    bit rc_error;
    abort_plan_t abort_plan;
    int abort_value;

    // observed
    bit accepted;
    bit finished;
    int start_cycle;
    int done_cycle;
    bit [2:0] status;
    int products;
    int products_after_abort;
    bit aborted;
    int abort_cycle;
    bit fc_seen;
    bit rc_seen;
    bit rc_abort_seen;
    int rc_accept_cycle;
    int rc_done_cycle;
    bit result_written;
    num_t result;
    trace_t trace[$];
    int most_in_flight;
    int early_grants;
    int in_flight_at_abort;
  endclass

  // banks
  num_t bank_n[BANKS];
  num_t bank_r2[BANKS];
  int bank_rbits[BANKS];

  // vectors
  num_t vec_value[NVEC];
  bit vec_valid[NVEC];

  exp_job jobs[$];
  exp_job ctx_queue[CONTEXTS][$];
  exp_job ctx_job[CONTEXTS];
  exp_job by_src[bit [ADDR_W-1:0]];
  exp_job by_dst[bit [ADDR_W-1:0]];

  int passed;
  int failed;
  int cycle;
  int next_id;

  // stand-in behaviour
  int fc_latency_min;
  int fc_latency_max;
  int rc_latency_min;
  int rc_latency_max;
  int prod_latency_min;
  int prod_latency_max;
  int ready_percent;

  // ports
  logic clk;
  logic rst_n;
  logic [CONTEXTS-1:0] job_valid;
  logic [4*CONTEXTS-1:0] job_op;
  logic [BANK_W*CONTEXTS-1:0] job_bank;
  logic [ADDR_W*CONTEXTS-1:0] job_src;
  logic [ADDR_W*CONTEXTS-1:0] job_dst;
  logic [WORDS_W*CONTEXTS-1:0] job_words;
  logic [CLASS_W*CONTEXTS-1:0] job_class;
  logic [7*CONTEXTS-1:0] job_ebits;
  logic [64*CONTEXTS-1:0] job_e;
  logic [CONTEXTS-1:0] job_ready;
  logic [CONTEXTS-1:0] job_done;
  logic [3*CONTEXTS-1:0] job_status;
  logic [CONTEXTS-1:0] job_abort;
  logic [CONTEXTS-1:0] prod_valid;
  logic [PRG_W*CONTEXTS-1:0] prod_desc;
  logic [CONTEXTS-1:0] prod_ready;
  logic [CONTEXTS-1:0] prod_done;
  logic fc_req_valid;
  logic fc_req_src_ks;
  logic [ADDR_W-1:0] fc_req_src;
  logic [WORDS_W-1:0] fc_req_words;
  logic [CLASS_W-1:0] fc_req_class;
  logic [VEC_W-1:0] fc_req_vec;
  logic [RS_W-1:0] fc_req_rs;
  logic fc_req_cmp;
  logic [KS_ADDR_W-1:0] fc_req_cmp_addr;
  logic fc_req_ready;
  logic fc_done;
  logic fc_below;
  logic fc_bus_error;
  logic rc_req_valid;
  logic [VEC_W-1:0] rc_req_vec;
  logic [CLASS_W-1:0] rc_req_class;
  logic [WORDS_W-1:0] rc_req_words;
  logic [KS_ADDR_W-1:0] rc_req_n_addr;
  logic [ADDR_W-1:0] rc_req_dst;
  logic rc_req_ready;
  logic rc_done;
  logic rc_bus_error;
  logic rc_abort;

  sjp_expctl #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_op(job_op),
      .job_bank(job_bank),
      .job_src(job_src),
      .job_dst(job_dst),
      .job_words(job_words),
      .job_class(job_class),
      .job_ebits(job_ebits),
      .job_e(job_e),
      .job_ready(job_ready),
      .job_done(job_done),
      .job_status(job_status),
      .job_abort(job_abort),
      .prod_valid(prod_valid),
      .prod_desc(prod_desc),
      .prod_ready(prod_ready),
      .prod_done(prod_done),
      .fc_req_valid(fc_req_valid),
      .fc_req_src_ks(fc_req_src_ks),
      .fc_req_src(fc_req_src),
      .fc_req_words(fc_req_words),
      .fc_req_class(fc_req_class),
      .fc_req_vec(fc_req_vec),
      .fc_req_rs(fc_req_rs),
      .fc_req_cmp(fc_req_cmp),
      .fc_req_cmp_addr(fc_req_cmp_addr),
      .fc_req_ready(fc_req_ready),
      .fc_done(fc_done),
      .fc_below(fc_below),
      .fc_bus_error(fc_bus_error),
      .rc_req_valid(rc_req_valid),
      .rc_req_vec(rc_req_vec),
      .rc_req_class(rc_req_class),
      .rc_req_words(rc_req_words),
      .rc_req_n_addr(rc_req_n_addr),
      .rc_req_dst(rc_req_dst),
      .rc_req_ready(rc_req_ready),
      .rc_done(rc_done),
      .rc_bus_error(rc_bus_error),
      .rc_abort(rc_abort)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // arithmetic of the model

  function automatic num_t random_num(int bits);
    num_t value;
    value = '0;
    for (int i = 0; i < MODEL_W / 32; i++) value[32*i+:32] = $urandom;
    if (bits < MODEL_W) value = value & ((num_t'(1) << bits) - num_t'(1));
    return value;
  endfunction

  function automatic num_t mod_n(wide_t value, num_t n);
    wide_t r;
    r = value % wide_t'(n);
    return num_t'(r);
  endfunction

  // x*y*R^-1 mod N with R = 2^rbits, one halving per bit
  function automatic num_t montgomery(num_t x, num_t y, int bank);
    wide_t t;
    wide_t n;
    n = wide_t'(bank_n[bank]);
    t = (wide_t'(x) * wide_t'(y)) % n;
    for (int i = 0; i < bank_rbits[bank]; i++) begin
      if (t[0]) t = (t + n) >> 1;
      else t = t >> 1;
    end
    return num_t'(t);
  endfunction

  function automatic num_t power(num_t x, bit [63:0] e, num_t n);
    wide_t result;
    result = wide_t'(1) % wide_t'(n);
    for (int i = 63; i >= 0; i--) begin
      result = (result * result) % wide_t'(n);
      if (e[i]) result = (result * wide_t'(x)) % wide_t'(n);
    end
    return num_t'(result);
  endfunction

  task automatic make_bank(int bank, int nbits);
    num_t n;
    if (nbits >= MODEL_W) n = '1;
    else begin
      n = random_num(nbits);
      n[nbits-1] = 1'b1;
      n[0] = 1'b1;
    end
    if (n < 3) n = 3;
    bank_n[bank] = n;
    bank_rbits[bank] = 1 + $urandom_range(0, 95);
    bank_r2[bank] = mod_n(wide_t'(1) << (2 * bank_rbits[bank]), n);
  endtask

  // test accounting
  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  task automatic error(string what);
    failed++;
    $display("FAIL %0t: %s", $time, what);
  endtask

  // job creation

  function automatic exp_job new_job(int ctx, int ebits, bit [63:0] e_value);
    exp_job job;
    int size;
    job = new();
    job.id = next_id++;
    job.ctx = ctx;
    job.bank = 2 * ctx + $urandom_range(0, 1);
    job.op = OP_RSA_PUBLIC;
    job.src = 32'h1000_0000 + job.id * 32'h1000;
    job.dst = 32'h4000_0000 + job.id * 32'h1000;
    size = 1024 + 512 * $urandom_range(0, (MAX_BITS - 1024) / 512);
    job.words = WORDS_W'(size / 64);
    job.class_value = CLASS_W'((size + 32 * LANES - 1) / (32 * LANES));
    job.ebits = ebits;
    if (ebits == 64) job.e = e_value;
    else job.e = e_value & ((64'd1 << ebits) - 64'd1);
    job.e[ebits-1] = 1'b1;
    job.x = mod_n(wide_t'(random_num(MODEL_W)), bank_n[job.bank]);
    job.abort_plan = ABORT_NONE;
    job.trace = {};
    return job;
  endfunction

  function automatic exp_job random_job(int ctx);
    exp_job job;
    int ebits;
    int pick;
    pick = $urandom_range(0, 9);
    if (pick == 0) ebits = 1;
    else if (pick == 1) ebits = 64;
    else if (pick == 2) ebits = 17;
    else ebits = $urandom_range(1, 64);
    job  = new_job(ctx, ebits, {$urandom, $urandom});
    pick = $urandom_range(0, 19);
    if (pick == 0) job.x = 0;
    else if (pick == 1) job.x = 1;
    else if (pick == 2) job.x = bank_n[job.bank] - 1;
    else if (pick == 3) job.x = bank_n[job.bank];
    pick = $urandom_range(0, 39);
    if (pick == 0) job.fc_error = 1;
    else if (pick == 1) job.rc_error = 1;
    pick = $urandom_range(0, 9);
    if (pick == 0) begin
      job.abort_plan  = ABORT_DELAY;
      job.abort_value = $urandom_range(1, 3000);
    end else if (pick == 1) begin
      job.abort_plan  = ABORT_AT_PRODUCT;
      job.abort_value = $urandom_range(1, 2 * ebits + 1);
    end
    return job;
  endfunction

  task automatic queue_job(exp_job job);
    jobs.push_back(job);
    ctx_queue[job.ctx].push_back(job);
    by_src[job.src] = job;
    by_dst[job.dst] = job;
  endtask

  // Stand-in state. A job slot holds its product from the grant until it is
  // done. Like the sequencer, a product starts only when no older product
  // still has to write a vector that it reads, read a vector that it writes,
  // or write a vector that it writes. It reads its operands when it starts.
  typedef struct {
    bit busy;
    bit started;
    int ctx;
    int left;
    int bank;
    int age;
    int index;
    bit [PRG_W-1:0] desc;
    num_t x;
    num_t y;
    int z;
    exp_job job;
  } slot_t;

  slot_t slot[JOB_SLOTS];
  int grant_age;
  int done_pending[CONTEXTS];
  int lane_pointer;
  bit [CONTEXTS-1:0] prev_hold;

  bit fc_active;
  int fc_left;
  exp_job fc_job;
  int fc_vec;
  bit rc_active;
  int rc_left;
  exp_job rc_job;
  int rc_vec;

  bit [CONTEXTS-1:0] abort_driven;
  int abort_age[CONTEXTS];

  function automatic int product_count(int ebits);
    return 2 + 2 * (ebits - 1) + 1;
  endfunction

  // A finished job is checked against the model here.
  task automatic finish_job(exp_job job, bit [2:0] status);
    bit [2:0] expected;
    string tag;
    job.finished = 1;
    job.status = status;
    job.done_cycle = cycle;
    tag = $sformatf("job %0d ctx %0d ebits %0d", job.id, job.ctx, job.ebits);
    if (job.op != OP_RSA_PUBLIC) expected = ST_BAD_COMMAND;
    else if (job.aborted) expected = ST_ABORTED;
    else if (job.fc_error) expected = ST_BUS_ERROR;
    else if (job.x >= bank_n[job.bank]) expected = ST_INPUT_RANGE;
    else if (job.rc_error) expected = ST_BUS_ERROR;
    else expected = ST_OK;
    if (status != expected) begin
      error($sformatf("%s: status %0d, expected %0d", tag, status, expected));
      return;
    end

    // outstanding work of the job
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (slot[s].busy && slot[s].ctx == job.ctx) begin
        error($sformatf("%s: done while a product is in slot %0d", tag, s));
        return;
      end
    end
    if (done_pending[job.ctx] != 0 || (fc_active && fc_job == job) ||
        (rc_active && rc_job == job)) begin
      error($sformatf("%s: done with work outstanding", tag));
      return;
    end
    if (job.products_after_abort > 1) begin
      error($sformatf("%s: %0d products requested after abort", tag, job.products_after_abort));
      return;
    end

    if (expected == ST_OK || (expected == ST_BUS_ERROR && job.rc_error)) begin
      if (job.products != product_count(job.ebits)) begin
        error($sformatf(
              "%s: %0d products, expected %0d", tag, job.products, product_count(job.ebits)));
        return;
      end
      if (!check_pattern(job)) begin
        error($sformatf("%s: product sequence does not follow the ladder pattern", tag));
        return;
      end
    end
    if (expected == ST_ABORTED && job.products > product_count(job.ebits)) begin
      error($sformatf("%s: aborted job ran %0d products", tag, job.products));
      return;
    end
    if (expected == ST_OK) begin
      num_t want;
      want = power(job.x, job.e, bank_n[job.bank]);
      if (!job.result_written || job.result != want) begin
        error($sformatf("%s: result %h, expected %h", tag, job.result, want));
        return;
      end
    end
    if (expected == ST_ABORTED && job.rc_seen && job.abort_cycle >= job.rc_accept_cycle &&
        job.rc_done_cycle - job.abort_cycle >= 2 && !job.rc_abort_seen) begin
      error($sformatf("%s: reverse conversion not stopped by rc_abort", tag));
      return;
    end
    passed++;
  endtask

  // The pattern of an RSA_PUBLIC product sequence depends on ebits only:
  // R2, square, then per ladder bit R0*R1 and a square, and last one.
  function automatic bit check_pattern(exp_job job);
    if (job.trace.size() != product_count(job.ebits)) return 0;
    for (int i = 0; i < job.trace.size(); i++) begin
      bit [1:0] want_y;
      if (i == 0) want_y = SRC_BANK;
      else if (i == job.trace.size() - 1) want_y = SRC_ONE;
      else want_y = SRC_WRAM;
      if (job.trace[i].x_src != SRC_WRAM || job.trace[i].y_src != want_y) return 0;
      if (i >= 1 && i < job.trace.size() - 1 && job.trace[i].square != (i % 2 == 1)) return 0;
    end
    return 1;
  endfunction

  // read one product operand from the model
  function automatic bit operand(exp_job job, bit [1:0] source, int vec, int bank, output num_t v);
    if (source == SRC_BANK) v = bank_r2[bank];
    else if (source == SRC_ONE) v = 1;
    else begin
      if (vec < job.ctx * CTX_VECS || vec >= (job.ctx + 1) * CTX_VECS || !vec_valid[vec]) begin
        v = 0;
        return 0;
      end
      v = vec_value[vec];
    end
    return 1;
  endfunction

  // Every stand-in runs here at the falling edge. Values driven now are
  // what the controller samples at the next rising edge, so a handshake is
  // a valid seen now together with a ready driven now.
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;

      // job completions
      for (int c = 0; c < CONTEXTS; c++) begin
        if (job_done[c]) begin
          if (ctx_job[c] == null) error($sformatf("ctx %0d: job_done without a job", c));
          else begin
            finish_job(ctx_job[c], job_status[3*c+:3]);
            ctx_job[c] = null;
          end
          job_abort[c] = 1'b0;
          abort_driven[c] = 1'b0;
        end
      end

      // job issue
      for (int c = 0; c < CONTEXTS; c++) begin
        if (job_valid[c]) begin
          // accepted at the last edge
          job_valid[c] = 1'b0;
        end else if (ctx_job[c] == null && ctx_queue[c].size() != 0 && $urandom_range(
                0, 3
            ) == 0) begin
          exp_job job;
          job = ctx_queue[c][0];
          job_valid[c] = 1'b1;
          job_op[4*c+:4] = job.op;
          job_bank[BANK_W*c+:BANK_W] = BANK_W'(job.bank);
          job_src[ADDR_W*c+:ADDR_W] = job.src;
          job_dst[ADDR_W*c+:ADDR_W] = job.dst;
          job_words[WORDS_W*c+:WORDS_W] = job.words;
          job_class[CLASS_W*c+:CLASS_W] = job.class_value;
          job_ebits[7*c+:7] = 7'(job.ebits);
          job_e[64*c+:64] = job.e;
          if (!job_ready[c]) error($sformatf("ctx %0d: not ready while idle", c));
          else begin
            void'(ctx_queue[c].pop_front());
            ctx_job[c] = job;
            job.accepted = 1;
            job.start_cycle = cycle;
            for (int n = 0; n < CTX_VECS; n++) vec_valid[c*CTX_VECS+n] = 0;
          end
        end
      end

      // aborts
      for (int c = 0; c < CONTEXTS; c++) begin
        exp_job job;
        job = ctx_job[c];
        if (abort_driven[c]) abort_age[c]++;
        if (job != null && !job_valid[c] && !abort_driven[c]) begin
          bit fire;
          fire = 0;
          case (job.abort_plan)
            ABORT_DELAY: fire = (cycle - job.start_cycle >= job.abort_value);
            ABORT_AT_PRODUCT: fire = (job.products >= job.abort_value);
            ABORT_AT_FC: fire = job.fc_seen && (cycle - job.start_cycle >= job.abort_value);
            ABORT_AT_RC: fire = job.rc_seen && (cycle - job.rc_accept_cycle >= job.abort_value);
            ABORT_IN_FLIGHT: begin
              int in_flight;
              in_flight = 0;
              for (int s = 0; s < JOB_SLOTS; s++)
              if (slot[s].busy && slot[s].job == job) in_flight++;
              fire = (in_flight >= job.abort_value);
              if (fire) job.in_flight_at_abort = in_flight;
            end
            default: fire = 0;
          endcase
          if (fire) begin
            job_abort[c] = 1'b1;
            abort_driven[c] = 1'b1;
            abort_age[c] = 0;
            job.aborted = 1;
            job.abort_cycle = cycle;
          end
        end
      end

      // lane slots finish, then waiting products start oldest first
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (slot[s].busy && slot[s].started) begin
          slot[s].left--;
          if (slot[s].left <= 0) begin
            vec_value[slot[s].z] = montgomery(slot[s].x, slot[s].y, slot[s].bank);
            vec_valid[slot[s].z] = 1;
            done_pending[slot[s].ctx]++;
            slot[s].busy = 0;
          end
        end
      end
      for (int n = 0; n < JOB_SLOTS; n++) begin
        int pick;
        pick = -1;
        for (int s = 0; s < JOB_SLOTS; s++) begin
          if (slot[s].busy && !slot[s].started && !blocked(
                  s
              ) && (pick < 0 || slot[s].age < slot[pick].age))
            pick = s;
        end
        if (pick >= 0) start_product(pick);
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        prod_done[c] = 1'b0;
        if (done_pending[c] != 0) begin
          prod_done[c] = 1'b1;
          done_pending[c]--;
        end
      end

      // lane arbiter: each free slot takes one context, round-robin
      prod_ready = '0;
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (!slot[s].busy && $urandom_range(1, 100) <= ready_percent) begin
          for (int k = 0; k < CONTEXTS; k++) begin
            int c;
            c = (lane_pointer + k) % CONTEXTS;
            if (prod_valid[c] && !prod_ready[c]) begin
              prod_ready[c] = 1'b1;
              lane_pointer  = (c + 1) % CONTEXTS;
              grant_product(s, c);
              break;
            end
          end
        end
      end

      // requests that are new in this cycle
      for (int c = 0; c < CONTEXTS; c++) begin
        if (prod_valid[c] && !prev_hold[c] && abort_driven[c] && abort_age[c] >= 1 &&
            ctx_job[c] != null)
          ctx_job[c].products_after_abort++;
        prev_hold[c] = prod_valid[c] && !prod_ready[c];
      end

      forward_converter();
      reverse_converter();
    end
  end

  // Step of product i of a job: the map, the square, one per ladder bit and
  // the exit.
  function automatic int step_of(exp_job job, int index);
    if (index < 2) return index;
    if (index == product_count(job.ebits) - 1) return job.ebits + 1;
    return 2 + (index - 2) / 2;
  endfunction

  function automatic bit reads_vector(bit [PRG_W-1:0] desc, int vec);
    return (desc[PRG_X_SRC+:2] == SRC_WRAM && int'(desc[PRG_X+:VEC_W]) == vec) ||
        (desc[PRG_Y_SRC+:2] == SRC_WRAM && int'(desc[PRG_Y+:VEC_W]) == vec);
  endfunction

  // read after write, write after write and write after read against every
  // older product still in a slot
  function automatic bit blocked(int s);
    for (int t = 0; t < JOB_SLOTS; t++) begin
      if (t != s && slot[t].busy && slot[t].age < slot[s].age) begin
        if (reads_vector(slot[s].desc, slot[t].z)) return 1;
        if (slot[s].z == slot[t].z) return 1;
        if (!slot[t].started && reads_vector(slot[t].desc, slot[s].z)) return 1;
      end
    end
    return 0;
  endfunction

  task automatic start_product(int s);
    exp_job job;
    bit ok;
    job = slot[s].job;
    ok = operand(job, slot[s].desc[PRG_X_SRC+:2], int'(slot[s].desc[PRG_X+:VEC_W]), job.bank,
                 slot[s].x);
    ok &= operand(
        job, slot[s].desc[PRG_Y_SRC+:2], int'(slot[s].desc[PRG_Y+:VEC_W]), job.bank, slot[s].y
    );
    if (!ok)
      error($sformatf(
            "job %0d: product %0d reads an unwritten or foreign vector", job.id, slot[s].index));
    vec_valid[slot[s].z] = 0;
    slot[s].started = 1;
    slot[s].left = $urandom_range(prod_latency_min, prod_latency_max);
    job.trace[slot[s].index].start = cycle - job.start_cycle;
  endtask

  task automatic grant_product(int s, int c);
    exp_job job;
    bit [PRG_W-1:0] desc;
    int bank;
    int in_flight;
    int step;
    bit bit_free;
    trace_t entry;
    job  = ctx_job[c];
    desc = prod_desc[PRG_W*c+:PRG_W];
    if (job == null) begin
      error($sformatf("ctx %0d: product request without a job", c));
      return;
    end
    bank = int'(desc[PRG_BANK+:BANK_W]);
    if (desc[PRG_KIND+:2] != PRG_PRODUCT || bank != job.bank ||
        desc[PRG_CLASS+:CLASS_W] != job.class_value)
      error($sformatf("job %0d: product descriptor fields %h", job.id, desc));
    if (int'(desc[PRG_Z+:VEC_W]) < c * CTX_VECS || int'(desc[PRG_Z+:VEC_W]) >= (c + 1) * CTX_VECS)
      error($sformatf("job %0d: product writes a foreign vector", job.id));

    // Only a product that reads every result of the step before may be
    // granted while that step still has products in flight, because which
    // result the others read depends on the exponent bits.
    step = step_of(job, job.products);
    bit_free = (step == 1) || (step >= 2 && step <= job.ebits && job.products % 2 == 0);
    in_flight = 1;
    for (int t = 0; t < JOB_SLOTS; t++) begin
      if (slot[t].busy && slot[t].job == job) begin
        in_flight++;
        if (step_of(job, slot[t].index) < step) begin
          job.early_grants++;
          if (!bit_free)
            error($sformatf(
                  "job %0d: product %0d granted before the step before it is done",
                  job.id,
                  job.products
                  ));
        end
      end
    end
    if (in_flight > job.most_in_flight) job.most_in_flight = in_flight;

    slot[s].busy = 1;
    slot[s].started = 0;
    slot[s].ctx = c;
    slot[s].job = job;
    slot[s].bank = job.bank;
    slot[s].age = grant_age++;
    slot[s].index = job.products;
    slot[s].desc = desc;
    slot[s].z = int'(desc[PRG_Z+:VEC_W]);
    entry.cycle = cycle - job.start_cycle;
    entry.start = -1;
    entry.x_src = desc[PRG_X_SRC+:2];
    entry.y_src = desc[PRG_Y_SRC+:2];
    entry.square = (desc[PRG_Y_SRC+:2] == SRC_WRAM) && (desc[PRG_X+:VEC_W] == desc[PRG_Y+:VEC_W]);
    job.trace.push_back(entry);
    job.products++;
  endtask

  task automatic forward_converter();
    fc_done = 1'b0;
    fc_below = 1'b0;
    fc_bus_error = 1'b0;
    if (fc_active) begin
      fc_left--;
      if (fc_left <= 0) begin
        fc_active = 0;
        fc_done = 1'b1;
        fc_bus_error = fc_job.fc_error;
        fc_below = (fc_job.x < bank_n[fc_job.bank]);
        if (!fc_job.fc_error) begin
          vec_value[fc_vec] = fc_job.x;
          vec_valid[fc_vec] = 1;
        end
      end
    end
    fc_req_ready = !fc_active && ($urandom_range(1, 100) <= ready_percent);
    if (fc_req_valid && fc_req_ready) begin
      exp_job job;
      if (!by_src.exists(fc_req_src)) begin
        error($sformatf("fc request from unknown address %h", fc_req_src));
        return;
      end
      job = by_src[fc_req_src];
      if (fc_req_vec != VEC_W'(job.ctx * CTX_VECS) || fc_req_rs != RS_W'(fc_req_vec) ||
          fc_req_src_ks || !fc_req_cmp || fc_req_words != job.words ||
          fc_req_class != job.class_value ||
          fc_req_cmp_addr != KS_ADDR_W'(job.bank * KS_BANK_WORDS + KS_N))
        error($sformatf("job %0d: forward conversion fields", job.id));
      if (ctx_job[job.ctx] != job)
        error($sformatf("job %0d: fc request of a finished job", job.id));
      fc_active = 1;
      fc_job = job;
      fc_vec = int'(fc_req_vec);
      fc_left = $urandom_range(fc_latency_min, fc_latency_max);
      job.fc_seen = 1;
    end
  endtask

  task automatic reverse_converter();
    rc_done = 1'b0;
    rc_bus_error = 1'b0;
    if (rc_active) begin
      if (rc_abort) begin
        if (!rc_job.aborted) error($sformatf("job %0d: rc_abort without an abort", rc_job.id));
        rc_job.rc_abort_seen = 1;
        if (rc_left > 2) rc_left = 2;
      end
      rc_left--;
      if (rc_left <= 0) begin
        rc_active = 0;
        rc_done = 1'b1;
        rc_job.rc_done_cycle = cycle;
        rc_bus_error = rc_job.rc_error;
        if (!rc_job.rc_abort_seen && !rc_job.rc_error) begin
          if (!vec_valid[rc_vec]) error($sformatf("job %0d: rc of an unwritten vector", rc_job.id));
          rc_job.result = vec_value[rc_vec];
          rc_job.result_written = 1;
        end
      end
    end else if (rc_abort && !rc_req_valid) error("rc_abort while no reverse conversion runs");
    rc_req_ready = !rc_active && ($urandom_range(1, 100) <= ready_percent);
    if (rc_req_valid && rc_req_ready) begin
      exp_job job;
      if (!by_dst.exists(rc_req_dst)) begin
        error($sformatf("rc request to unknown address %h", rc_req_dst));
        return;
      end
      job = by_dst[rc_req_dst];
      if (rc_req_vec != VEC_W'(job.ctx * CTX_VECS + 5) || rc_req_words != job.words ||
          rc_req_class != job.class_value ||
          rc_req_n_addr != KS_ADDR_W'(job.bank * KS_BANK_WORDS + KS_N))
        error($sformatf("job %0d: reverse conversion fields", job.id));
      if (ctx_job[job.ctx] != job)
        error($sformatf("job %0d: rc request of a finished job", job.id));
      rc_active = 1;
      rc_job = job;
      rc_vec = int'(rc_req_vec);
      rc_left = $urandom_range(rc_latency_min, rc_latency_max);
      job.rc_seen = 1;
      job.rc_accept_cycle = cycle;
    end
  endtask

  // run until every queued job has finished
  task automatic run_all(string name);
    int start;
    bit busy;
    start = cycle;
    do begin
      @(posedge clk);
      busy = 0;
      for (int c = 0; c < CONTEXTS; c++)
      if (ctx_queue[c].size() != 0 || ctx_job[c] != null || job_valid[c]) busy = 1;
    end while (busy && cycle - start < TIMEOUT);
    if (busy) error($sformatf("%s: timeout", name));
    repeat (4) @(posedge clk);
  endtask

  task automatic set_random_timing();
    fc_latency_min = 2;
    fc_latency_max = 80;
    rc_latency_min = 2;
    rc_latency_max = 120;
    prod_latency_min = 1;
    prod_latency_max = 60;
    ready_percent = 60;
  endtask

  task automatic set_fixed_timing();
    fc_latency_min = 40;
    fc_latency_max = 40;
    rc_latency_min = 50;
    rc_latency_max = 50;
    prod_latency_min = 25;
    prod_latency_max = 25;
    ready_percent = 100;
  endtask

  // Two jobs that differ only in the bits of e must request the same
  // products at the same cycles after their start.
  task automatic timing_pair(int ebits, bit [63:0] e_first, bit [63:0] e_second);
    exp_job first;
    exp_job second;
    bit same;
    first = new_job(0, ebits, e_first);
    second = new_job(0, ebits, e_second);
    second.bank = first.bank;
    second.x = first.x;
    queue_job(first);
    run_all("timing pair");
    queue_job(second);
    run_all("timing pair");
    same = (first.trace.size() == second.trace.size()) &&
        (first.done_cycle - first.start_cycle == second.done_cycle - second.start_cycle);
    if (same) begin
      for (int i = 0; i < first.trace.size(); i++) begin
        if (first.trace[i] != second.trace[i]) same = 0;
      end
    end
    check(same, $sformatf(
          "ebits %0d: product timing depends on the bits of e (%h, %h)", ebits, first.e, second.e));
  endtask

  initial begin
    int seed;
    exp_job job;
    exp_job other;
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    next_id = 0;
    rst_n = 1'b0;
    job_valid = '0;
    job_op = '0;
    job_bank = '0;
    job_src = '0;
    job_dst = '0;
    job_words = '0;
    job_class = '0;
    job_ebits = '0;
    job_e = '0;
    job_abort = '0;
    prod_ready = '0;
    prod_done = '0;
    fc_req_ready = 1'b0;
    fc_done = 1'b0;
    fc_below = 1'b0;
    fc_bus_error = 1'b0;
    rc_req_ready = 1'b0;
    rc_done = 1'b0;
    rc_bus_error = 1'b0;
    prev_hold = '0;
    grant_age = 0;
    abort_driven = '0;
    lane_pointer = 0;
    for (int c = 0; c < CONTEXTS; c++) begin
      done_pending[c] = 0;
      abort_age[c] = 0;
    end
    for (int b = 0; b < BANKS; b++) make_bank(b, $urandom_range(8, MODEL_W));
    make_bank(1, MODEL_W);
    set_random_timing();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // directed exponents
    queue_job(new_job(0, 17, 64'h1_0001));
    queue_job(new_job(0, 1, 64'h1));
    queue_job(new_job(1, 64, '1));
    queue_job(new_job(CONTEXTS - 1, 2, 64'h3));
    queue_job(new_job(CONTEXTS - 1, 2, 64'h2));
    job   = new_job(0, 5, 64'h11);
    job.x = 0;
    queue_job(job);
    job   = new_job(0, 5, 64'h1b);
    job.x = 1;
    queue_job(job);
    job   = new_job(1, 64, '1);
    job.x = bank_n[job.bank] - 1;
    queue_job(job);
    run_all("directed exponents");

    // range and bus errors
    job   = new_job(0, 17, 64'h1_0001);
    job.x = bank_n[job.bank];
    queue_job(job);
    job   = new_job(1, 17, 64'h1_0001);
    job.x = '1;
    queue_job(job);
    job = new_job(0, 9, 64'h1ff);
    job.fc_error = 1;
    queue_job(job);
    job = new_job(1, 9, 64'h100);
    job.rc_error = 1;
    queue_job(job);
    job = new_job(0, 9, 64'h100);
    job.x = bank_n[job.bank];
    job.fc_error = 1;
    queue_job(job);
    job = new_job(0, 3, 64'h5);
    job.op = OP_RSA_PRIVATE;
    queue_job(job);
    job = new_job(0, 3, 64'h5);
    queue_job(job);
    run_all("errors");

    // timing does not depend on the bits of e
    set_fixed_timing();
    timing_pair(2, 64'h2, 64'h3);
    timing_pair(17, 64'h1_0001, 64'h1_ffff);
    timing_pair(33, 64'h1_0000_0000, 64'h1_5555_aaaa);
    timing_pair(64, 64'h8000_0000_0000_0000, '1);
    set_random_timing();

    // abort while the request waits for the forward converter
    fc_latency_min = 400;
    fc_latency_max = 400;
    job = new_job(0, 5, 64'h1f);
    queue_job(job);
    while (!job.fc_seen) @(posedge clk);
    other = new_job(1, 5, 64'h1f);
    other.abort_plan = ABORT_DELAY;
    other.abort_value = 60;
    queue_job(other);
    run_all("abort before conversion");
    check(!other.fc_seen, "aborted job still reached the forward converter");
    set_random_timing();

    // abort during the forward conversion
    fc_latency_min = 200;
    fc_latency_max = 200;
    job = new_job(0, 8, 64'hff);
    job.abort_plan = ABORT_AT_FC;
    job.abort_value = 30;
    queue_job(job);
    run_all("abort in conversion");
    set_random_timing();

    // abort at every product position of a short ladder
    for (int k = 0; k <= product_count(4); k++) begin
      job = new_job(k % CONTEXTS, 4, 64'hb);
      job.abort_plan = ABORT_AT_PRODUCT;
      job.abort_value = k;
      queue_job(job);
    end
    run_all("abort at products");

    // the next step's first product is granted while the step before runs
    set_fixed_timing();
    job = new_job(0, 17, 64'h1_2345);
    queue_job(job);
    run_all("early offer");
    check(job.most_in_flight == JOB_SLOTS, $sformatf(
          "early offer: at most %0d products in flight, expected %0d", job.most_in_flight, JOB_SLOTS
          ));
    check(job.early_grants > 0, "early offer: no product granted before the step before was done");

    // abort while every job slot holds a product of the job
    for (int k = 0; k < 4; k++) begin
      job = new_job((2 * k) % CONTEXTS, 12, 64'habc);
      job.abort_plan = ABORT_IN_FLIGHT;
      job.abort_value = JOB_SLOTS;
      queue_job(job);
      run_all("abort in flight");
      check(job.aborted && job.in_flight_at_abort == JOB_SLOTS && job.status == ST_ABORTED,
            $sformatf(
            "abort in flight: job %0d aborted %0d with %0d in flight, status %0d",
            job.id,
            job.aborted,
            job.in_flight_at_abort,
            job.status
            ));
    end
    set_random_timing();

    // abort during the reverse conversion
    rc_latency_min = 300;
    rc_latency_max = 300;
    for (int k = 0; k < 4; k++) begin
      job = new_job(k % CONTEXTS, 6, 64'h2d);
      job.abort_plan = ABORT_AT_RC;
      job.abort_value = 1 + 20 * k;
      queue_job(job);
    end
    run_all("abort in reverse conversion");
    set_random_timing();

    // an abort between jobs does nothing
    job_abort[0] = 1'b1;
    repeat (10) @(posedge clk);
    @(negedge clk);
    job_abort[0] = 1'b0;
    queue_job(new_job(0, 17, 64'h1_0001));
    run_all("abort while idle");

    // random traffic on every context
    for (int round = 0; round < 12; round++) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        int count;
        count = $urandom_range(1, 48 / CONTEXTS + 2);
        for (int i = 0; i < count; i++) queue_job(random_job(c));
      end
      run_all("random");
    end

    // every queued job must have finished
    foreach (jobs[i]) begin
      if (!jobs[i].finished) error($sformatf("job %0d never finished", jobs[i].id));
    end
    begin
      int status_count[8];
      int rc_stopped;
      rc_stopped = 0;
      foreach (status_count[i]) status_count[i] = 0;
      foreach (jobs[i]) begin
        status_count[jobs[i].status]++;
        if (jobs[i].rc_abort_seen) rc_stopped++;
      end
      $display("jobs %0d: OK %0d, ABORTED %0d (%0d in reverse conversion), INPUT_RANGE %0d,",
               jobs.size(), status_count[ST_OK], status_count[ST_ABORTED], rc_stopped,
               status_count[ST_INPUT_RANGE]);
      $display("  BUS_ERROR %0d, BAD_COMMAND %0d, cycles %0d", status_count[ST_BUS_ERROR],
               status_count[ST_BAD_COMMAND], cycle);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sjp_expctl failed");
    $finish;
  end

endmodule
