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

  // The model keeps every vector as one integer below its modulus, so its
  // width only bounds the test moduli and is independent of MAX_BITS. Random
  // public moduli stay within PUBLIC_W bits, and the private keys of the
  // test vectors need up to 2,048.
  localparam MODEL_W = 2048;
  localparam PUBLIC_W = 512;
  typedef bit [MODEL_W-1:0] num_t;
  typedef bit [2*MODEL_W-1:0] wide_t;

  localparam TIMEOUT = 4000000;

  // abort plans
  typedef enum int {
    ABORT_NONE,
    ABORT_DELAY,
    ABORT_AT_PRODUCT,
    ABORT_AT_FC,
    ABORT_AT_RC,
    ABORT_IN_FLIGHT,
    ABORT_AT_SINK,
    ABORT_AT_CLEAR
  } abort_plan_t;

  // unused encodings forced by the fault-injection test
  typedef enum bit [1:0] {
    FORCE_NONE,
    FORCE_STEP,
    FORCE_CONV,
    FORCE_REV
  } force_t;

  // a product as granted: grant and start cycles relative to the job start
  typedef struct {
    int cycle;
    int start;
    bit [1:0] kind;
    bit [1:0] modulus;
    bit [1:0] x_src;
    bit [1:0] y_src;
    bit [3:0] y_kind;
    bit [3:0] y2_kind;
    bit square;
  } trace_t;

  // one product of the specification's private sequence
  typedef struct {
    bit [1:0] kind;
    bit [1:0] modulus;
    bit [1:0] x_src;
    bit [1:0] y_src;
    bit [3:0] y_kind;
    bit [3:0] y2_kind;
    bit square;
  } pattern_t;

  // an RSA key of the test vectors
  typedef struct {
    int bits;
    num_t n;
    num_t d;
    num_t p;
    num_t q;
    num_t dp;
    num_t dq;
    num_t qinv;
    bit [63:0] e;
    int ebits;
    num_t em;
    num_t sig;
  } rsa_key_t;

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
    bit [CLASS_W-1:0] prime_class;
    int ebits;
    bit [63:0] e;
    num_t x;
    bit fc_error;
    int fc_error_at;
    bit rc_error;
    int rc_scratch_error_at;
    bit force_fail;
    int fail_at;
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
    bit [PRG_W-1:0] descs[$];
    int most_in_flight;
    int early_grants;
    int in_flight_at_abort;
    int conversions;
    int reversals;
    int fc_vec[5];
    int rc_vec[3];
    int fc_trace[$];
    int rc_trace[$];
    int ks_trace[$];
    int ks_reads;
    int sink_writes;
    int clear_reads;
    bit verify_seen;
    bit verify_failed;
    int verify_done_cycle;
    int wipes;
    bit wiped;
    int work_cycle;
    bit fault_seen;
    force_t forced;
    bit scratch_clear_at_wipe;
    int fault_cycle;
    int products_after_fault;
  endclass

  // banks
  num_t bank_n[BANKS];
  num_t bank_r2[BANKS];
  int bank_rbits[BANKS];
  bit bank_private[BANKS];
  rsa_key_t bank_key[BANKS];
  int bank_bits[BANKS];
  int bank_prime_rbits[BANKS];
  num_t bank_dp[BANKS];
  num_t bank_dq[BANKS];

  // vectors and the key store
  num_t vec_value[NVEC];
  bit vec_valid[NVEC];
  bit [63:0] ks_mem[int];
  rsa_key_t keys[$];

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
  int ks_ready_percent;
  bit latency_by_index;

  // ports
  logic clk;
  logic rst_n;
  logic [CONTEXTS-1:0] job_valid;
  logic [4*CONTEXTS-1:0] job_op;
  logic [BANK_W*CONTEXTS-1:0] job_bank;
  logic [CONTEXTS-1:0] job_private;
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
  logic [CONTEXTS-1:0] prod_fail;
  logic fc_req_valid;
  logic fc_req_src_ks;
  logic [ADDR_W-1:0] fc_req_src;
  logic [WORDS_W-1:0] fc_req_words;
  logic [CLASS_W-1:0] fc_req_class;
  logic [VEC_W-1:0] fc_req_vec;
  logic [RS_W-1:0] fc_req_rs;
  logic fc_req_cmp;
  logic [KS_ADDR_W-1:0] fc_req_cmp_addr;
  logic fc_req_clear;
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
  logic rc_req_sink_ks;
  logic rc_req_exact;
  logic rc_req_ready;
  logic rc_done;
  logic rc_bus_error;
  logic rc_abort;
  logic ks_req_valid;
  logic [KS_ADDR_W-1:0] ks_req_addr;
  logic ks_req_ready;
  logic ks_rsp_valid;
  logic [63:0] ks_rsp_data;
  logic wipe_req_valid;
  logic [CTX_W-1:0] wipe_req_ctx;
  logic wipe_req_ready;
  logic wipe_done;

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
      .job_private(job_private),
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
      .prod_fail(prod_fail),
      .fc_req_valid(fc_req_valid),
      .fc_req_src_ks(fc_req_src_ks),
      .fc_req_src(fc_req_src),
      .fc_req_words(fc_req_words),
      .fc_req_class(fc_req_class),
      .fc_req_vec(fc_req_vec),
      .fc_req_rs(fc_req_rs),
      .fc_req_cmp(fc_req_cmp),
      .fc_req_cmp_addr(fc_req_cmp_addr),
      .fc_req_clear(fc_req_clear),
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
      .rc_req_sink_ks(rc_req_sink_ks),
      .rc_req_exact(rc_req_exact),
      .rc_req_ready(rc_req_ready),
      .rc_done(rc_done),
      .rc_bus_error(rc_bus_error),
      .rc_abort(rc_abort),
      .ks_req_valid(ks_req_valid),
      .ks_req_addr(ks_req_addr),
      .ks_req_ready(ks_req_ready),
      .ks_rsp_valid(ks_rsp_valid),
      .ks_rsp_data(ks_rsp_data),
      .wipe_req_valid(wipe_req_valid),
      .wipe_req_ctx(wipe_req_ctx),
      .wipe_req_ready(wipe_req_ready),
      .wipe_done(wipe_done)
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

  function automatic num_t mul_mod(num_t x, num_t y, num_t n);
    return mod_n(wide_t'(x) * wide_t'(y), n);
  endfunction

  // t*2^-r mod n for t below n, one halving per bit
  function automatic num_t halve(num_t value, num_t n, int r);
    wide_t t;
    t = wide_t'(value);
    for (int i = 0; i < r; i++) begin
      if (t[0]) t = (t + wide_t'(n)) >> 1;
      else t = t >> 1;
    end
    return num_t'(t);
  endfunction

  // x*y*R^-1 mod N of a public bank, with R = 2^rbits
  function automatic num_t montgomery(num_t x, num_t y, int bank);
    return halve(mul_mod(x, y, bank_n[bank]), bank_n[bank], bank_rbits[bank]);
  endfunction

  function automatic num_t power(num_t x, bit [63:0] e, num_t n);
    num_t result;
    result = mod_n(wide_t'(1), n);
    for (int i = 63; i >= 0; i--) begin
      result = mul_mod(result, result, n);
      if (e[i]) result = mul_mod(result, x, n);
    end
    return result;
  endfunction

  function automatic num_t power_big(num_t x, num_t e, num_t n);
    num_t result;
    int   top;
    result = mod_n(wide_t'(1), n);
    top = 0;
    for (int i = 0; i < MODEL_W; i++) if (e[i]) top = i;
    for (int i = top; i >= 0; i--) begin
      result = mul_mod(result, result, n);
      if (e[i]) result = mul_mod(result, x, n);
    end
    return result;
  endfunction

  // CRT result of the exponents that a bank holds, as Garner's formula
  // gives it, so that a wrong dp yields the wrong value the hardware makes
  function automatic num_t crt_reference(num_t c, int bank);
    rsa_key_t key;
    num_t a_p;
    num_t a_q;
    num_t h;
    key = bank_key[bank];
    a_p = power_big(mod_n(wide_t'(c), key.p), bank_dp[bank], key.p);
    a_q = power_big(mod_n(wide_t'(c), key.q), bank_dq[bank], key.q);
    h = mul_mod(
        key.qinv,
        mod_n(
            wide_t'(a_p) + wide_t'(key.p) - wide_t'(mod_n(wide_t'(a_q), key.p)), key.p
        ),
        key.p
    );
    return num_t'(wide_t'(a_q) + wide_t'(h) * wide_t'(key.q));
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
    bank_private[bank] = 0;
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

  // key files of the test vectors

  task automatic load_key(string path);
    rsa_key_t key;
    int fd;
    string field;
    num_t value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error($sformatf("no key file %s", path));
      return;
    end
    key = '{default: 0};
    while ($fscanf(
        fd, "%s %h", field, value
    ) == 2) begin
      case (field)
        "bits": key.bits = int'(value);
        "n": key.n = value;
        "e": key.e = value[63:0];
        "d": key.d = value;
        "p": key.p = value;
        "q": key.q = value;
        "dp": key.dp = value;
        "dq": key.dq = value;
        "qinv": key.qinv = value;
        "em0": key.em = value;
        "sig0": key.sig = value;
        default: ;
      endcase
    end
    $fclose(fd);
    for (int i = 0; i < 64; i++) if (key.e[i]) key.ebits = i + 1;
    if (key.n != num_t'(wide_t'(key.p) * wide_t'(key.q)) || key.bits == 0)
      error($sformatf("%s: key fields", path));
    else keys.push_back(key);
  endtask

  // key store words of a number, least significant first
  task automatic ks_write(int address, num_t value, int words);
    for (int i = 0; i < words; i++) ks_mem[address+i] = value[64*i+:64];
  endtask

  function automatic num_t ks_read(int address, int words, bit clear);
    num_t value;
    value = '0;
    for (int i = 0; i < words; i++) begin
      if (ks_mem.exists(address + i)) value[64*i+:64] = ks_mem[address+i];
      if (clear) ks_mem[address+i] = 64'd0;
    end
    return value;
  endfunction

  function automatic int scratch_base(int ctx);
    return KS_SCRATCH_BASE + ctx * KS_SCRATCH_WORDS;
  endfunction

  function automatic bit scratch_clear(int ctx);
    for (int i = 0; i < KS_SCRATCH_WORDS; i++) begin
      if (ks_mem.exists(scratch_base(ctx) + i) && ks_mem[scratch_base(ctx)+i] != 0) return 0;
    end
    return 1;
  endfunction

  function automatic int class_of(int bits);
    return (bits + 32 * LANES - 1) / (32 * LANES);
  endfunction

  // A private key of the test vectors in a bank, used at a size of `bits`
  // (at least its own). An exponent can be replaced by an equivalent one,
  // dp + k*(p-1) with k > 0, or made wrong.
  task automatic make_private_bank(int bank, int key_index, int bits, int dp_form, int dq_form);
    rsa_key_t key;
    num_t limit;
    key = keys[key_index];
    bank_private[bank] = 1;
    bank_key[bank] = key;
    bank_bits[bank] = bits;
    bank_n[bank] = key.n;
    bank_rbits[bank] = 1 + $urandom_range(0, 95);
    bank_r2[bank] = mod_n(wide_t'(1) << (2 * bank_rbits[bank]), key.n);
    bank_prime_rbits[bank] = 1 + $urandom_range(0, 95);
    limit = (bits / 2 >= MODEL_W) ? '1 : (num_t'(1) << (bits / 2)) - 1;
    bank_dp[bank] = exponent_form(key.dp, key.p, limit, dp_form);
    bank_dq[bank] = exponent_form(key.dq, key.q, limit, dq_form);
    ks_write(bank * KS_BANK_WORDS + KS_DP, bank_dp[bank], bits / 128);
    ks_write(bank * KS_BANK_WORDS + KS_DQ, bank_dq[bank], bits / 128);
  endtask

  // 0 the key's own, 1 equivalent and larger, 2 wrong
  function automatic num_t exponent_form(num_t exponent, num_t prime, num_t limit, int form);
    num_t value;
    value = exponent;
    if (form == 1) begin
      for (int k = 0; k < 64; k++) begin
        num_t step;
        step = num_t'(wide_t'(prime - 1) * wide_t'($urandom_range(1, 1 << 20)));
        if (limit - value > step) value = value + step;
      end
    end else if (form == 2) begin
      value = value ^ random_num(256) ^ 1'b1;
    end
    return value;
  endfunction

  // a bank vector of a modulus group, as key setup would have formed it
  function automatic bit bank_vector(int bank, bit [1:0] modulus, bit [3:0] kind, output num_t v);
    rsa_key_t key;
    int r;
    v = '0;
    if (!bank_private[bank]) begin
      if (modulus != MOD_N || kind != BK_R2) return 0;
      v = bank_r2[bank];
      return 1;
    end
    key = bank_key[bank];
    r   = bank_prime_rbits[bank];
    case (modulus)
      MOD_N: begin
        if (kind == BK_R2) v = bank_r2[bank];
        else if (kind == BK_QR2) v = mod_n(wide_t'(key.q) << (2 * bank_rbits[bank]), key.n);
        else return 0;
      end
      MOD_P: begin
        if (kind == BK_R2) v = mod_n(wide_t'(1) << (2 * r), key.p);
        else if (kind == BK_X) v = mod_n(wide_t'(1) << (bank_bits[bank] / 2 + 2 * r), key.p);
        else if (kind == BK_QINV) v = key.qinv;
        else if (kind == BK_QNM) v = mod_n(wide_t'(key.p - key.qinv) << r, key.p);
        else return 0;
      end
      MOD_Q: begin
        if (kind == BK_R2) v = mod_n(wide_t'(1) << (2 * r), key.q);
        else if (kind == BK_X) v = mod_n(wide_t'(1) << (bank_bits[bank] / 2 + 2 * r), key.q);
        else return 0;
      end
      default: return 0;
    endcase
    return 1;
  endfunction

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
    job.class_value = CLASS_W'(class_of(size));
    job.ebits = ebits;
    if (ebits == 64) job.e = e_value;
    else job.e = e_value & ((64'd1 << ebits) - 64'd1);
    job.e[ebits-1] = 1'b1;
    job.x = mod_n(wide_t'(random_num(PUBLIC_W)), bank_n[job.bank]);
    job.fc_error_at = -1;
    job.rc_scratch_error_at = -1;
    job.fail_at = -1;
    job.fault_cycle = -1;
    job.abort_plan = ABORT_NONE;
    job.trace = {};
    return job;
  endfunction

  // RSA_PRIVATE on a bank, with the key's test message or a random input
  function automatic exp_job new_private_job(int bank, bit test_message);
    exp_job   job;
    rsa_key_t key;
    key = bank_key[bank];
    job = new_job(bank / 2, 2, 64'h3);
    job.op = OP_RSA_PRIVATE;
    job.bank = bank;
    job.words = WORDS_W'(bank_bits[bank] / 64);
    job.class_value = CLASS_W'(class_of(bank_bits[bank]));
    job.prime_class = CLASS_W'(class_of(bank_bits[bank] / 2));
    job.ebits = key.ebits;
    job.e = key.e;
    job.x = test_message ? key.em : mod_n(wide_t'(random_num(MODEL_W)), key.n);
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
    by_src[job.src+job.words*4] = job;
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
    num_t x2;
    num_t y2;
    int z;
    exp_job job;
  } slot_t;

  slot_t slot[JOB_SLOTS];
  int grant_age;
  bit done_fail[CONTEXTS][$];
  int lane_pointer;
  bit [CONTEXTS-1:0] prev_hold;

  bit fc_active;
  int fc_left;
  exp_job fc_job;
  int fc_vec;
  int fc_index;
  bit rc_active;
  int rc_left;
  exp_job rc_job;
  int rc_vec;
  int rc_index;
  int ks_due[$];
  int ks_due_address[$];
  bit wipe_active;
  int wipe_left;
  exp_job wipe_job;

  bit [CONTEXTS-1:0] abort_driven;
  int abort_age[CONTEXTS];

  // the value of an encoding forced by the fault-injection test
  logic [3:0] forced_value;

  function automatic int product_count(int ebits);
    return 2 + 2 * (ebits - 1) + 1;
  endfunction

  // products of a private job: four to enter both ladders, four per ladder
  // step over S/2 bits, two for Garner, two to recombine, the verify ladder
  // and VERIFY
  function automatic int private_count(exp_job job);
    return 4 + 4 * (int'(job.words) * 32) + 2 + 2 + product_count(job.ebits) + 1;
  endfunction

  function automatic int expected_products(exp_job job);
    return (job.op == OP_RSA_PRIVATE) ? private_count(job) : product_count(job.ebits);
  endfunction

  function automatic pattern_t pattern(bit [1:0] kind, bit [1:0] modulus, bit [1:0] x_src,
                                       bit [1:0] y_src, bit [3:0] y_kind, bit [3:0] y2_kind,
                                       bit square);
    pattern_t p;
    p.kind = kind;
    p.modulus = modulus;
    p.x_src = x_src;
    p.y_src = y_src;
    p.y_kind = y_kind;
    p.y2_kind = y2_kind;
    p.square = square;
    return p;
  endfunction

  // Product i of the private sequence of the specification. Bank kinds are
  // compared only where y is a bank vector, and y2 only for PRODUCT2.
  function automatic pattern_t private_pattern(exp_job job, int i);
    int steps;
    int garner;
    int verify;
    int k;
    steps  = int'(job.words) * 32;
    garner = 4 + 4 * steps;
    verify = garner + 4;
    if (i < 4) begin
      if (i % 2 == 0)
        return pattern(PRG_PRODUCT2, (i < 2) ? MOD_P : MOD_Q, SRC_WRAM, SRC_BANK, BK_R2, BK_X, 0);
      return pattern(PRG_PRODUCT, (i < 2) ? MOD_P : MOD_Q, SRC_ONE, SRC_BANK, BK_R2, 0, 0);
    end
    if (i < garner)
      return pattern(
          PRG_PRODUCT, ((i - 4) % 4 < 2) ? MOD_P : MOD_Q, SRC_WRAM, SRC_WRAM, 0, 0, (i % 2) == 1
      );
    if (i == garner) return pattern(PRG_PRODUCT, MOD_Q, SRC_WRAM, SRC_ONE, 0, 0, 0);
    if (i == garner + 1)
      return pattern(PRG_PRODUCT2, MOD_P, SRC_WRAM, SRC_BANK, BK_QINV, BK_QNM, 0);
    if (i == garner + 2) return pattern(PRG_PRODUCT2, MOD_N, SRC_WRAM, SRC_BANK, BK_QR2, BK_R2, 0);
    if (i == garner + 3) return pattern(PRG_PRODUCT, MOD_N, SRC_WRAM, SRC_ONE, 0, 0, 0);
    k = i - verify;
    if (k == 0) return pattern(PRG_PRODUCT, MOD_N, SRC_WRAM, SRC_BANK, BK_R2, 0, 0);
    if (k < product_count(job.ebits) - 1)
      return pattern(PRG_PRODUCT, MOD_N, SRC_WRAM, SRC_WRAM, 0, 0, k % 2 == 1);
    if (k == product_count(job.ebits) - 1)
      return pattern(PRG_PRODUCT, MOD_N, SRC_WRAM, SRC_ONE, 0, 0, 0);
    return pattern(PRG_VERIFY, MOD_N, SRC_WRAM, SRC_WRAM, 0, 0, 0);
  endfunction

  function automatic string pattern_text(pattern_t p);
    return $sformatf(
        "kind %0d mod %0d x %0d y %0d/%0d y2 %0d square %0d",
        p.kind,
        p.modulus,
        p.x_src,
        p.y_src,
        p.y_kind,
        p.y2_kind,
        p.square
    );
  endfunction

  function automatic pattern_t observed(bit [PRG_W-1:0] desc);
    pattern_t p;
    p = pattern(
        desc[PRG_KIND+:2],
        desc[PRG_MOD+:2],
        desc[PRG_X_SRC+:2],
        desc[PRG_Y_SRC+:2],
        (desc[PRG_Y_SRC+:2] == SRC_BANK) ? desc[PRG_Y_KIND+:4] : 4'd0,
        (desc[PRG_KIND+:2] == PRG_PRODUCT2) ? desc[PRG_Y2_KIND+:4] : 4'd0,
        desc[PRG_X_SRC+:2] == SRC_WRAM && desc[PRG_Y_SRC+:2] == SRC_WRAM &&
                desc[PRG_X+:VEC_W] == desc[PRG_Y+:VEC_W]
    );
    if (desc[PRG_KIND+:2] == PRG_PRODUCT2 && desc[PRG_Y2_SRC+:2] != SRC_BANK) p.y2_kind = 4'hf;
    return p;
  endfunction

  // The vectors of a private job link up as the specification says: a_q is
  // read by h, converted exactly, and m_out is kept for the verify ladder and
  // the result.
  function automatic bit private_links(exp_job job);
    int garner;
    int verify;
    bit [PRG_W-1:0] a_q;
    bit [PRG_W-1:0] h;
    bit [PRG_W-1:0] m_bar;
    bit [PRG_W-1:0] m_out;
    bit [PRG_W-1:0] map;
    garner = 4 + 4 * int'(job.words) * 32;
    verify = garner + 4;
    if (job.descs.size() <= verify) return 1;
    a_q = job.descs[garner];
    h = job.descs[garner+1];
    m_bar = job.descs[garner+2];
    m_out = job.descs[garner+3];
    map = job.descs[verify];
    if (h[PRG_X2+:VEC_W] != a_q[PRG_Z+:VEC_W]) return 0;
    if (m_out[PRG_X+:VEC_W] != m_bar[PRG_Z+:VEC_W]) return 0;
    if (map[PRG_X+:VEC_W] != m_out[PRG_Z+:VEC_W]) return 0;
    if (job.reversals >= 2 &&
        (job.rc_vec[0] != int'(a_q[PRG_Z+:VEC_W]) || job.rc_vec[1] != int'(h[PRG_Z+:VEC_W])))
      return 0;
    if (job.reversals == 3 && job.rc_vec[2] != int'(m_out[PRG_Z+:VEC_W])) return 0;
    if (job.conversions >= 5 && (m_bar[PRG_X+:VEC_W] != job.fc_vec[3] ||
                                 m_bar[PRG_X2+:VEC_W] != job.fc_vec[4]))
      return 0;
    return 1;
  endfunction

  // A finished job is checked against the model here.
  task automatic finish_job(exp_job job, bit [2:0] status);
    bit [2:0] expected;
    string tag;
    bit scratch_stage;
    bit scratch_ok;
    num_t want;
    job.finished = 1;
    job.status = status;
    job.done_cycle = cycle;
    tag = $sformatf(
        "job %0d ctx %0d %s ebits %0d",
        job.id,
        job.ctx,
        (job.op == OP_RSA_PRIVATE) ? "private" : "public",
        job.ebits
    );
    if (job.op == OP_RSA_PRIVATE && bank_private[job.bank]) want = crt_reference(job.x, job.bank);
    else want = power(job.x, job.e, bank_n[job.bank]);
    if (job.op == OP_RSA_PRIVATE && !bank_private[job.bank]) expected = ST_NO_KEY;
    // A private job's status is final when its wipe starts, after its last
    // work, so an abort from then on may leave it as it was.
    else if (job.aborted && !(status != ST_ABORTED && job.op == OP_RSA_PRIVATE &&
                              job.abort_cycle >= job.work_cycle))
      expected = ST_ABORTED;
    else if (job.fc_error || job.fc_error_at == 0) expected = ST_BUS_ERROR;
    else if (job.x >= bank_n[job.bank]) expected = ST_INPUT_RANGE;
    else if (job.fc_error_at > 0) expected = ST_BUS_ERROR;
    else if (job.fault_seen || job.forced != FORCE_NONE || job.rc_scratch_error_at >= 0)
      expected = ST_BUS_ERROR;
    else if (job.op == OP_RSA_PRIVATE && (job.force_fail || power(
            want, job.e, bank_n[job.bank]
        ) != job.x))
      expected = ST_VERIFY_FAIL;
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
    if (done_fail[job.ctx].size() != 0 || (fc_active && fc_job == job) ||
        (rc_active && rc_job == job)) begin
      error($sformatf("%s: done with work outstanding", tag));
      return;
    end
    if (job.products_after_fault > 1) begin
      error($sformatf("%s: %0d products requested after a fault", tag, job.products_after_fault));
      return;
    end
    if (job.products_after_abort > 1) begin
      error($sformatf("%s: %0d products requested after abort", tag, job.products_after_abort));
      return;
    end

    if (expected == ST_OK || expected == ST_VERIFY_FAIL ||
        (expected == ST_BUS_ERROR && job.rc_error)) begin
      if (job.products != expected_products(job)) begin
        error($sformatf("%s: %0d products, expected %0d", tag, job.products, expected_products(job)
              ));
        return;
      end
      if (!check_pattern(job)) begin
        error($sformatf("%s: product sequence does not follow the ladder pattern", tag));
        return;
      end
    end
    if (expected == ST_ABORTED && job.products > expected_products(job)) begin
      error($sformatf("%s: aborted job ran %0d products", tag, job.products));
      return;
    end
    if (expected == ST_OK) begin
      if (!job.result_written || job.result != want) begin
        error($sformatf("%s: result %h, expected %h", tag, job.result, want));
        return;
      end
    end else if (job.result_written && !job.rc_error && job.forced != FORCE_REV &&
                 !(expected == ST_ABORTED && job.abort_cycle > job.rc_done_cycle)) begin
      error($sformatf("%s: result written with status %0d", tag, status));
      return;
    end

    // a private job reports only after its wipe, and a public one never asks
    if (job.op == OP_RSA_PRIVATE && bank_private[job.bank]) begin
      if (job.wipes != 1 || !job.wiped) begin
        error($sformatf("%s: %0d wipes, done %0d", tag, job.wipes, job.wiped));
        return;
      end
    end else if (job.wipes != 0) begin
      error($sformatf("%s: wipe of a job that used no private key", tag));
      return;
    end
    if (expected == ST_ABORTED && job.rc_seen && job.abort_cycle >= job.rc_accept_cycle &&
        job.rc_done_cycle - job.abort_cycle >= 2 && !job.rc_abort_seen) begin
      error($sformatf("%s: reverse conversion not stopped by rc_abort", tag));
      return;
    end

    // private work: dp and dq read in full, the scratch stage whole or not at
    // all, and the scratch area clear before the wipe
    if (job.op == OP_RSA_PRIVATE) begin
      scratch_stage = (expected == ST_OK || expected == ST_VERIFY_FAIL ||
                       (expected == ST_BUS_ERROR && job.rc_error));
      if (expected == ST_NO_KEY && (job.fc_seen || job.ks_reads != 0 || job.products != 0)) begin
        error($sformatf("%s: NO_KEY job did work", tag));
        return;
      end
      if (scratch_stage && job.ks_reads != 2 * int'(job.words) / 2) begin
        error($sformatf("%s: %0d key store reads, expected %0d", tag, job.ks_reads, job.words));
        return;
      end
      // an unused conversion index may cut the scratch stage short
      if ((job.forced != FORCE_CONV && job.forced != FORCE_REV && job.rc_scratch_error_at < 0 &&
           !((job.sink_writes == 0 && job.clear_reads == 0) ||
             (job.sink_writes == 2 && job.clear_reads == 2))) ||
          (scratch_stage && job.sink_writes != 2)) begin
        error($sformatf(
              "%s: %0d scratch writes, %0d clearing reads", tag, job.sink_writes, job.clear_reads));
        return;
      end
      scratch_ok = (job.wipes == 0) ?
          scratch_clear(job.ctx) :
          (job.scratch_clear_at_wipe || job.forced != FORCE_NONE || job.rc_scratch_error_at >= 0);
      if (!scratch_ok) begin
        error($sformatf("%s: scratch area not clear", tag));
        return;
      end
      if (!private_links(job)) begin
        error($sformatf("%s: vectors of the private sequence do not link up", tag));
        return;
      end
      if (expected == ST_OK && bank_dp[job.bank] == bank_key[job.bank].dp &&
          bank_dq[job.bank] == bank_key[job.bank].dq) begin
        want = power_big(job.x, bank_key[job.bank].d, bank_n[job.bank]);
        if (job.result != want || (job.x == bank_key[job.bank].em &&
                                   job.result != bank_key[job.bank].sig)) begin
          error($sformatf("%s: result differs from the key's d or signature", tag));
          return;
        end
      end
    end
    passed++;
  endtask

  // The pattern of an RSA_PUBLIC product sequence depends on ebits only:
  // R2, square, then per ladder bit R0*R1 and a square, and last one. The
  // private sequence depends on S and ebits only.
  function automatic bit check_pattern(exp_job job);
    if (job.op == OP_RSA_PRIVATE) begin
      if (job.trace.size() != private_count(job)) return 0;
      for (int i = 0; i < job.trace.size(); i++) begin
        if (observed(job.descs[i]) != private_pattern(job, i)) return 0;
      end
      return 1;
    end
    if (job.trace.size() != product_count(job.ebits)) return 0;
    for (int i = 0; i < job.trace.size(); i++) begin
      bit [1:0] want_y;
      if (i == 0) want_y = SRC_BANK;
      else if (i == job.trace.size() - 1) want_y = SRC_ONE;
      else want_y = SRC_WRAM;
      if (job.trace[i].x_src != SRC_WRAM || job.trace[i].y_src != want_y) return 0;
      if (i == 0 && job.trace[i].y_kind != BK_R2) return 0;
      if (i >= 1 && i < job.trace.size() - 1 && job.trace[i].square != (i % 2 == 1)) return 0;
    end
    return 1;
  endfunction

  // read one product operand from the model
  function automatic bit operand(exp_job job, bit [1:0] source, bit [3:0] kind, int vec,
                                 bit [1:0] modulus, output num_t v);
    if (source == SRC_BANK) return bank_vector(job.bank, modulus, kind, v);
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

  function automatic num_t modulus_of(int bank, bit [1:0] modulus);
    if (modulus == MOD_P) return bank_key[bank].p;
    if (modulus == MOD_Q) return bank_key[bank].q;
    return bank_n[bank];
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
          job_private[c] = bank_private[job.bank];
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
            ABORT_AT_SINK: fire = (job.sink_writes > job.abort_value);
            ABORT_AT_CLEAR: fire = (job.clear_reads > job.abort_value);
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
          if (slot[s].left <= 0) finish_product(s);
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
        prod_fail[c] = 1'b0;
        if (done_fail[c].size() != 0) begin
          prod_done[c] = 1'b1;
          prod_fail[c] = done_fail[c].pop_front();
          if (ctx_job[c] != null) begin
            ctx_job[c].work_cycle = cycle;
            if (prod_fail[c] && ctx_job[c].fault_seen && ctx_job[c].fault_cycle < 0)
              ctx_job[c].fault_cycle = cycle;
          end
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
      key_store();
      wipe_model();
    end
  end

  // Step of product i of a public job: the map, the square, one per ladder
  // bit and the exit.
  function automatic int step_of(exp_job job, int index);
    if (index < 2) return index;
    if (index == product_count(job.ebits) - 1) return job.ebits + 1;
    return 2 + (index - 2) / 2;
  endfunction

  function automatic bit reads_vector(bit [PRG_W-1:0] desc, int vec);
    return (desc[PRG_X_SRC+:2] == SRC_WRAM && int'(desc[PRG_X+:VEC_W]) == vec) ||
        (desc[PRG_Y_SRC+:2] == SRC_WRAM && int'(desc[PRG_Y+:VEC_W]) == vec) ||
        (desc[PRG_KIND+:2] == PRG_PRODUCT2 && int'(desc[PRG_X2+:VEC_W]) == vec) ||
        (desc[PRG_KIND+:2] == PRG_PRODUCT2 && desc[PRG_Y2_SRC+:2] == SRC_WRAM &&
         int'(desc[PRG_Y2+:VEC_W]) == vec);
  endfunction

  function automatic bit writes_vector(bit [PRG_W-1:0] desc, int vec);
    return desc[PRG_KIND+:2] != PRG_VERIFY && int'(desc[PRG_Z+:VEC_W]) == vec;
  endfunction

  // read after write, write after write and write after read against every
  // older product still in a slot
  function automatic bit blocked(int s);
    if (slot[s].desc[PRG_KIND+:2] == PRG_VERIFY) begin
      for (int t = 0; t < JOB_SLOTS; t++) begin
        if (t != s && slot[t].busy && slot[t].age < slot[s].age && (writes_vector(
                slot[t].desc, int'(slot[s].desc[PRG_X+:VEC_W])
            ) || writes_vector(
                slot[t].desc, int'(slot[s].desc[PRG_Y+:VEC_W])
            )))
          return 1;
      end
      return 0;
    end
    for (int t = 0; t < JOB_SLOTS; t++) begin
      if (t != s && slot[t].busy && slot[t].age < slot[s].age) begin
        if (slot[t].desc[PRG_KIND+:2] != PRG_VERIFY && reads_vector(slot[s].desc, slot[t].z))
          return 1;
        if (slot[t].desc[PRG_KIND+:2] != PRG_VERIFY && slot[s].z == slot[t].z) return 1;
        if (!slot[t].started && reads_vector(slot[t].desc, slot[s].z)) return 1;
      end
    end
    return 0;
  endfunction

  // A latency that varies with the product's place in its job but not with
  // anything else, so that products finish out of order and their waits
  // in the sequencer show, while two jobs with the same sequence still see
  // the same latencies.
  function automatic int index_latency(int index);
    bit [31:0] mixed;
    mixed = 32'(index) * 32'h9e37_79b9;
    return 1 + int'(mixed[31:26]);
  endfunction

  task automatic start_product(int s);
    exp_job job;
    bit [PRG_W-1:0] desc;
    bit [1:0] modulus;
    bit ok;
    job = slot[s].job;
    desc = slot[s].desc;
    modulus = desc[PRG_MOD+:2];
    ok = operand(job, desc[PRG_X_SRC+:2], 4'd0, int'(desc[PRG_X+:VEC_W]), modulus, slot[s].x);
    ok &= operand(
        job, desc[PRG_Y_SRC+:2], desc[PRG_Y_KIND+:4], int'(desc[PRG_Y+:VEC_W]), modulus, slot[s].y
    );
    slot[s].x2 = 0;
    slot[s].y2 = 0;
    if (desc[PRG_KIND+:2] == PRG_PRODUCT2) begin
      ok &= operand(job, SRC_WRAM, 4'd0, int'(desc[PRG_X2+:VEC_W]), modulus, slot[s].x2);
      ok &= operand(
          job,
          desc[PRG_Y2_SRC+:2],
          desc[PRG_Y2_KIND+:4],
          int'(desc[PRG_Y2+:VEC_W]),
          modulus,
          slot[s].y2
      );
    end
    if (!ok)
      error($sformatf(
            "job %0d: product %0d reads an unwritten or foreign vector", job.id, slot[s].index));
    if (desc[PRG_KIND+:2] != PRG_VERIFY) vec_valid[slot[s].z] = 0;
    slot[s].started = 1;
    slot[s].left = latency_by_index ? index_latency(slot[s].index) :
        $urandom_range(prod_latency_min, prod_latency_max);
    job.trace[slot[s].index].start = cycle - job.start_cycle;
  endtask

  // The result of a product: z = (x*y + x2*y2)*R^-1 modulo the product's
  // modulus, or the verify check.
  task automatic finish_product(int s);
    exp_job job;
    bit [PRG_W-1:0] desc;
    num_t m;
    num_t t;
    int r;
    bit fail;
    job = slot[s].job;
    desc = slot[s].desc;
    m = modulus_of(slot[s].bank, desc[PRG_MOD+:2]);
    r = (desc[PRG_MOD+:2] == MOD_N) ? bank_rbits[slot[s].bank] : bank_prime_rbits[slot[s].bank];
    fail = 0;
    if (desc[PRG_KIND+:2] == PRG_VERIFY) begin
      fail = job.force_fail || (mod_n(wide_t'(slot[s].x), m) != mod_n(wide_t'(slot[s].y), m));
      job.verify_seen = 1;
      job.verify_failed = fail;
      job.verify_done_cycle = cycle - job.start_cycle;
    end else begin
      t = mul_mod(slot[s].x, slot[s].y, m);
      if (desc[PRG_KIND+:2] == PRG_PRODUCT2)
        t = mod_n(wide_t'(t) + wide_t'(mul_mod(slot[s].x2, slot[s].y2, m)), m);
      vec_value[slot[s].z] = halve(t, m, r);
      vec_valid[slot[s].z] = 1;

      // an injected fault keeps the result and only sets the fail bit
      if (slot[s].index == job.fail_at) begin
        fail = 1;
        job.fault_seen = 1;
      end
    end
    done_fail[slot[s].ctx].push_back(fail);
    slot[s].busy = 0;
  endtask

  task automatic grant_product(int s, int c);
    exp_job job;
    bit [PRG_W-1:0] desc;
    int bank;
    int in_flight;
    int step;
    bit bit_free;
    trace_t entry;
    pattern_t want;
    job  = ctx_job[c];
    desc = prod_desc[PRG_W*c+:PRG_W];
    if (job == null) begin
      error($sformatf("ctx %0d: product request without a job", c));
      return;
    end
    bank = int'(desc[PRG_BANK+:BANK_W]);
    if (job.op == OP_RSA_PRIVATE) begin
      want = private_pattern(job, job.products);
      if (job.products >= private_count(job) || observed(desc) != want) begin
        error($sformatf(
              "job %0d: product %0d is %s, expected %s",
              job.id,
              job.products,
              pattern_text(
                  observed(desc)
              ),
              pattern_text(
                  want
              )
              ));
      end
      if (bank != job.bank || desc[PRG_CLASS+:CLASS_W] !=
          ((desc[PRG_MOD+:2] == MOD_N) ? job.class_value : job.prime_class))
        error($sformatf("job %0d: product descriptor fields %h", job.id, desc));
    end else if (desc[PRG_KIND+:2] != PRG_PRODUCT || desc[PRG_MOD+:2] != MOD_N ||
                 bank != job.bank || desc[PRG_CLASS+:CLASS_W] != job.class_value) begin
      error($sformatf("job %0d: product descriptor fields %h", job.id, desc));
    end
    if (int'(desc[PRG_Z+:VEC_W]) < c * CTX_VECS || int'(desc[PRG_Z+:VEC_W]) >= (c + 1) * CTX_VECS)
      error($sformatf("job %0d: product writes a foreign vector", job.id));

    // Only a product that reads every result of the step before may be
    // granted while that step still has products in flight, because which
    // result the others read depends on the exponent bits. The private
    // ladders are checked by their timing instead.
    in_flight = 1;
    for (int t = 0; t < JOB_SLOTS; t++) begin
      if (slot[t].busy && slot[t].job == job) in_flight++;
    end
    if (job.op != OP_RSA_PRIVATE) begin
      step = step_of(job, job.products);
      bit_free = (step == 1) || (step >= 2 && step <= job.ebits && job.products % 2 == 0);
      for (int t = 0; t < JOB_SLOTS; t++) begin
        if (slot[t].busy && slot[t].job == job && step_of(job, slot[t].index) < step) begin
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
    entry.kind = desc[PRG_KIND+:2];
    entry.modulus = desc[PRG_MOD+:2];
    entry.x_src = desc[PRG_X_SRC+:2];
    entry.y_src = desc[PRG_Y_SRC+:2];
    entry.y_kind = desc[PRG_Y_KIND+:4];
    entry.y2_kind = desc[PRG_Y2_KIND+:4];
    entry.square = (desc[PRG_Y_SRC+:2] == SRC_WRAM) && (desc[PRG_X+:VEC_W] == desc[PRG_Y+:VEC_W]);
    job.trace.push_back(entry);
    job.descs.push_back(desc);
    job.products++;
    if (job.fault_cycle >= 0 && cycle > job.fault_cycle) job.products_after_fault++;
  endtask

  // Forward conversions: the input with its compare, then for a private job
  // c_lo and c_hi in the primes' class, and later the two scratch values.
  task automatic forward_converter();
    fc_done = 1'b0;
    fc_below = 1'b0;
    fc_bus_error = 1'b0;
    if (fc_active) begin
      fc_left--;
      if (fc_left <= 0) begin
        num_t value;
        int   half;
        fc_active = 0;
        fc_done = 1'b1;
        fc_job.work_cycle = cycle;
        half = int'(fc_job.words) * 32;
        case (fc_index)
          1: value = fc_job.x & ((num_t'(1) << half) - 1);
          2: value = fc_job.x >> half;
          3: value = ks_read(scratch_base(fc_job.ctx) + KS_SCRATCH_H, int'(fc_job.words) / 2, 1);
          4:
          value = ks_read(scratch_base(fc_job.ctx) + KS_SCRATCH_A, int'(fc_job.words) / 2 + 1, 1);
          default: value = fc_job.x;
        endcase
        fc_bus_error = fc_job.fc_error || (fc_job.fc_error_at == fc_index);
        fc_below = (fc_job.x < bank_n[fc_job.bank]);
        if (!fc_bus_error) begin
          vec_value[fc_vec] = value;
          vec_valid[fc_vec] = 1;
        end
      end
    end
    fc_req_ready = !fc_active && ($urandom_range(1, 100) <= ready_percent);
    if (fc_req_valid && fc_req_ready) begin
      exp_job job;
      int index;
      bit fields_ok;
      int half_words;
      if (fc_req_src_ks) begin
        int owner;
        owner = (int'(fc_req_src) - KS_SCRATCH_BASE) / KS_SCRATCH_WORDS;
        if (int'(fc_req_src) < KS_SCRATCH_BASE || owner >= CONTEXTS || ctx_job[owner] == null) begin
          error($sformatf("fc request from key store address %h", fc_req_src));
          return;
        end
        job = ctx_job[owner];
      end else begin
        if (!by_src.exists(fc_req_src)) begin
          error($sformatf("fc request from unknown address %h", fc_req_src));
          return;
        end
        job = by_src[fc_req_src];
      end
      index = job.conversions;
      half_words = int'(job.words) / 2;
      fields_ok = (fc_req_rs == RS_W'(fc_req_vec)) &&
          (int'(fc_req_vec) / CTX_VECS == job.ctx) && (fc_req_cmp == (index == 0)) &&
          (fc_req_src_ks == (index >= 3)) && (fc_req_clear == (index >= 3)) &&
          (fc_req_cmp_addr == KS_ADDR_W'(job.bank * KS_BANK_WORDS + KS_N));
      case (index)
        0: begin
          fields_ok &= (fc_req_src == job.src) && (fc_req_words == job.words) &&
              (fc_req_class == job.class_value);
          if (job.op != OP_RSA_PRIVATE) fields_ok &= (fc_req_vec == VEC_W'(job.ctx * CTX_VECS));
        end
        1, 2:
        fields_ok &= (job.op == OP_RSA_PRIVATE) &&
            (fc_req_src == job.src + ((index == 2) ? job.words * 4 : 0)) &&
            (int'(fc_req_words) == half_words) && (fc_req_class == job.prime_class);
        3:
        fields_ok &= (int'(fc_req_src) == scratch_base(
            job.ctx
        ) + KS_SCRATCH_H) && (int'(fc_req_words) == half_words) &&
            (fc_req_class == job.class_value);
        4:
        fields_ok &= (int'(fc_req_src) == scratch_base(
            job.ctx
        ) + KS_SCRATCH_A) && (int'(fc_req_words) == half_words + 1) &&
            (fc_req_class == job.class_value);
        default: fields_ok = 0;
      endcase
      if (index == 3 && job.sink_writes != 2) fields_ok = 0;
      if (!fields_ok) error($sformatf("job %0d: forward conversion %0d fields", job.id, index));
      if (ctx_job[job.ctx] != job)
        error($sformatf("job %0d: fc request of a finished job", job.id));
      if (index >= 1 && index <= 2 && job.products != 0)
        error($sformatf("job %0d: operand conversion after a product", job.id));
      if (index >= 3) begin
        for (int t = 0; t < JOB_SLOTS; t++)
        if (slot[t].busy && slot[t].job == job)
          error($sformatf("job %0d: scratch conversion with products in flight", job.id));
        job.clear_reads++;
      end
      fc_active = 1;
      fc_job = job;
      fc_vec = int'(fc_req_vec);
      fc_index = index;
      fc_left = $urandom_range(fc_latency_min, fc_latency_max);
      job.fc_seen = 1;
      if (index < 5) job.fc_vec[index] = fc_vec;
      job.fc_trace.push_back(cycle - job.start_cycle);
      job.conversions++;
    end
  endtask

  // Key setup's wipe of a private job's vectors and scratch words, one at a
  // time. A job asks only once every product and conversion of it is over.
  task automatic wipe_model();
    wipe_done = 1'b0;
    if (wipe_active) begin
      wipe_left--;
      if (wipe_left <= 0) begin
        wipe_active = 0;
        wipe_done   = 1'b1;
        if (wipe_job != null) begin
          wipe_job.wiped = 1;
          for (int i = 0; i < KS_SCRATCH_WORDS; i++) ks_mem[scratch_base(wipe_job.ctx)+i] = 64'd0;
        end
      end
    end
    wipe_req_ready = !wipe_active && ($urandom_range(1, 100) <= ready_percent);
    if (wipe_req_valid && wipe_req_ready) begin
      exp_job job;
      job = ctx_job[wipe_req_ctx];
      if (job == null || job.op != OP_RSA_PRIVATE || !bank_private[job.bank]) begin
        error($sformatf("ctx %0d: wipe without a private job", wipe_req_ctx));
      end else begin
        for (int s = 0; s < JOB_SLOTS; s++)
        if (slot[s].busy && slot[s].job == job)
          error($sformatf("job %0d: wipe with a product in slot %0d", job.id, s));
        if ((fc_active && fc_job == job) || (rc_active && rc_job == job) ||
            done_fail[job.ctx].size() != 0)
          error($sformatf("job %0d: wipe with a conversion or a done outstanding", job.id));
        job.wipes++;
        job.scratch_clear_at_wipe = scratch_clear(job.ctx);
      end
      wipe_active = 1;
      wipe_job = job;
      wipe_left = $urandom_range(fc_latency_min, fc_latency_max);
    end
  endtask

  // Reverse conversions: for a private job a_q exactly and h modulo p into
  // the scratch area, then the result.
  task automatic reverse_converter();
    rc_done = 1'b0;
    rc_bus_error = 1'b0;
    if (rc_active) begin
      if (rc_abort) begin
        if (!rc_job.aborted) error($sformatf("job %0d: rc_abort without an abort", rc_job.id));
        if (rc_index != 2) error($sformatf("job %0d: rc_abort of a scratch conversion", rc_job.id));
        rc_job.rc_abort_seen = 1;
        if (rc_left > 2) rc_left = 2;
      end
      rc_left--;
      if (rc_left <= 0) begin
        rc_active = 0;
        rc_done = 1'b1;
        rc_job.work_cycle = cycle;
        if (!vec_valid[rc_vec]) error($sformatf("job %0d: rc of an unwritten vector", rc_job.id));
        if (rc_index == 2) begin
          rc_job.rc_done_cycle = cycle;
          rc_bus_error = rc_job.rc_error;
          if (!rc_job.rc_abort_seen && !rc_job.rc_error) begin
            rc_job.result = mod_n(wide_t'(vec_value[rc_vec]), bank_n[rc_job.bank]);
            rc_job.result_written = 1;
          end
        end else if (rc_index == rc_job.rc_scratch_error_at) begin
          rc_bus_error = 1'b1;
        end else if (rc_index == 0) begin
          int words;
          words = int'(rc_job.words) / 2 + 1;
          if (vec_value[rc_vec] >> (64 * words) != 0)
            error($sformatf("job %0d: exact conversion does not fit", rc_job.id));
          ks_write(scratch_base(rc_job.ctx) + KS_SCRATCH_A, vec_value[rc_vec], words);
        end else begin
          ks_write(scratch_base(rc_job.ctx) + KS_SCRATCH_H, mod_n(
                   wide_t'(vec_value[rc_vec]), bank_key[rc_job.bank].p), int'(rc_job.words) / 2);
        end
      end
    end else if (rc_abort && !rc_req_valid) error("rc_abort while no reverse conversion runs");
    rc_req_ready = !rc_active && ($urandom_range(1, 100) <= ready_percent);
    if (rc_req_valid && rc_req_ready) begin
      exp_job job;
      int index;
      bit fields_ok;
      int half_words;
      int base;
      if (rc_req_sink_ks) begin
        int owner;
        owner = (int'(rc_req_dst) - KS_SCRATCH_BASE) / KS_SCRATCH_WORDS;
        if (int'(rc_req_dst) < KS_SCRATCH_BASE || owner >= CONTEXTS || ctx_job[owner] == null) begin
          error($sformatf("rc request to key store address %h", rc_req_dst));
          return;
        end
        job = ctx_job[owner];
      end else begin
        if (!by_dst.exists(rc_req_dst)) begin
          error($sformatf("rc request to unknown address %h", rc_req_dst));
          return;
        end
        job = by_dst[rc_req_dst];
      end
      index = (job.op == OP_RSA_PRIVATE) ? job.reversals : 2;
      half_words = int'(job.words) / 2;
      base = job.bank * KS_BANK_WORDS;
      fields_ok = (int'(rc_req_vec) / CTX_VECS == job.ctx);
      case (index)
        0:
        fields_ok &= rc_req_sink_ks && rc_req_exact && (rc_req_class == job.prime_class) &&
            (int'(rc_req_words) == half_words + 1) &&
            (int'(rc_req_dst) == scratch_base(
            job.ctx
        ) + KS_SCRATCH_A);
        1:
        fields_ok &= rc_req_sink_ks && !rc_req_exact && (rc_req_class == job.prime_class) &&
            (int'(rc_req_words) == half_words) && (int'(rc_req_n_addr) == base + KS_P) &&
            (int'(rc_req_dst) == scratch_base(
            job.ctx
        ) + KS_SCRATCH_H);
        2: begin
          fields_ok &= !rc_req_sink_ks && !rc_req_exact && (rc_req_words == job.words) &&
              (rc_req_class == job.class_value) && (int'(rc_req_n_addr) == base + KS_N) &&
              (rc_req_dst == job.dst);
          if (job.op != OP_RSA_PRIVATE) fields_ok &= (rc_req_vec == VEC_W'(job.ctx * CTX_VECS + 5));
        end
        default: fields_ok = 0;
      endcase
      if (!fields_ok) error($sformatf("job %0d: reverse conversion %0d fields", job.id, index));
      if (ctx_job[job.ctx] != job)
        error($sformatf("job %0d: rc request of a finished job", job.id));
      for (int t = 0; t < JOB_SLOTS; t++)
      if (slot[t].busy && slot[t].job == job)
        error($sformatf("job %0d: reverse conversion with products in flight", job.id));
      if (index == 2 && job.op == OP_RSA_PRIVATE && (!job.verify_seen || job.verify_failed))
        error($sformatf("job %0d: result written without a passed verify", job.id));
      rc_active = 1;
      rc_job = job;
      rc_vec = int'(rc_req_vec);
      rc_index = index;
      rc_left = $urandom_range(rc_latency_min, rc_latency_max);
      if (index < 3) job.rc_vec[index] = rc_vec;
      job.rc_trace.push_back(cycle - job.start_cycle);
      job.reversals++;
      if (index < 2) job.sink_writes++;
      else begin
        job.rc_seen = 1;
        job.rc_accept_cycle = cycle;
      end
    end
  endtask

  // Key store reads of dp and dq. The data comes exactly three cycles after
  // the accept, as from the key store.
  task automatic key_store();
    ks_rsp_valid = 1'b0;
    if (ks_due.size() != 0 && ks_due[0] == cycle) begin
      void'(ks_due.pop_front());
      ks_rsp_valid = 1'b1;
      ks_rsp_data  = ks_read(ks_due_address.pop_front(), 1, 0);
    end
    ks_req_ready = ($urandom_range(1, 100) <= ks_ready_percent);
    if (ks_req_valid && ks_req_ready) begin
      exp_job job;
      int bank;
      int pair;
      int want;
      bank = int'(ks_req_addr) / KS_BANK_WORDS;
      job  = (bank < BANKS) ? ctx_job[bank/2] : null;
      if (job == null || job.bank != bank || job.op != OP_RSA_PRIVATE) begin
        error($sformatf("key store read at %h without a private job on its bank", ks_req_addr));
      end else begin
        pair = job.ks_reads / 2;
        want = bank * KS_BANK_WORDS + ((job.ks_reads % 2 == 0) ? KS_DP : KS_DQ) +
            int'(job.words) / 2 - 1 - pair;
        if (int'(ks_req_addr) != want || pair >= int'(job.words) / 2)
          error($sformatf(
                "job %0d: key store read %0d at %h, expected %h",
                job.id,
                job.ks_reads,
                ks_req_addr,
                want
                ));
        job.ks_reads++;
        job.ks_trace.push_back(cycle - job.start_cycle);
      end
      ks_due.push_back(cycle + 3);
      ks_due_address.push_back(int'(ks_req_addr));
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
    ks_ready_percent = 50;
  endtask

  task automatic set_fixed_timing();
    fc_latency_min = 40;
    fc_latency_max = 40;
    rc_latency_min = 50;
    rc_latency_max = 50;
    prod_latency_min = 25;
    prod_latency_max = 25;
    ready_percent = 100;
    ks_ready_percent = 100;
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

  // Two private jobs on banks of one key that differ in dp and dq must
  // request the same products, conversions and key store reads at the same
  // cycles after their start, up to the verify result.
  task automatic private_timing_pair(int key_index, int bits, int second_form, string name);
    exp_job first;
    exp_job second;
    bit same;
    make_private_bank(0, key_index, bits, 0, 0);
    make_private_bank(1, key_index, bits, second_form, second_form);
    bank_rbits[1] = bank_rbits[0];
    bank_r2[1] = bank_r2[0];
    bank_prime_rbits[1] = bank_prime_rbits[0];
    check(bank_dp[1] != bank_dp[0] && bank_dq[1] != bank_dq[0], $sformatf(
          "%s: the exponents do not differ", name));
    first = new_private_job(0, 0);
    second = new_private_job(1, 0);
    second.x = first.x;
    latency_by_index = 1;
    queue_job(first);
    run_all(name);
    queue_job(second);
    run_all(name);
    latency_by_index = 0;
    same = (first.trace.size() == second.trace.size()) && (first.ks_trace == second.ks_trace) &&
        (first.fc_trace == second.fc_trace) && (first.verify_done_cycle == second.verify_done_cycle);
    for (int i = 0; i < 2; i++) begin
      if (first.rc_trace.size() <= i || second.rc_trace.size() <= i ||
          first.rc_trace[i] != second.rc_trace[i])
        same = 0;
    end
    if (same) begin
      for (int i = 0; i < first.trace.size(); i++) begin
        if (first.trace[i] != second.trace[i]) same = 0;
      end
    end
    if (second_form != 2 && first.done_cycle - first.start_cycle !=
        second.done_cycle - second.start_cycle)
      same = 0;
    check(same, $sformatf("%s: timing depends on dp and dq", name));
    check(first.status == ST_OK && second.status == ((second_form == 2) ? ST_VERIFY_FAIL : ST_OK),
          $sformatf("%s: statuses %0d %0d", name, first.status, second.status));
    $display("%s: S = %0d, %0d products, %0d cycles, %0d key store reads", name, bits,
             first.products, first.done_cycle - first.start_cycle, first.ks_reads);
  endtask

  // One private job of each kind of ending on a bank
  task automatic private_directed(int bank, string name);
    exp_job job;
    int garner;
    int ladder;

    // sequence and result, with the key's own test message
    job = new_private_job(bank, 1);
    queue_job(job);
    run_all(name);
    check(job.status == ST_OK, $sformatf("%s: test message status %0d", name, job.status));

    // input range and bus errors on each operand read and on the result
    job   = new_private_job(bank, 0);
    job.x = bank_n[bank] + 1;
    queue_job(job);
    for (int k = 0; k < 3; k++) begin
      job = new_private_job(bank, 0);
      job.fc_error_at = k;
      queue_job(job);
    end
    job = new_private_job(bank, 0);
    job.rc_error = 1;
    queue_job(job);

    // a failed verify reported by the sequencer writes nothing
    job = new_private_job(bank, 0);
    job.force_fail = 1;
    queue_job(job);
    run_all(name);

    // aborts before, during and after the scratch stage
    ladder = 4 + 4 * bank_bits[bank] / 2;
    garner = ladder;
    for (int k = 0; k < 11; k++) begin
      job = new_private_job(bank, 0);
      case (k)
        0: begin
          job.abort_plan  = ABORT_DELAY;
          job.abort_value = 1;
        end
        1: begin
          job.abort_plan  = ABORT_AT_FC;
          job.abort_value = 60;
        end
        2: begin
          job.abort_plan  = ABORT_AT_PRODUCT;
          job.abort_value = 3;
        end
        3: begin
          job.abort_plan  = ABORT_AT_PRODUCT;
          job.abort_value = ladder / 2;
        end
        4: begin
          job.abort_plan  = ABORT_AT_PRODUCT;
          job.abort_value = garner + 1;
        end
        5: begin
          job.abort_plan  = ABORT_AT_SINK;
          job.abort_value = 0;
        end
        6: begin
          job.abort_plan  = ABORT_AT_SINK;
          job.abort_value = 1;
        end
        7: begin
          job.abort_plan  = ABORT_AT_CLEAR;
          job.abort_value = 0;
        end
        8: begin
          job.abort_plan  = ABORT_AT_CLEAR;
          job.abort_value = 1;
        end
        9: begin
          job.abort_plan  = ABORT_AT_PRODUCT;
          job.abort_value = garner + 8;
        end
        default: begin
          job.abort_plan  = ABORT_AT_RC;
          job.abort_value = 0;
        end
      endcase
      queue_job(job);
      run_all(name);
      check(job.status == ST_ABORTED, $sformatf("%s: abort plan %0d status %0d", name, k, job.status
            ));
      check((k >= 5) == (job.sink_writes == 2), $sformatf(
            "%s: abort plan %0d ran %0d scratch conversions", name, k, job.sink_writes));
    end
  endtask

  // directed, timing, abort and random jobs, and the private keys
  task automatic regular_tests();
    exp_job job;
    exp_job other;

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

    // range and bus errors, and RSA_PRIVATE on a public key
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

    // private keys of the test vectors: 1,024 and 2,048 bits
    load_key("dv/tests/cases/rsa_1024.txt");
    load_key("dv/tests/cases/rsa_2048.txt");
    if (keys.size() == 2) begin
      // product sequence, conversions and key store reads at S = 1,024 and
      // 2,048, and S = 4,096 in the large build
      set_fixed_timing();
      private_timing_pair(0, 1024, 2, "private 1024, wrong dp and dq");
      private_timing_pair(1, 2048, 2, "private 2048, wrong dp and dq");
      private_timing_pair(0, 2048, 1, "private 1024 key at 2048, equivalent dp and dq");
      if (MAX_BITS >= 4096)
        private_timing_pair(1, 4096, 1, "private 2048 key at 4096, equivalent dp and dq");

      // every ending of a private job, with random stand-in timing
      set_random_timing();
      make_private_bank(2, 0, 1024, 0, 0);
      private_directed(2, "private directed");

      // a wrong dp fails the verify and writes nothing
      make_private_bank(3, 0, 1536, 2, 0);
      job = new_private_job(3, 1);
      queue_job(job);
      run_all("wrong dp");
      check(job.status == ST_VERIFY_FAIL, $sformatf("wrong dp: status %0d", job.status));

      // RSA_PRIVATE on a public key: NO_KEY without any read
      make_bank(4, PUBLIC_W);
      job = new_job(2, 17, 64'h1_0001);
      job.bank = 4;
      job.op = OP_RSA_PRIVATE;
      queue_job(job);
      run_all("no key");

      // private jobs next to public traffic on every context
      for (int c = 0; c < CONTEXTS; c++) begin
        if (c % 2 == 1) begin
          int key_index;
          key_index = (c / 2) % 2;
          make_private_bank(2 * c, key_index,
                            keys[key_index].bits + ((keys[key_index].bits < MAX_BITS) ? 512 : 0), 0,
                            0);
        end
      end
      for (int round = 0; round < 2; round++) begin
        for (int c = 0; c < CONTEXTS; c++) begin
          if (c % 2 == 1 && c < 8) begin
            job = new_private_job(2 * c, round == 0);
            if ($urandom_range(0, 3) == 0) begin
              job.abort_plan  = ABORT_DELAY;
              job.abort_value = $urandom_range(100, 60000);
            end
            queue_job(job);
          end else begin
            for (int i = 0; i < 3; i++) queue_job(random_job(c));
          end
        end
        run_all("private and public traffic");
      end
    end
  endtask

  // A job ended by a fault completes BUS_ERROR without converting a result,
  // unless the fault hit that conversion, and a private one still has its
  // wipe.
  task automatic check_fault(exp_job job, string name);
    check(job.finished && job.status == ST_BUS_ERROR, $sformatf(
          "%s: job %0d status %0d", name, job.id, job.status));
    check(job.fault_seen || job.forced != FORCE_NONE, $sformatf(
          "%s: job %0d saw no fault", name, job.id));
    if (job.forced != FORCE_REV)
      check(!job.rc_seen && !job.result_written, $sformatf(
            "%s: job %0d converted a result", name, job.id));
    if (job.op == OP_RSA_PRIVATE)
      check(job.wipes == 1 && job.wiped && scratch_clear(job.ctx), $sformatf(
            "%s: job %0d not wiped", name, job.id));
  endtask

  // One cycle of an unused encoding in the job of context 0 or 2
  task automatic force_unused(exp_job job, force_t what, int value);
    forced_value = 4'(value);
    @(negedge clk);
    if (what == FORCE_STEP && job.ctx == 0)
      force dut.gen_context[0].u_job.u_products.prd_step = forced_value;
    else if (what == FORCE_STEP) force dut.gen_context[2].u_job.u_products.prd_step = forced_value;
    else if (what == FORCE_CONV && job.ctx == 0)
      force dut.gen_context[0].u_job.exp_conv = forced_value[2:0];
    else if (what == FORCE_CONV) force dut.gen_context[2].u_job.exp_conv = forced_value[2:0];
    else if (job.ctx == 0) force dut.gen_context[0].u_job.exp_rev = forced_value[1:0];
    else force dut.gen_context[2].u_job.exp_rev = forced_value[1:0];
    job.forced = what;
    job.fault_cycle = cycle + 1;
    @(negedge clk);
    if (what == FORCE_STEP && job.ctx == 0) release dut.gen_context[0].u_job.u_products.prd_step;
    else if (what == FORCE_STEP) release dut.gen_context[2].u_job.u_products.prd_step;
    else if (what == FORCE_CONV && job.ctx == 0) release dut.gen_context[0].u_job.exp_conv;
    else if (what == FORCE_CONV) release dut.gen_context[2].u_job.exp_conv;
    else if (job.ctx == 0) release dut.gen_context[0].u_job.exp_rev;
    else release dut.gen_context[2].u_job.exp_rev;
  endtask

  // Products that end failed outside a VERIFY, and every unused encoding of
  // the product step and the conversion indexes forced for one cycle in the
  // middle of work. Each job must end BUS_ERROR without hanging, and the job
  // beside it and the jobs after it must end normally.
  task automatic fault_tests();
    exp_job job;
    exp_job other;
    int garner;
    int verify;
    int position[7];

    // public ladder: the map, two ladder products and the exit
    set_random_timing();
    for (int k = 0; k < 4; k++) begin
      job = new_job(0, 17, 64'h1_0001);
      job.fail_at = (k == 3) ? product_count(17) - 1 : 4 * k;
      queue_job(job);
      other = new_job(1, 17, 64'h1_0001);
      queue_job(other);
      run_all("public product fault");
      check_fault(job, "public product fault");
      check(other.status == ST_OK, $sformatf(
            "public product fault: neighbour status %0d", other.status));
    end

    // every unused step in the middle of a public ladder
    for (int value = 9; value < 16; value++) begin
      job = new_job(0, 64, {$urandom, $urandom});
      queue_job(job);
      other = new_job(1, 17, 64'h1_0001);
      queue_job(other);
      while (job.products < 40) @(posedge clk);
      force_unused(job, FORCE_STEP, value);
      run_all("public unused step");
      check_fault(job, $sformatf("public unused step %0d", value));
      check(other.status == ST_OK, $sformatf(
            "public unused step: neighbour status %0d", other.status));
    end

    // every unused conversion index while the input converts, and the
    // unused reverse index while the result converts
    fc_latency_min = 200;
    fc_latency_max = 200;
    for (int value = 5; value < 8; value++) begin
      job = new_job(0, 17, 64'h1_0001);
      queue_job(job);
      while (!job.fc_seen) @(posedge clk);
      repeat (20) @(posedge clk);
      force_unused(job, FORCE_CONV, value);
      run_all("public unused conversion");
      check_fault(job, $sformatf("public unused conversion %0d", value));
      check(job.products == 0, "public unused conversion: products ran");
    end
    set_random_timing();
    rc_latency_min = 200;
    rc_latency_max = 200;
    job = new_job(0, 17, 64'h1_0001);
    queue_job(job);
    while (!job.rc_seen) @(posedge clk);
    repeat (20) @(posedge clk);
    force_unused(job, FORCE_REV, 3);
    run_all("public unused reverse conversion");
    check_fault(job, "public unused reverse conversion");
    set_random_timing();

    // private job: both ladders' entry, the ladders, Garner's step, the
    // recombination, the verify ladder's map and its exit
    load_key("dv/tests/cases/rsa_1024.txt");
    if (keys.size() != 1) return;
    make_private_bank(4, 0, 1024, 0, 0);
    garner = 4 + 4 * 512;
    verify = garner + 4;
    position = '{1, 4 + 4 * 200 + 3, garner, garner + 1, garner + 3, verify, 0};
    position[6] = verify + product_count(keys[0].ebits) - 1;
    foreach (position[k]) begin
      job = new_private_job(4, 0);
      job.fail_at = position[k];
      queue_job(job);
      other = new_job(1, 17, 64'h1_0001);
      queue_job(other);
      run_all("private product fault");
      check_fault(job, $sformatf("private product fault at %0d", position[k]));
      check((position[k] >= garner + 2) == (job.sink_writes == 2), $sformatf(
            "private product fault at %0d: %0d scratch conversions", position[k], job.sink_writes));
      check(other.status == ST_OK, $sformatf(
            "private product fault: neighbour status %0d", other.status));
    end

    // private job: an unused step and an unused conversion index in the
    // CRT ladders, an unused index while c_lo converts and while a_q is
    // written to the scratch area
    for (int k = 0; k < 4; k++) begin
      job = new_private_job(4, 0);
      queue_job(job);
      if (k < 2) begin
        while (job.products < 300) @(posedge clk);
        force_unused(job, (k == 0) ? FORCE_STEP : FORCE_CONV, (k == 0) ? 12 : 5);
      end else if (k == 2) begin
        fc_latency_min = 200;
        fc_latency_max = 200;
        while (job.conversions < 2) @(posedge clk);
        repeat (20) @(posedge clk);
        force_unused(job, FORCE_CONV, 6);
      end else begin
        rc_latency_min = 200;
        rc_latency_max = 200;
        while (job.sink_writes < 1) @(posedge clk);
        repeat (20) @(posedge clk);
        force_unused(job, FORCE_REV, 3);
      end
      run_all("private unused encoding");
      set_random_timing();
      check_fault(job, $sformatf("private unused encoding %0d", k));
    end

    // private job: a converter fault in each scratch conversion
    for (int k = 0; k < 2; k++) begin
      job = new_private_job(4, 0);
      job.rc_scratch_error_at = k;
      queue_job(job);
      run_all("private scratch conversion fault");
      check(job.finished && job.status == ST_BUS_ERROR && !job.result_written, $sformatf(
            "scratch conversion fault %0d: status %0d", k, job.status));
      check(job.sink_writes == k + 1, $sformatf(
            "scratch conversion fault %0d: %0d scratch conversions", k, job.sink_writes));
      check(job.wipes == 1 && job.wiped && scratch_clear(job.ctx), $sformatf(
            "scratch conversion fault %0d: job not wiped", k));
    end

    // normal jobs on the faulted contexts
    job = new_job(0, 17, 64'h1_0001);
    queue_job(job);
    other = new_private_job(4, 1);
    queue_job(other);
    run_all("after the faults");
    check(job.status == ST_OK && other.status == ST_OK, $sformatf(
          "after the faults: statuses %0d %0d", job.status, other.status));
  endtask

  initial begin
    int seed;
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
    job_private = '0;
    job_src = '0;
    job_dst = '0;
    job_words = '0;
    job_class = '0;
    job_ebits = '0;
    job_e = '0;
    job_abort = '0;
    prod_ready = '0;
    prod_done = '0;
    prod_fail = '0;
    fc_req_ready = 1'b0;
    fc_done = 1'b0;
    fc_below = 1'b0;
    fc_bus_error = 1'b0;
    rc_req_ready = 1'b0;
    rc_done = 1'b0;
    rc_bus_error = 1'b0;
    ks_req_ready = 1'b0;
    ks_rsp_valid = 1'b0;
    ks_rsp_data = '0;
    wipe_req_ready = 1'b0;
    wipe_done = 1'b0;
    wipe_active = 0;
    prev_hold = '0;
    latency_by_index = 0;
    grant_age = 0;
    abort_driven = '0;
    lane_pointer = 0;
    for (int c = 0; c < CONTEXTS; c++) abort_age[c] = 0;
    for (int b = 0; b < BANKS; b++) make_bank(b, $urandom_range(8, PUBLIC_W));
    make_bank(1, PUBLIC_W);
    set_random_timing();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    if ($test$plusargs("FAULT_INJECT")) fault_tests();
    else regular_tests();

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
      $display("  NO_KEY %0d, VERIFY_FAIL %0d, BUS_ERROR %0d, cycles %0d", status_count[ST_NO_KEY],
               status_count[ST_VERIFY_FAIL], status_count[ST_BUS_ERROR], cycle);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sjp_expctl failed");
    $finish;
  end

endmodule
