// Unit testbench of the sequencer driving the lane array.
`timescale 1ns / 1ps

`include "dv/unit/common/tb_sjp_seq_lanes.sv"

module tb_sjp_seq;
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;
  parameter SEED = 1;
  parameter RANDOM_PER_CLASS = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  `include "sjp_tables.vh"
  `include "sjp_seq_slot.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WIDE = 4352;
  typedef bit [WIDE-1:0] wide_t;
  localparam longint TWO32 = 64'h1_0000_0000;
  localparam int WriteLatency = 11;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // sequencer ports
  logic [JOB_SLOTS-1:0] job_prg_valid = '0;
  logic [JOB_SLOTS*PRG_W-1:0] job_prg_desc = '0;
  wire [JOB_SLOTS-1:0] job_prg_ready;
  wire [JOB_SLOTS-1:0] job_prg_done;
  wire [JOB_SLOTS-1:0] job_prg_fail;
  logic svc_prg_valid = 1'b0;
  logic [PRG_W-1:0] svc_prg_desc = '0;
  wire svc_prg_ready;
  wire svc_prg_done;
  logic svc_op_valid = 1'b0;
  logic [LOP_W-1:0] svc_op = '0;
  wire svc_op_ready;
  wire svc_fence;
  wire op_valid;
  wire [LOP_W-1:0] op;
  wire fence_valid;
  wire [1:0] fence_slot;
  wire fence_long_valid;
  wire [1:0] fence_long_slot;
  wire tree_valid;
  wire [1:0] tree_slot;
  wire tree_tag;
  wire [31:0] tree_value;
  wire [SLOTS-1:0] check_fail;
  logic fc_rs_valid = 1'b0;
  logic [RS_W-1:0] fc_rs_addr = '0;
  logic [31:0] fc_rs_data = '0;
  wire fc_rs_ready;
  logic ks_rs_valid = 1'b0;
  logic [RS_W-1:0] ks_rs_addr = '0;
  logic [31:0] ks_rs_data = '0;
  logic ks_rs_copy = 1'b0;
  logic [RS_W-1:0] ks_rs_src = '0;
  wire ks_rs_ready;
  wire [LANES-1:0] fc_wr_ready;
  wire rc_rd_ready;
  wire rc_rd_data_valid;
  wire [LANES*32-1:0] rc_rd_data;

  tb_sjp_seq_lanes #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) pair (
      .clk(clk),
      .rst_n(rst_n),
      .job_prg_valid(job_prg_valid),
      .job_prg_desc(job_prg_desc),
      .job_prg_ready(job_prg_ready),
      .job_prg_done(job_prg_done),
      .job_prg_fail(job_prg_fail),
      .svc_prg_valid(svc_prg_valid),
      .svc_prg_desc(svc_prg_desc),
      .svc_prg_ready(svc_prg_ready),
      .svc_prg_done(svc_prg_done),
      .svc_op_valid(svc_op_valid),
      .svc_op(svc_op),
      .svc_op_ready(svc_op_ready),
      .svc_fence(svc_fence),
      .fc_rs_valid(fc_rs_valid),
      .fc_rs_addr(fc_rs_addr),
      .fc_rs_data(fc_rs_data),
      .fc_rs_ready(fc_rs_ready),
      .ks_rs_valid(ks_rs_valid),
      .ks_rs_addr(ks_rs_addr),
      .ks_rs_data(ks_rs_data),
      .ks_rs_copy(ks_rs_copy),
      .ks_rs_src(ks_rs_src),
      .ks_rs_ready(ks_rs_ready),
      .fc_wr_valid({LANES{1'b0}}),
      .fc_wr_addr({LANES * WADDR_W{1'b0}}),
      .fc_wr_data({LANES * 32{1'b0}}),
      .fc_wr_ready(fc_wr_ready),
      .rc_rd_valid(1'b0),
      .rc_rd_addr({WADDR_W{1'b0}}),
      .rc_rd_ready(rc_rd_ready),
      .rc_rd_data_valid(rc_rd_data_valid),
      .rc_rd_data(rc_rd_data),
      .op_valid(op_valid),
      .op(op),
      .fence_valid(fence_valid),
      .fence_slot(fence_slot),
      .fence_long_valid(fence_long_valid),
      .fence_long_slot(fence_long_slot),
      .tree_valid(tree_valid),
      .tree_slot(tree_slot),
      .tree_tag(tree_tag),
      .tree_value(tree_value),
      .check_fail(check_fail)
  );

  // results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // channel arithmetic
  function automatic longint left_modulus(int i);
    return TWO32 - longint'(sjp_modulus_c(9'(2 * i)));
  endfunction

  function automatic longint right_modulus(int j);
    return TWO32 - longint'(sjp_modulus_c(9'(2 * j + 1)));
  endfunction

  function automatic longint mod_inverse(longint value, longint modulus);
    longint t = 0, new_t = 1, r = modulus, new_r = value % modulus, q, tmp;
    while (new_r != 0) begin
      q = r / new_r;
      tmp = t - q * new_t;
      t = new_t;
      new_t = tmp;
      tmp = r - q * new_r;
      r = new_r;
      new_r = tmp;
    end
    if (r != 1) return -1;
    if (t < 0) t += modulus;
    return t;
  endfunction

  function automatic longint mulmod(longint a, longint b, longint m);
    bit [127:0] p = 128'(a) * 128'(b);
    return longint'(p % 128'(m));
  endfunction

  // The simulator multiplies and divides at most 4,096 bits, so the wide
  // arithmetic below works word by word or bit by bit.
  function automatic longint wide_mod(wide_t value, longint m);
    bit [63:0] r = 0;
    for (int w = WIDE / 32 - 1; w >= 0; w--) r = ((r << 32) | 64'(value[w*32+:32])) % 64'(m);
    return longint'(r);
  endfunction

  function automatic wide_t wide_div_small(wide_t value, longint m);
    bit [63:0] r = 0;
    wide_t q = '0;
    for (int w = WIDE / 32 - 1; w >= 0; w--) begin
      r = (r << 32) | 64'(value[w*32+:32]);
      q[w*32+:32] = 32'(r / 64'(m));
      r = r % 64'(m);
    end
    return q;
  endfunction

  function automatic wide_t wide_mul_small(wide_t value, longint m);
    bit [63:0] carry = 0;
    wide_t p = '0;
    for (int w = 0; w < WIDE / 32; w++) begin
      bit [95:0] t = 96'(value[w*32+:32]) * 96'(m) + 96'(carry);
      p[w*32+:32] = t[31:0];
      carry = t[95:32];
    end
    return p;
  endfunction

  function automatic wide_t mod_n(wide_t value, wide_t n);
    wide_t r = '0;
    for (int b = WIDE - 1; b >= 0; b--) begin
      r = (r << 1) | wide_t'(value[b]);
      if (r >= n) r = r - n;
    end
    return r;
  endfunction

  function automatic wide_t mulmod_n(wide_t a, wide_t b, wide_t n);
    wide_t x = mod_n(a, n);
    wide_t r = '0;
    for (int i = WIDE - 1; i >= 0; i--) begin
      r = r << 1;
      if (r >= n) r = r - n;
      if (b[i]) begin
        r = r + x;
        if (r >= n) r = r - n;
      end
    end
    return r;
  endfunction

  function automatic bit [31:0] class_word(int a, int kind, int channel);
    if (SMALL_BUILD) return sjp_class_word_small(4'(a), 3'(kind), 8'(channel));
    return sjp_class_word_large(4'(a), 3'(kind), 8'(channel));
  endfunction

  function automatic wide_t random_wide(int bits);
    wide_t v = '0;
    for (int w = 0; w * 32 < bits; w++) v[w*32+:32] = $urandom;
    if (bits < WIDE) v &= (wide_t'(1) << bits) - 1;
    return v;
  endfunction

  // per-class CRT constants
  wide_t class_m[1:CLASSES];
  wide_t class_quotient[1:CLASSES][0:K_MAX-1];
  longint class_quotient_inverse[1:CLASSES][0:K_MAX-1];

  task automatic build_class_constants();
    for (int a = 1; a <= CLASSES; a++) begin
      int k = LANES * a + 1;
      wide_t m = 1;
      for (int i = 0; i < k; i++) m = wide_mul_small(m, left_modulus(i));
      class_m[a] = m;
      for (int i = 0; i < k; i++) begin
        class_quotient[a][i] = wide_div_small(m, left_modulus(i));
        class_quotient_inverse[a][i] =
            mod_inverse(wide_mod(class_quotient[a][i], left_modulus(i)), left_modulus(i));
      end
    end
  endtask

  // backdoor access to the lane RAMs
  bit [31:0] cram_image[LANES][CRAM_DEPTH];
  bit cram_load = 1'b0;
  bit cram_loaded = 1'b0;

  typedef struct {
    int lane;
    bit to_cram;
    int address;
    bit [31:0] data;
  } backdoor_t;
  backdoor_t backdoor_queue[$];
  bit backdoor_go = 1'b0;

  localparam READ_WINDOW = 2 * ROWS;
  int read_vector[SLOTS + 1];
  bit read_go[SLOTS + 1];
  bit [31:0] read_window[SLOTS + 1][LANES][READ_WINDOW];

  genvar lane_g;
  generate
    for (lane_g = 0; lane_g < LANES; lane_g = lane_g + 1) begin : g_backdoor
      always @(negedge clk) begin
        if (cram_load) begin
          for (int a = 0; a < CRAM_DEPTH; a++)
          pair.u_lanes.g_lane[lane_g].u_lane.u_cram.g_model.ram_array[a] = cram_image[lane_g][a];
        end
        if (backdoor_go) begin
          foreach (backdoor_queue[e]) begin
            if (backdoor_queue[e].lane == lane_g) begin
              if (backdoor_queue[e].to_cram)
                pair.u_lanes.g_lane[lane_g].u_lane.u_cram.g_model.ram_array[backdoor_queue[e].address] =
                    backdoor_queue[e].data;
              else begin
                pair.u_lanes.g_lane[lane_g].u_lane.u_wram.u_copy0.g_model.ram_array[backdoor_queue[e].address] =
                    backdoor_queue[e].data;
                pair.u_lanes.g_lane[lane_g].u_lane.u_wram.u_copy1.g_model.ram_array[backdoor_queue[e].address] =
                    backdoor_queue[e].data;
              end
            end
          end
        end
        for (int s = 0; s <= SLOTS; s++) begin
          if (read_go[s]) begin
            for (int w = 0; w < READ_WINDOW; w++)
            read_window[s][lane_g][w] =
                  pair.u_lanes.g_lane[lane_g].u_lane.u_wram.u_copy0.g_model.ram_array[read_vector[s]*VEC_WORDS+w];
          end
        end
      end
    end
  endgenerate

  task automatic flush_backdoor();
    backdoor_go = 1'b1;
    @(negedge clk);
    #1;
    backdoor_go = 1'b0;
    backdoor_queue.delete();
  endtask

  function automatic void poke(int lane, bit to_cram, int address, bit [31:0] data);
    backdoor_t e;
    e.lane = lane;
    e.to_cram = to_cram;
    e.address = address;
    e.data = data;
    backdoor_queue.push_back(e);
  endfunction

  // channel table, class vectors
  task automatic build_cram_image();
    for (int l = 0; l < LANES; l++) begin
      for (int t = 0; t < CLASSES; t++) begin
        for (int i = 0; i < K_MAX; i++) begin
          cram_image[l][CRAM_MAT1+t*K_MAX+i] =
              32'(mod_inverse(left_modulus(i), right_modulus(l + LANES * t)));
          cram_image[l][CRAM_MAT2+t*K_MAX+i] =
              32'(mod_inverse(right_modulus(i), left_modulus(l + LANES * t)));
        end
      end
      for (int r = 0; r < ROWS; r++) begin
        if (l + LANES * r < K_MAX) begin
          for (int u = 0; u <= CLASSES; u++) begin
            longint target0 = (u < CLASSES) ? right_modulus(LANES * (u + 1)) : TWO32;
            longint target1 = (u < CLASSES) ? left_modulus(LANES * (u + 1)) : TWO32;
            cram_image[l][CRAM_SPLIT+u*ROWS+r] =
                32'(mod_inverse(left_modulus(l + LANES * r), target0));
            cram_image[l][CRAM_SPLIT+(CLASSES+1+u)*ROWS+r] =
                32'(mod_inverse(right_modulus(l + LANES * r), target1));
          end
        end
      end
      for (int a = 1; a <= CLASSES; a++) begin
        for (int kind = 0; kind < 5; kind++) begin
          for (int r = 0; r <= a; r++) begin
            if (l + LANES * r <= LANES * a)
              cram_image[l][CRAM_CLASS+((a-1)*5+kind)*ROWS+r] = class_word(a, kind, l + LANES * r);
          end
        end
      end
    end
  endtask

  // vectors and keys known to the testbench
  wide_t bank_n[BANKS];
  wide_t group_modulus[BANKS][3];
  int group_class[BANKS][3];
  wide_t bank_value[int];

  function automatic int bank_key(int bank, int group, int kind);
    return (bank * 3 + group) * 16 + kind;
  endfunction

  function automatic int group_base(int group);
    if (group == MOD_P) return GROUP_P_BASE;
    if (group == MOD_Q) return GROUP_Q_BASE;
    return GROUP_N_BASE;
  endfunction

  function automatic int group_height(int group);
    return (group == MOD_N) ? ROWS : HALF_ROWS;
  endfunction

  function automatic int bank_scalar(int bank, int group, int kind);
    return RS_BANK_BASE + bank * BANK_SCALARS + BS_GROUP * group + kind / 2;
  endfunction

  function automatic void rs_write(int address, bit [31:0] data);
    pair.u_seq.u_redundant.u_store.g_model.ram_array[address] = data;
  endfunction

  function automatic bit [31:0] rs_read(int address);
    return pair.u_seq.u_redundant.u_store.g_model.ram_array[address];
  endfunction

  // pseudo-residue: add the modulus when the sum still fits
  function automatic bit [31:0] pseudo(longint residue, longint modulus);
    if (residue + modulus < TWO32 && $urandom_range(1, 0) == 1) return 32'(residue + modulus);
    return 32'(residue);
  endfunction

  // Writes every channel of a vector of class a, and unused tail rows get
  // noise. With odd_tail the left tail channel holds tail_value instead.
  task automatic load_vector(int vec, wide_t value, int a, bit odd_tail = 1'b0,
                             wide_t tail_value = '0);
    for (int base = 0; base < 2; base++) begin
      for (int r = 0; r <= a; r++) begin
        for (int l = 0; l < LANES; l++) begin
          int channel = l + LANES * r;
          bit [31:0] word = $urandom;
          if (channel <= LANES * a) begin
            longint m = base ? right_modulus(channel) : left_modulus(channel);
            bit tail = odd_tail && base == 0 && channel == LANES * a;
            word = pseudo(wide_mod(tail ? tail_value : value, m), m);
          end
          poke(l, 1'b0, vec * VEC_WORDS + base * ROWS + r, word);
        end
      end
    end
    flush_backdoor();
    rs_write(vec, value[31:0]);
    set_vector(vec, value, a);
    if (odd_tail) set_tail(vec, tail_value);
  endtask

  // bank constants C and B of modulus n in one group of a bank
  task automatic load_group(int bank, int group, wide_t n, int a);
    int base_address = CRAM_BANK + bank * BANK_WORDS + group_base(group);
    int height = group_height(group);
    for (int r = 0; r <= a; r++) begin
      for (int l = 0; l < LANES; l++) begin
        int channel = l + LANES * r;
        if (channel <= LANES * a) begin
          longint m = left_modulus(channel);
          longint mp = right_modulus(channel);
          longint ninv = mod_inverse(wide_mod(n, m), m);
          longint c = mulmod(ninv, longint'(class_word(a, CK_NEG_D, channel)), m);
          longint b = mulmod(wide_mod(n, mp), longint'(class_word(a, CK_DP, channel)), mp);
          poke(l, 1'b1, base_address + BK_C * height + r, 32'(c));
          poke(l, 1'b1, base_address + BK_B * height + r, 32'(b));
        end
      end
    end
    flush_backdoor();
    rs_write(bank_scalar(bank, group, 0), n[31:0]);
    group_modulus[bank][group] = n;
    group_class[bank][group]   = a;
    if (group == MOD_N) bank_n[bank] = n;
  endtask

  // a bank vector in both bases, left at its kind and right one height above
  task automatic load_bank_vector(int bank, int group, int kind, wide_t value, int a);
    int base_address = CRAM_BANK + bank * BANK_WORDS + group_base(group);
    int height = group_height(group);
    for (int r = 0; r <= a; r++) begin
      for (int l = 0; l < LANES; l++) begin
        int channel = l + LANES * r;
        if (channel <= LANES * a) begin
          longint m = left_modulus(channel);
          longint mp = right_modulus(channel);
          poke(l, 1'b1, base_address + kind * height + r, pseudo(wide_mod(value, m), m));
          poke(l, 1'b1, base_address + (kind + 1) * height + r, pseudo(wide_mod(value, mp), mp));
        end
      end
    end
    flush_backdoor();
    rs_write(bank_scalar(bank, group, kind), value[31:0]);
    bank_value[bank_key(bank, group, kind)] = value;
  endtask

  // N^-1 and -N^-1 of group N, left only
  task automatic load_inverses(int bank, int a);
    int base_address = CRAM_BANK + bank * BANK_WORDS + GROUP_N_BASE;
    for (int r = 0; r <= a; r++) begin
      for (int l = 0; l < LANES; l++) begin
        int channel = l + LANES * r;
        if (channel <= LANES * a) begin
          longint m = left_modulus(channel);
          longint ninv = mod_inverse(wide_mod(bank_n[bank], m), m);
          poke(l, 1'b1, base_address + BK_NINV * ROWS + r, pseudo(ninv, m));
          poke(l, 1'b1, base_address + BK_NNINV * ROWS + r, pseudo((m - ninv) % m, m));
        end
      end
    end
    flush_backdoor();
  endtask

  task automatic load_bank(int bank, wide_t n, int a, wide_t r2);
    load_group(bank, MOD_N, n, a);
    load_bank_vector(bank, MOD_N, BK_R2, r2, a);
  endtask

  // random modulus of class a; top gives 2^S - 1 at the top size
  function automatic wide_t random_modulus(int a, bit top);
    int top_bits = 32 * LANES * a;
    int low_bits = (a == 1) ? 64 : 32 * LANES * (a - 1) + 1;
    int bits = top ? top_bits : $urandom_range(top_bits, low_bits);
    wide_t n;
    bit ok;
    do begin
      n = top ? (wide_t'(1) << bits) - 1 : random_wide(bits);
      n[bits-1] = 1'b1;
      n[0] = 1'b1;
      ok = 1'b1;
      for (int i = 0; i <= LANES * a; i++) begin
        if (mod_inverse(wide_mod(n, left_modulus(i)), left_modulus(i)) < 0) ok = 1'b0;
        if (wide_mod(n, right_modulus(i)) == 0) ok = 1'b0;
      end
    end while (!ok && !top);
    if (!ok) $display("note: 2^%0d - 1 shares a factor with a channel", bits);
    return n;
  endfunction

  function automatic wide_t random_below(wide_t bound);
    int bits = 0;
    wide_t v;
    for (int b = 0; b < WIDE; b++) if (bound[b]) bits = b + 1;
    do v = random_wide(bits); while (v >= bound);
    return v;
  endfunction

  // programs
  typedef struct {
    int slot;
    int kind;
    int a;
    int bank;
    int group;
    int x_src;
    int y_src;
    int y_kind;
    int y2_src;
    int y2_kind;
    int x;
    int y;
    int z;
    int x2;
    int y2;
    int id;
    int x_version;
    int y_version;
    int x2_version;
    int y2_version;
    int z_version;
  } program_t;

  // The hazard rules make programs take effect in the order the slots accept
  // them. Every vector therefore names the version that the last accepted
  // writer gives it, and a version gets its value when that writer is checked.
  localparam int NoVersion = -1;
  int vector_version[NVEC];
  wide_t version_value[int];
  int version_class[int];
  int next_version = 0;

  function automatic void set_vector(int vec, wide_t value, int a);
    version_class[next_version] = a;
    vector_version[vec] = next_version;
    version_value[next_version] = value;
    next_version++;
  endfunction

  // left tail channel of a version that was loaded with a different value
  wide_t version_tail[int];

  function automatic void set_tail(int vec, wide_t value);
    version_tail[vector_version[vec]] = value;
  endfunction

  function automatic wide_t vector_now(int vec);
    if (vector_version[vec] == NoVersion || !version_value.exists(vector_version[vec])) return '0;
    return version_value[vector_version[vec]];
  endfunction

  program_t offered[SLOTS];
  bit offer_taken[SLOTS];
  program_t running[SLOTS];
  int issue_count[SLOTS];
  longint start_cycle[SLOTS];
  longint done_cycle[SLOTS];
  longint first_issue_cycle[SLOTS];
  longint last_issue_cycle[SLOTS];
  longint last_latency[SLOTS];
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit [PRG_W-1:0] descriptor(program_t p);
    bit [PRG_W-1:0] d = '0;
    d[PRG_KIND+:2] = 2'(p.kind);
    d[PRG_CLASS+:CLASS_W] = CLASS_W'(p.a);
    d[PRG_BANK+:BANK_W] = BANK_W'(p.bank);
    d[PRG_MOD+:2] = 2'(p.group);
    d[PRG_X_SRC+:2] = 2'(p.x_src);
    d[PRG_Y_SRC+:2] = 2'(p.y_src);
    d[PRG_Y_KIND+:KIND_W] = KIND_W'(p.y_kind);
    d[PRG_Y2_SRC+:2] = 2'(p.y2_src);
    d[PRG_Y2_KIND+:KIND_W] = KIND_W'(p.y2_kind);
    d[PRG_X+:VEC_W] = VEC_W'(p.x);
    d[PRG_Y+:VEC_W] = VEC_W'(p.y);
    d[PRG_Z+:VEC_W] = VEC_W'(p.z);
    d[PRG_X2+:VEC_W] = VEC_W'(p.x2);
    d[PRG_Y2+:VEC_W] = VEC_W'(p.y2);
    return d;
  endfunction

  // Accepts in slot order, because of two accepts in one cycle the lower slot
  // is the older.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        automatic bit valid = (s == SERVICE_SLOT) ? svc_prg_valid : job_prg_valid[s];
        automatic bit ready = (s == SERVICE_SLOT) ? svc_prg_ready : job_prg_ready[s];
        if (valid && ready) begin
          automatic program_t p = offered[s];
          automatic bit double = (p.kind == PRG_PRODUCT2);
          p.id = next_version++;
          p.x_version = (p.x_src == SRC_WRAM) ? vector_version[p.x] : NoVersion;
          p.y_version = (p.y_src == SRC_WRAM) ? vector_version[p.y] : NoVersion;
          p.x2_version = double ? vector_version[p.x2] : NoVersion;
          p.y2_version = (double && p.y2_src == SRC_WRAM) ? vector_version[p.y2] : NoVersion;
          p.z_version = vector_version[p.z];
          if (p.kind != PRG_VERIFY) begin
            vector_version[p.z] = p.id;
            version_class[p.id] = p.a;
          end
          running[s] = p;
          issue_count[s] = 0;
          first_issue_cycle[s] = -1;
          start_cycle[s] = cycle;
          offer_taken[s] = 1'b1;
        end
      end
    end
  end

  // cycle watchdog: a program that never finishes fails the test
  localparam int DoneLimit = 1_000_000;

  // hands a program to its slot, returns once accepted
  task automatic submit(program_t p);
    int waited = 0;
    @(negedge clk);
    offered[p.slot] = p;
    offer_taken[p.slot] = 1'b0;
    if (p.slot == SERVICE_SLOT) begin
      svc_prg_valid = 1'b1;
      svc_prg_desc  = descriptor(p);
    end else begin
      job_prg_valid[p.slot] = 1'b1;
      job_prg_desc[p.slot*PRG_W+:PRG_W] = descriptor(p);
    end
    forever begin
      @(posedge clk);
      #1;
      if (offer_taken[p.slot]) break;
      waited++;
      if (waited > DoneLimit) $fatal(1, "slot %0d: program not accepted", p.slot);
    end
    @(negedge clk);
    if (p.slot == SERVICE_SLOT) svc_prg_valid = 1'b0;
    else job_prg_valid[p.slot] = 1'b0;
  endtask

  // issue counts per slot
  always @(posedge clk) begin
    if (op_valid) begin
      automatic int s = int'(op[LOP_SLOT+:2]);
      issue_count[s]++;
      last_issue_cycle[s] = cycle;
      if (first_issue_cycle[s] < 0) first_issue_cycle[s] = cycle;
    end
  end

  function automatic wide_t operand_value(int src, int version, int bank, int group, int kind,
                                          string what);
    if (src == SRC_ONE) return 1;
    if (src == SRC_BANK) begin
      check(bank_value.exists(bank_key(bank, group, kind)), $sformatf(
            "%s: bank %0d group %0d kind %0d not loaded", what, bank, group, kind));
      return bank_value[bank_key(bank, group, kind)];
    end
    check(version != NoVersion && version_value.exists(version), $sformatf(
          "%s read before its writer was checked", what));
    if (version == NoVersion || !version_value.exists(version)) return '0;
    return version_value[version];
  endfunction

  // left residue of a version, with its odd tail channel if it has one
  function automatic longint left_residue(int version, wide_t value, int channel, int a);
    longint m = left_modulus(channel);
    if (channel == LANES * a && version_tail.exists(version))
      return wide_mod(version_tail[version], m);
    return wide_mod(value, m);
  endfunction

  // Verdict of VERIFY: t = (v - c) N^-1 in every left channel must be one
  // value, and at most k + 1.
  function automatic bit verify_fails(program_t p, wide_t v, wide_t c);
    int k = LANES * p.a + 1;
    longint first = 0;
    bit fails = 1'b0;
    for (int i = 0; i < k; i++) begin
      longint m = left_modulus(i);
      longint ninv = mod_inverse(wide_mod(bank_n[p.bank], m), m);
      longint difference = (left_residue(
          p.x_version, v, i, p.a
      ) - left_residue(
          p.y_version, c, i, p.a
      ) + m) % m;
      longint t = mulmod(difference, ninv, m);
      if (i == 0) first = t;
      else if (t != first) fails = 1'b1;
    end
    if (first > k + 1) fails = 1'b1;
    return fails;
  endfunction

  // reads vector vec of slot s's window and rebuilds its value from the left
  // residues; right_ok tells whether the right residues agree
  task automatic read_back(int s, int vec, int a, output wide_t z, output bit right_ok);
    int k = LANES * a + 1;
    read_vector[s] = vec;
    read_go[s] = 1'b1;
    @(negedge clk);
    #1;
    read_go[s] = 1'b0;
    z = 0;
    right_ok = 1'b1;
    for (int i = 0; i < k; i++) begin
      longint m = left_modulus(i);
      longint residue = longint'(read_window[s][i%LANES][i/LANES]) % m;
      longint coefficient = mulmod(residue, class_quotient_inverse[a][i], m);
      z = z + wide_mul_small(class_quotient[a][i], coefficient);
      if (z >= class_m[a]) z = z - class_m[a];
    end
    for (int j = 0; j < k; j++) begin
      longint m = right_modulus(j);
      longint residue = longint'(read_window[s][j%LANES][ROWS+j/LANES]) % m;
      if (residue != wide_mod(z, m)) right_ok = 1'b0;
    end
  endtask

  // The vector that a VERIFY names as z keeps a value we know, unless a later
  // program owns it or it holds another class.
  function automatic bit z_still_known(program_t p);
    if (vector_version[p.z] != p.z_version || !version_value.exists(p.z_version)) return 1'b0;
    if (version_tail.exists(p.z_version)) return 1'b0;
    return version_class[p.z_version] == p.a;
  endfunction

  int verify_passes = 0;
  int verify_failures = 0;
  bit fault_forced[SLOTS];

  // completion check of slot s
  task automatic finish(int s, bit fail);
    program_t p = running[s];
    int k = LANES * p.a + 1;
    wide_t n = group_modulus[p.bank][p.group];
    wide_t z;
    bit right_ok;
    wide_t x_value;
    wide_t y_value;
    wide_t lhs;
    wide_t rhs;
    bit [31:0] z_r;
    string what = $sformatf("slot %0d class %0d group %0d", s, p.a, p.group);
    done_cycle[s]   = cycle;
    last_latency[s] = cycle - start_cycle[s];

    // a faulted program ends failed, and its z vector holds no known value
    if (fault_forced[s]) begin
      fault_forced[s] = 1'b0;
      check(fail, $sformatf("%s: faulted program not reported failed", what));
      if (p.kind != PRG_VERIFY && vector_version[p.z] == p.id) vector_version[p.z] = NoVersion;
      return;
    end
    read_back(s, p.z, p.a, z, right_ok);
    z_r = rs_read(p.z);
    x_value = operand_value(p.x_src, p.x_version, p.bank, p.group, p.y_kind, {what, " x"});
    y_value = operand_value(p.y_src, p.y_version, p.bank, p.group, p.y_kind, {what, " y"});

    if (p.kind == PRG_VERIFY) begin
      bit expected = verify_fails(p, x_value, y_value);
      check(fail == expected, $sformatf(
            "%s: VERIFY reported fail %0d, expected %0d", what, fail, expected));
      if (expected) verify_failures++;
      else verify_passes++;
      // the vector named as z is untouched, unless a later program owns it
      if (z_still_known(p)) begin
        wide_t old = version_value[p.z_version];
        check(z == old && right_ok, $sformatf("%s: VERIFY changed vector %0d", what, p.z));
        check(z_r == old[31:0], $sformatf("%s: VERIFY changed redundant word %0d", what, p.z));
      end
      return;
    end

    check(!fail, $sformatf("%s: product reported a failed check", what));
    rhs = mulmod_n(x_value, y_value, n);
    if (p.kind == PRG_PRODUCT2) begin
      wide_t x2_value = operand_value(SRC_WRAM, p.x2_version, p.bank, p.group, 0, {what, " x2"});
      wide_t y2_value = operand_value(
          p.y2_src, p.y2_version, p.bank, p.group, p.y2_kind, {what, " y2"}
      );
      rhs = rhs + mulmod_n(x2_value, y2_value, n);
      if (rhs >= n) rhs = rhs - n;
    end
    lhs = mulmod_n(z, class_m[p.a], n);
    check(lhs == rhs, $sformatf("%s: z*M != x*y (+ x2*y2) mod N", what));
    check(z < wide_mul_small(n, k + 2), $sformatf("%s: z not below (k+2)N", what));
    check(right_ok, $sformatf("%s: right residues disagree", what));
    check(z_r == z[31:0], $sformatf("%s: redundant word %h, expected %h", what, z_r, z[31:0]));
    version_value[p.id] = z;
  endtask

  // done watcher
  bit slot_finished[SLOTS];
  always @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      automatic bit done = (s == SERVICE_SLOT) ? svc_prg_done : job_prg_done[s];
      automatic bit fail = (s == SERVICE_SLOT) ? 1'b0 : job_prg_fail[s];
      if (done) begin
        automatic int slot = s;
        automatic bit slot_fail = fail;
        fork
          begin
            finish(slot, slot_fail);
            slot_finished[slot] = 1'b1;
          end
        join_none
      end
    end
  end

  task automatic wait_done(int s);
    int waited = 0;
    while (!slot_finished[s]) begin
      @(posedge clk);
      waited++;
      if (waited > DoneLimit) $fatal(1, "slot %0d: program not done after %0d cycles", s, waited);
    end
    slot_finished[s] = 1'b0;
  endtask

  function automatic program_t product(int s, int a, int bank, int x_src, int y_src, int x, int y,
                                       int z);
    program_t p;
    p.slot = s;
    p.kind = PRG_PRODUCT;
    p.a = a;
    p.bank = bank;
    p.group = MOD_N;
    p.x_src = x_src;
    p.y_src = y_src;
    p.y_kind = BK_R2;
    p.y2_src = SRC_WRAM;
    p.y2_kind = 0;
    p.x = x;
    p.y = y;
    p.z = z;
    p.x2 = 0;
    p.y2 = 0;
    p.id = NoVersion;
    p.x_version = NoVersion;
    p.y_version = NoVersion;
    p.x2_version = NoVersion;
    p.y2_version = NoVersion;
    p.z_version = NoVersion;
    return p;
  endfunction

  // the same program in another group, with its bank operand of kind y_kind
  function automatic program_t in_group(program_t p, int group, int y_kind);
    p.group  = group;
    p.y_kind = y_kind;
    return p;
  endfunction

  // adds the second term x2*y2 of a PRODUCT2; a bank y2 names its kind
  function automatic program_t plus(program_t p, int x2, int y2_src, int y2_kind, int y2);
    p.kind = PRG_PRODUCT2;
    p.x2 = x2;
    p.y2_src = y2_src;
    p.y2_kind = y2_kind;
    p.y2 = y2;
    return p;
  endfunction

  function automatic program_t verify_program(int s, int a, int bank, int v, int c, int z);
    program_t p = product(s, a, bank, SRC_WRAM, SRC_WRAM, v, c, z);
    p.kind   = PRG_VERIFY;
    p.y_kind = 0;
    return p;
  endfunction

  // one program, built and checked
  task automatic run_program(program_t p);
    submit(p);
    wait_done(p.slot);
  endtask

  task automatic run_product(int s, int a, int bank, int x_src, int y_src, int x, int y, int z);
    run_program(product(s, a, bank, x_src, y_src, x, y, z));
  endtask

  // Streams share the job slots as the context manager does: a free slot
  // takes the next product in the order the streams asked, and stays with it
  // until it is done.
  bit slot_claimed[JOB_SLOTS];
  int ticket_next = 0;
  int ticket_served = 0;

  task automatic claim_job_slot(output int s);
    int waited = 0;
    int ticket = ticket_next++;
    forever begin
      if (ticket == ticket_served) begin
        for (int j = 0; j < JOB_SLOTS; j++) begin
          if (!slot_claimed[j]) begin
            slot_claimed[j] = 1'b1;
            ticket_served++;
            s = j;
            return;
          end
        end
      end
      @(negedge clk);
      waited++;
      if (waited > DoneLimit) $fatal(1, "no job slot freed");
    end
  endtask

  task automatic run_product_any(int a, int bank, int x, int y, int z);
    int s;
    claim_job_slot(s);
    run_product(s, a, bank, SRC_WRAM, SRC_WRAM, x, y, z);
    slot_claimed[s] = 1'b0;
  endtask

  // submits without waiting for the result, the slot is freed when done
  task automatic start_product_any(int a, int bank, int x, int y, int z);
    int s;
    claim_job_slot(s);
    submit(product(s, a, bank, SRC_WRAM, SRC_WRAM, x, y, z));
    fork
      begin
        automatic int slot = s;
        wait_done(slot);
        slot_claimed[slot] = 1'b0;
      end
    join_none
  endtask

  task automatic wait_job_slots_free();
    int waited = 0;
    while (slot_claimed.or() != 1'b0) begin
      @(negedge clk);
      waited++;
      if (waited > DoneLimit) $fatal(1, "job slots not freed");
    end
  endtask

  // A check unit flags a failure only under a running VERIFY, and the service
  // slot's unit, which this testbench never uses, stays clear.
  logic [SLOTS-1:0] check_fail_before = '0;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (check_fail[s] && !check_fail_before[s] &&
            !(pair.u_seq.slot_busy[s] && running[s].kind == PRG_VERIFY)) begin
          $display("FAIL %0t: check_fail %b outside a VERIFY", $time, check_fail);
          failed++;
        end
      end
    end
    check_fail_before <= rst_n ? check_fail : '0;
  end

  // lane utilization windows
  longint busy_cycles = 0;
  always @(posedge clk) if (op_valid) busy_cycles <= busy_cycles + 1;

  // Barrier timing. An operation of a step that waits for its fences may
  // issue WRITE_LATENCY cycles after the slot's last short-fenced operation,
  // and not earlier. A tree result may still be missing once the fences are
  // back, which the small build's class 1 shows.
  longint last_short_fence[SLOTS];
  int fence_gap_min = 1_000_000;
  int fence_gap_early = 0;
  int tree_after_fence[1:CLASSES];

  always @(posedge clk) begin
    if (rst_n && op_valid && op[LOP_FENCE] && !op[LOP_FENCE_LONG])
      last_short_fence[int'(op[LOP_SLOT+:2])] = cycle;
  end

  wire [4:0] slot_step[SLOTS];
  genvar slot_g;
  generate
    for (slot_g = 0; slot_g < SLOTS; slot_g = slot_g + 1) begin : g_barrier
      wire [4:0] state = pair.u_seq.g_slot[slot_g].u_slot.seq_state;
      assign slot_step[slot_g] = state;
      wire waits_fence = (state == pair.u_seq.g_slot[slot_g].u_slot.S_MU) ||
          (state == pair.u_seq.g_slot[slot_g].u_slot.S_E1T) ||
          (state == pair.u_seq.g_slot[slot_g].u_slot.S_E1M) ||
          (state == pair.u_seq.g_slot[slot_g].u_slot.S_E1O) ||
          (state == pair.u_seq.g_slot[slot_g].u_slot.S_XB) ||
          (state == pair.u_seq.g_slot[slot_g].u_slot.S_E2T) ||
          (state == pair.u_seq.g_slot[slot_g].u_slot.S_E2M) ||
          (state == pair.u_seq.g_slot[slot_g].u_slot.S_E2O) ||
          (state == pair.u_seq.g_slot[slot_g].u_slot.S_ZT);
      wire fences_back = pair.u_seq.g_slot[slot_g].u_slot.fences_clear;
      wire tail_missing = ((state == pair.u_seq.g_slot[slot_g].u_slot.S_XB) ||
                           (state == pair.u_seq.g_slot[slot_g].u_slot.S_ZT)) &&
          !pair.u_seq.g_slot[slot_g].u_slot.seq_tail_valid;
      wire q_missing = (state == pair.u_seq.g_slot[slot_g].u_slot.S_ZQ) && !pair.u_seq.rs_q_valid[slot_g];

      always @(posedge clk) begin
        if (rst_n && pair.u_seq.slot_grant[slot_g] && waits_fence) begin
          automatic int gap = int'(cycle + 1 - last_short_fence[slot_g]);
          if (gap < fence_gap_min) fence_gap_min = gap;
          if (gap < WriteLatency) begin
            fence_gap_early++;
            $display("FAIL %0t: slot %0d issued %0d cycles after its fence", $time, slot_g, gap);
          end
        end
        if (rst_n && fences_back && (tail_missing || q_missing))
          tree_after_fence[running[slot_g].a]++;
      end
    end
  endgenerate

  // tests
  task automatic fresh_operands(int a, int bank, int first_vec, int count);
    fresh_group_operands(a, bank, MOD_N, first_vec, count);
  endtask

  // working vectors below (k+2) times the modulus of one group
  task automatic fresh_group_operands(int a, int bank, int group, int first_vec, int count);
    wide_t bound = wide_mul_small(group_modulus[bank][group], LANES * a + 3);
    for (int v = 0; v < count; v++) load_vector(first_vec + v, random_below(bound), a);
  endtask

  task automatic new_key(int bank, int a, bit top);
    wide_t n = random_modulus(a, top);
    wide_t bound = wide_mul_small(n, LANES * a + 3);
    load_bank(bank, n, a, random_below(bound));
  endtask

  task automatic test_classes();
    for (int a = 1; a <= CLASSES; a++) begin
      for (int t = 0; t <= RANDOM_PER_CLASS; t++) begin
        int bank = t % BANKS;
        new_key(bank, a, t == RANDOM_PER_CLASS);
        fresh_operands(a, bank, 0, 2);
        run_product(t % JOB_SLOTS, a, bank, SRC_WRAM, SRC_WRAM, 0, 1, 2);
        // chained: previous result as an input
        run_product((t + 1) % JOB_SLOTS, a, bank, SRC_WRAM, SRC_WRAM, 2, 1, 3);
      end
      $display("class %0d: single-slot latency %0d cycles, %0d issues", a,
               last_latency[RANDOM_PER_CLASS%JOB_SLOTS], issue_count[RANDOM_PER_CLASS%JOB_SLOTS]);
    end
    $display("fence to dependent issue: at least %0d cycles", fence_gap_min);
    check(fence_gap_min == WriteLatency, $sformatf(
          "dependent operation %0d cycles after its fence, expected %0d at best",
          fence_gap_min,
          WriteLatency
          ));
    $display("class 1: %0d slot cycles waiting for a tree result after the short fences",
             tree_after_fence[1]);
    if (LANES == 8) check(tree_after_fence[1] > 0, "no tree result arrived after a short fence");
  endtask

  task automatic test_sources();
    int a = CLASSES > 1 ? 2 : 1;
    new_key(3, a, 1'b0);
    fresh_operands(a, 3, 8, 2);

    // redundant words through the converter and key setup ports, both at once
    rs_write(9, ~vector_now(9) [31:0]);
    rs_write(RS_BANK_BASE + 3 * BANK_SCALARS + BS_N, ~bank_n[3][31:0]);
    fork
      rs_port_write(1'b0, 9, vector_now(9) [31:0]);
      rs_port_write(1'b1, RS_BANK_BASE + 3 * BANK_SCALARS + BS_N, bank_n[3][31:0]);
    join
    @(negedge clk);
    check(rs_read(9) == vector_now(9) [31:0], "converter write to the redundant store lost");
    check(rs_read(RS_BANK_BASE + 3 * BANK_SCALARS + BS_N) == bank_n[3][31:0],
          "key setup write to the redundant store lost");

    run_product(0, a, 3, SRC_WRAM, SRC_WRAM, 8, 8, 10);  // square
    run_product(1, a, 3, SRC_WRAM, SRC_WRAM, 8, 9, 8);  // in place
    run_product(2, a, 3, SRC_BANK, SRC_WRAM, 0, 9, 11);
    run_product(0, a, 3, SRC_WRAM, SRC_BANK, 9, 0, 12);
    run_product(1, a, 3, SRC_WRAM, SRC_ONE, 9, 0, 13);
    run_product(2, a, 3, SRC_ONE, SRC_BANK, 0, 0, 14);
    run_product(0, a, 3, SRC_ONE, SRC_ONE, 0, 0, 15);
    run_product(SERVICE_SLOT, a, 3, SRC_WRAM, SRC_WRAM, 9, 11, 12);
  endtask

  task automatic rs_port_write(bit key_setup, int address, bit [31:0] data);
    @(negedge clk);
    if (key_setup) begin
      ks_rs_valid = 1'b1;
      ks_rs_addr  = RS_W'(address);
      ks_rs_data  = data;
    end else begin
      fc_rs_valid = 1'b1;
      fc_rs_addr  = RS_W'(address);
      fc_rs_data  = data;
    end
    forever begin
      @(posedge clk);
      if (key_setup ? ks_rs_ready : fc_rs_ready) break;
    end
    @(negedge clk);
    if (key_setup) ks_rs_valid = 1'b0;
    else fc_rs_valid = 1'b0;
  endtask

  // three products in the job slots and one in the service slot
  task automatic test_interleaved();
    for (int a = 1; a <= CLASSES; a++) begin
      new_key(4, a, 1'b0);
      new_key(5, a, 1'b1);
      fresh_operands(a, 4, 16, 2);
      fresh_operands(a, 5, 24, 2);
      service_ready_cycles = 0;
      service_grant_cycles = 0;
      fork
        run_product(0, a, 4, SRC_WRAM, SRC_WRAM, 16, 17, 18);
        run_product(1, a, 5, SRC_WRAM, SRC_WRAM, 24, 25, 26);
        run_product(2, a, 4, SRC_WRAM, SRC_WRAM, 17, 17, 19);
        run_product(SERVICE_SLOT, a, 5, SRC_WRAM, SRC_WRAM, 25, 25, 27);
      join
      // a ready service operation gets at least 3/8 of the cycles
      if (service_ready_cycles > 0) begin
        int share = 800 * service_grant_cycles / service_ready_cycles;
        check(share >= 300, $sformatf("service share %0d/800 below 3/8", share));
        if (a == CLASSES)
          $display("class %0d: service slot granted in %0d/800 of its ready cycles", a, share);
      end
    end
  endtask

  int service_ready_cycles = 0;
  int service_grant_cycles = 0;
  always @(posedge clk) begin
    if (pair.u_seq.slot_op_ready[SERVICE_SLOT] && (|pair.u_seq.slot_op_ready[JOB_SLOTS-1:0])) begin
      service_ready_cycles <= service_ready_cycles + 1;
      if (pair.u_seq.slot_grant[SERVICE_SLOT]) service_grant_cycles <= service_grant_cycles + 1;
    end
  end

  // random programs on all four slots over a small vector pool, so that
  // every kind of hazard comes up
  task automatic random_programs(int s, int a, int bank, int count);
    for (int i = 0; i < count; i++) begin
      int x_src = ($urandom_range(
          9, 0
      ) == 0) ? SRC_ONE : (($urandom_range(
          9, 0
      ) == 0) ? SRC_BANK : SRC_WRAM);
      int y_src = ($urandom_range(9, 0) == 0) ? SRC_ONE : SRC_WRAM;
      int kind = $urandom_range(7, 0);
      program_t p = product(
          s,
          a,
          bank,
          x_src,
          y_src,
          $urandom_range(
              27, 24
          ),
          $urandom_range(
              27, 24
          ),
          $urandom_range(
              27, 24)
      );
      // a quarter PRODUCT2, and VERIFY now and then in the job slots
      if (kind < 2) begin
        p.kind = PRG_PRODUCT2;
        p.x2 = $urandom_range(27, 24);
        p.y2 = $urandom_range(27, 24);
        p.y2_src = ($urandom_range(3, 0) == 0) ? SRC_BANK : SRC_WRAM;
        p.y2_kind = BK_R2;
      end else if (kind == 2 && s != SERVICE_SLOT) begin
        p = verify_program(s, a, bank, $urandom_range(27, 24), $urandom_range(27, 24),
                           $urandom_range(27, 24));
      end
      run_program(p);
      repeat ($urandom_range(3, 0)) @(negedge clk);
    end
  endtask

  int hazard_wait_cycles = 0;
  always @(posedge clk)
    if ((pair.u_seq.hazard_found & pair.u_seq.slot_busy) != '0)
      hazard_wait_cycles <= hazard_wait_cycles + 1;

  task automatic test_random();
    int waits = hazard_wait_cycles;
    for (int a = 1; a <= CLASSES; a++) begin
      new_key(1, a, 1'b0);
      load_inverses(1, a);
      fresh_operands(a, 1, 24, 4);
      fork
        random_programs(0, a, 1, 8);
        random_programs(1, a, 1, 8);
        random_programs(2, a, 1, 8);
        random_programs(SERVICE_SLOT, a, 1, 4);
      join
    end
    $display("random programs: %0d cycles of hazard waits", hazard_wait_cycles - waits);
    check(hazard_wait_cycles > waits, "random programs met no hazard");
  endtask

  // PRODUCT2 and bank operands in the three groups, at every class each group
  // can have. The p and q vectors sit at half height.
  task automatic test_product2();
    int bank = 1;
    for (int group = MOD_N; group <= MOD_Q; group++) begin
      int top_class = (group == MOD_N) ? CLASSES : CLASSES / 2;
      for (int a = 1; a <= top_class; a++) begin
        int k = LANES * a + 1;
        int s = (a + group) % JOB_SLOTS;
        int kinds[$];
        int single_issues;
        int last_kind;
        wide_t n = random_modulus(a, a == top_class);
        program_t p;
        if (group == MOD_N) kinds = '{BK_R2, BK_QR2};
        else if (group == MOD_P) kinds = '{BK_R2, BK_X, BK_QINV, BK_QNM};
        else kinds = '{BK_R2, BK_X};
        last_kind = kinds[kinds.size()-1];
        load_group(bank, group, n, a);
        foreach (kinds[i]) load_bank_vector(bank, group, kinds[i], random_below(n), a);
        fresh_group_operands(a, bank, group, 32, 4);

        // a product of the group reads its bank vectors by kind
        foreach (kinds[i]) begin
          run_program(in_group(
                      product(s, a, bank, SRC_WRAM, SRC_BANK, 32 + i % 4, 0, 36), group, kinds[i]));
        end
        single_issues = issue_count[s];

        // both terms from the bank, as in the entry into Montgomery form
        p = in_group(product(s, a, bank, SRC_WRAM, SRC_BANK, 32, 0, 37), group, kinds[0]);
        run_program(plus(p, 33, SRC_BANK, last_kind, 0));
        check(issue_count[s] == single_issues + 2 * (a + 1), $sformatf(
              "group %0d class %0d: PRODUCT2 took %0d issues, a product %0d",
              group,
              a,
              issue_count[s],
              single_issues
              ));

        // working vectors only, then x = 1 with y2 from the bank, and y = y2 = 1
        p = in_group(product((s + 1) % JOB_SLOTS, a, bank, SRC_WRAM, SRC_WRAM, 34, 35, 38), group,
                     0);
        run_program(plus(p, 32, SRC_WRAM, 0, 33));
        p = in_group(product(SERVICE_SLOT, a, bank, SRC_ONE, SRC_WRAM, 0, 37, 39), group, 0);
        run_program(plus(p, 38, SRC_BANK, kinds[1], 0));
        p = in_group(product((s + 2) % JOB_SLOTS, a, bank, SRC_ONE, SRC_BANK, 0, 0, 40), group,
                     kinds[1]);
        run_program(plus(p, 39, SRC_ONE, 0, 0));

        // an x2 near 2(k+1) times the modulus, as a_q is for p
        load_vector(41, random_below(wide_mul_small(n, 2 * k + 2)), a);
        p = in_group(product(s, a, bank, SRC_WRAM, SRC_BANK, 40, 0, 42), group, last_kind);
        run_program(plus(p, 41, SRC_WRAM, 0, 36));
      end
    end
  endtask

  // VERIFY passes for v = c + j N with j = 0, 1, k and k + 1, and fails for
  // v = c + 1, for j = k + 2, and when only the tail channel is off
  task automatic test_verify();
    int bank = 2;
    for (int a = 1; a <= CLASSES; a++) begin
      int k = LANES * a + 1;
      int s = a % JOB_SLOTS;
      int passes = verify_passes;
      int failures = verify_failures;
      wide_t n;
      wide_t c;
      new_key(bank, a, a == CLASSES);
      load_inverses(bank, a);
      n = bank_n[bank];
      c = random_below(n);
      load_vector(32, c, a);
      load_vector(33, c, a);
      load_vector(34, c + n, a);
      load_vector(35, c + wide_mul_small(n, k), a);
      load_vector(36, c + wide_mul_small(n, k + 1), a);
      load_vector(37, c + 1, a);
      load_vector(38, c + wide_mul_small(n, k + 2), a);
      load_vector(39, c + n, a, 1'b1, c + wide_mul_small(n, 2));
      load_vector(40, random_below(n), a);
      for (int v = 33; v <= 39; v++) begin
        run_program(verify_program(s, a, bank, v, 32, 40));
        if (v == 33)
          $display(
              "class %0d: VERIFY latency %0d cycles, %0d issues", a, last_latency[s], issue_count[s]
          );
        check(issue_count[s] == 2 * (a + 1), $sformatf(
              "class %0d: VERIFY took %0d issues", a, issue_count[s]));
        s = (s + 1) % JOB_SLOTS;
      end
      check(verify_passes - passes == 4 && verify_failures - failures == 3, $sformatf(
            "class %0d: %0d VERIFY passed, %0d failed",
            a,
            verify_passes - passes,
            verify_failures - failures
            ));

      // the three check units at once, next to a product in the service slot
      fork
        run_program(verify_program(0, a, bank, 37, 32, 40));
        run_program(verify_program(1, a, bank, 35, 32, 40));
        run_program(verify_program(2, a, bank, 39, 32, 40));
        run_product(SERVICE_SLOT, a, bank, SRC_WRAM, SRC_WRAM, 33, 34, 41);
      join
    end
  endtask

  // key setup's copy of a redundant word, alone and under the slots' traffic
  task automatic rs_copy(int destination, int source);
    int waited = 0;
    @(negedge clk);
    ks_rs_valid = 1'b1;
    ks_rs_copy  = 1'b1;
    ks_rs_addr  = RS_W'(destination);
    ks_rs_src   = RS_W'(source);
    ks_rs_data  = $urandom;
    forever begin
      @(posedge clk);
      if (ks_rs_ready) break;
      waited++;
      if (waited > DoneLimit) $fatal(1, "copy never taken");
    end
    @(negedge clk);
    ks_rs_valid = 1'b0;
    ks_rs_copy  = 1'b0;
  endtask

  task automatic test_copy();
    int a = 1;
    int bank = 5;
    int first = RS_BANK_BASE + bank * BANK_SCALARS + BS_Q;
    new_key(bank, a, 1'b0);
    fresh_operands(a, bank, 16, 4);

    // alone, and the result of a product into a bank scalar
    for (int i = 0; i < 4; i++) rs_write(first + i, 32'hdead_0000 + i);
    rs_copy(first, 16);
    rs_copy(first + 1, RS_BANK_BASE + bank * BANK_SCALARS + BS_N);
    run_product(0, a, bank, SRC_WRAM, SRC_WRAM, 16, 17, 20);
    rs_copy(first + 2, 20);
    @(negedge clk);
    check(rs_read(first) == vector_now(16) [31:0], "copy of a vector word");
    check(rs_read(first + 1) == bank_n[bank][31:0], "copy of a bank scalar");
    check(rs_read(first + 2) == vector_now(20) [31:0], "copy of a product's redundant word");
    check(rs_read(first + 3) == 32'hdead_0003, "copy wrote a neighbour");
    check(rs_read(16) == vector_now(16) [31:0], "copy changed its source");

    // Copies and converter writes while all four slots run products. Every
    // product checks its own redundant word.
    for (int i = 0; i < 6; i++) rs_write(first + i, 32'd0);
    fork
      run_product(0, a, bank, SRC_WRAM, SRC_WRAM, 16, 17, 21);
      run_product(1, a, bank, SRC_WRAM, SRC_BANK, 18, 0, 22);
      run_program(plus(product(2, a, bank, SRC_WRAM, SRC_WRAM, 17, 18, 23), 19, SRC_WRAM, 0, 16));
      run_product(SERVICE_SLOT, a, bank, SRC_ONE, SRC_WRAM, 0, 19, 24);
      for (int i = 0; i < 24; i++) begin
        rs_copy(first + i % 6, 16 + i % 4);
        repeat ($urandom_range(2, 0)) @(negedge clk);
      end
      for (int i = 0; i < 12; i++) begin
        rs_port_write(1'b0, 28 + i % 4, 32'h5eed_0000 + i);
        repeat ($urandom_range(6, 0)) @(negedge clk);
      end
    join
    @(negedge clk);
    for (int i = 0; i < 6; i++)
      check(rs_read(first + i) == vector_now(16 + (18 + i) % 4) [31:0], $sformatf(
            "copy %0d under traffic", i));
    check(rs_read(31) == 32'h5eed_000b, "converter write under copies lost");
    for (int v = 28; v < 32; v++) vector_version[v] = NoVersion;
  endtask

  // hazards through x2 and y2, and around VERIFY
  task automatic test_hazards2();
    int a = 1;
    int bank = 6;
    int waits;
    new_key(bank, a, 1'b0);
    load_inverses(bank, a);
    load_bank_vector(bank, MOD_N, BK_QR2, random_below(bank_n[bank]), a);
    fresh_operands(a, bank, 0, 4);

    // a PRODUCT2 result read by the next product
    fork
      run_program(plus(product(0, a, bank, SRC_WRAM, SRC_WRAM, 0, 1, 5), 2, SRC_BANK, BK_QR2, 0));
      begin
        @(negedge clk);
        run_product(1, a, bank, SRC_WRAM, SRC_WRAM, 5, 3, 6);
      end
    join
    check_follows(1, 0, "PRODUCT2 result read");

    // x2 and y2 read the result of an older product
    fork
      run_product(2, a, bank, SRC_WRAM, SRC_WRAM, 0, 1, 7);
      begin
        @(negedge clk);
        run_program(plus(product(0, a, bank, SRC_WRAM, SRC_WRAM, 2, 3, 8), 7, SRC_WRAM, 0, 1));
      end
    join
    check_follows(0, 2, "x2 read after write");
    fork
      run_product(1, a, bank, SRC_WRAM, SRC_WRAM, 0, 2, 9);
      begin
        @(negedge clk);
        run_program(plus(product(2, a, bank, SRC_WRAM, SRC_WRAM, 3, 3, 10), 0, SRC_WRAM, 0, 9));
      end
    join
    check_follows(2, 1, "y2 read after write");

    // write after read on x2 and on y2: the younger starts once the older has
    // read them, long before the older ends
    fork
      run_program(plus(product(0, a, bank, SRC_WRAM, SRC_WRAM, 0, 1, 11), 2, SRC_WRAM, 0, 3));
      begin
        @(negedge clk);
        run_product(1, a, bank, SRC_WRAM, SRC_WRAM, 0, 1, 2);
      end
      begin
        repeat (2) @(negedge clk);
        run_product(2, a, bank, SRC_WRAM, SRC_WRAM, 1, 1, 3);
      end
    join
    check(first_issue_cycle[1] < last_issue_cycle[0], "write after read on x2 waited to the end");
    check(first_issue_cycle[2] < last_issue_cycle[0], "write after read on y2 waited to the end");

    // write after write between a PRODUCT2 and a product
    fork
      run_program(plus(product(0, a, bank, SRC_WRAM, SRC_WRAM, 0, 1, 12), 2, SRC_WRAM, 0, 3));
      begin
        @(negedge clk);
        run_product(1, a, bank, SRC_WRAM, SRC_WRAM, 2, 3, 12);
      end
    join
    check_after(1, 0, "write after write");

    // VERIFY reads the result of an older product
    load_vector(13, random_below(bank_n[bank]), a);
    fork
      run_product(2, a, bank, SRC_WRAM, SRC_ONE, 13, 0, 14);
      begin
        @(negedge clk);
        run_program(verify_program(0, a, bank, 14, 13, 15));
      end
    join
    check_follows(0, 2, "VERIFY read after write");

    // A younger product overwrites what VERIFY reads once it has read it,
    // and VERIFY's z names a vector that VERIFY never writes.
    waits = hazard_wait_cycles;
    fork
      run_program(verify_program(1, a, bank, 14, 13, 4));
      begin
        @(negedge clk);
        run_product(2, a, bank, SRC_WRAM, SRC_WRAM, 0, 1, 4);
      end
    join
    check(hazard_wait_cycles == waits, "product waited for the z of a VERIFY");
    fork
      run_program(verify_program(0, a, bank, 14, 13, 15));
      begin
        @(negedge clk);
        run_product(1, a, bank, SRC_WRAM, SRC_WRAM, 0, 1, 13);
      end
    join
    check(first_issue_cycle[1] > last_issue_cycle[0],
          "write after read on VERIFY's c issued before VERIFY read it");
    check(first_issue_cycle[1] < done_cycle[0], "write after read on VERIFY's c waited to the end");
  endtask

  // reset in mid-traffic, then products submitted in the first cycle after it
  task automatic test_reset();
    int a = 1;
    new_key(2, a, 1'b0);
    fresh_operands(a, 2, 0, 2);
    fork
      submit(product(0, a, 2, SRC_WRAM, SRC_WRAM, 0, 1, 2));
      submit(product(1, a, 2, SRC_WRAM, SRC_WRAM, 1, 1, 3));
      submit(product(2, a, 2, SRC_WRAM, SRC_WRAM, 0, 0, 4));
    join
    repeat (60) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(job_prg_done == '0 && !svc_prg_done && !op_valid, "outputs active in reset");

    // the vectors of the lost programs hold no known value
    for (int v = 0; v < NVEC; v++)
      if (vector_version[v] != NoVersion && !version_value.exists(vector_version[v]))
        vector_version[v] = NoVersion;
    rst_n = 1'b1;
    fork
      run_product(0, a, 2, SRC_WRAM, SRC_WRAM, 0, 1, 2);
      run_product(1, a, 2, SRC_WRAM, SRC_WRAM, 1, 1, 3);
      run_product(2, a, 2, SRC_WRAM, SRC_WRAM, 0, 0, 4);
    join
  endtask

  // The consumer leaves its hazard wait in time to issue exactly in the write
  // cycle of the producer's last result.
  function automatic void check_follows(int consumer, int producer, string what);
    longint gap = first_issue_cycle[consumer] - last_issue_cycle[producer];
    check(gap == WriteLatency, $sformatf(
          "%s: slot %0d issued %0d cycles after slot %0d, expected %0d",
          what,
          consumer,
          gap,
          producer,
          WriteLatency
          ));
  endfunction

  function automatic void check_after(int consumer, int producer, string what);
    longint gap = first_issue_cycle[consumer] - last_issue_cycle[producer];
    check(gap >= WriteLatency, $sformatf(
          "%s: slot %0d issued %0d cycles after slot %0d", what, consumer, gap, producer));
  endfunction

  // programs reading or writing another slot's vectors wait for it
  task automatic test_hazards();
    int a = 1;
    new_key(6, a, 1'b0);
    fresh_operands(a, 6, 0, 3);

    // read after write along all three job slots
    fork
      run_product(0, a, 6, SRC_WRAM, SRC_WRAM, 0, 1, 3);
      begin
        @(negedge clk);
        run_product(1, a, 6, SRC_WRAM, SRC_WRAM, 3, 2, 4);
      end
      begin
        repeat (2) @(negedge clk);
        run_product(2, a, 6, SRC_WRAM, SRC_WRAM, 2, 4, 5);
      end
    join
    check_follows(1, 0, "read after write");
    check_follows(2, 1, "read after write");

    // write after write, with an independent program in between
    fork
      run_product(2, a, 6, SRC_WRAM, SRC_WRAM, 0, 1, 6);
      begin
        @(negedge clk);
        run_product(0, a, 6, SRC_WRAM, SRC_WRAM, 1, 2, 7);
      end
      begin
        repeat (2) @(negedge clk);
        run_product(1, a, 6, SRC_WRAM, SRC_WRAM, 2, 2, 6);
      end
    join
    check_after(1, 2, "write after write");
    check(first_issue_cycle[0] < last_issue_cycle[2], "independent program waited");

    // write after read: the younger overwrites an input of the older
    fork
      run_product(1, a, 6, SRC_WRAM, SRC_WRAM, 0, 1, 8);
      begin
        @(negedge clk);
        run_product(2, a, 6, SRC_WRAM, SRC_WRAM, 2, 2, 1);
      end
    join
    check(first_issue_cycle[2] < last_issue_cycle[1], "write after read waited to the end");

    // the service slot as producer and as consumer of job slots
    fork
      run_product(SERVICE_SLOT, a, 6, SRC_WRAM, SRC_WRAM, 1, 2, 7);
      begin
        @(negedge clk);
        run_product(2, a, 6, SRC_WRAM, SRC_WRAM, 7, 7, 8);
      end
    join
    check_follows(2, SERVICE_SLOT, "service producer");
    fork
      run_product(1, a, 6, SRC_WRAM, SRC_WRAM, 8, 8, 9);
      begin
        @(negedge clk);
        run_product(SERVICE_SLOT, a, 6, SRC_WRAM, SRC_WRAM, 9, 0, 10);
      end
    join
    check_follows(SERVICE_SLOT, 1, "service consumer");

    // A job and a service program accepted in one cycle: the job is older, so
    // the service program waits for the vector that the job writes. A third
    // program reads the service result.
    fork
      run_product(0, a, 6, SRC_WRAM, SRC_WRAM, 9, 10, 11);
      run_product(SERVICE_SLOT, a, 6, SRC_WRAM, SRC_WRAM, 11, 1, 12);
      begin
        @(negedge clk);
        run_product(2, a, 6, SRC_WRAM, SRC_WRAM, 12, 12, 13);
      end
    join
    check(start_cycle[0] == start_cycle[SERVICE_SLOT], "job and service accepted apart");
    check_follows(SERVICE_SLOT, 0, "accepted together");
    check_follows(2, SERVICE_SLOT, "after the service slot");
  endtask

  // raw service operations and their fence
  task automatic test_raw_service();
    int fences = 0;
    @(negedge clk);
    svc_op = '0;
    svc_op[LOP_KIND+:2] = LOP_KIND_NOP;
    svc_op[LOP_FENCE] = 1'b1;
    svc_op_valid = 1'b1;
    forever begin
      @(posedge clk);
      if (svc_op_ready) break;
    end
    @(negedge clk);
    svc_op_valid = 1'b0;
    repeat (40) begin
      @(posedge clk);
      if (svc_fence) fences++;
    end
    check(fences == 1, $sformatf("raw service fence pulsed %0d times", fences));
  endtask

  // fence events of the service slot
  longint service_short_first = -1;
  longint service_long_at = -1;
  int service_fences = 0;
  int raw_with_program = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (fence_valid && fence_slot == SERVICE_SLOT && service_short_first < 0)
        service_short_first = cycle;
      if (fence_long_valid && fence_long_slot == SERVICE_SLOT) service_long_at = cycle;
      if (svc_fence) service_fences++;
      if (svc_op_ready && svc_prg_valid && svc_prg_ready) raw_with_program++;
    end
  end

  // A raw operation with a long fence and a service program accepted in the
  // same cycle. The program's first short fence returns before the long one.
  task automatic test_service_overtake();
    int a = 1;
    longint raw_issue;
    new_key(2, a, 1'b0);
    fresh_operands(a, 2, 4, 2);
    service_short_first = -1;
    service_long_at = -1;
    service_fences = 0;
    raw_with_program = 0;
    @(negedge clk);
    svc_op = '0;
    svc_op[LOP_KIND+:2] = LOP_KIND_MAC;
    svc_op[LOP_CLEAR] = 1'b1;
    svc_op[LOP_LAST] = 1'b1;
    svc_op[LOP_FENCE] = 1'b1;
    svc_op[LOP_ALL_LANES] = 1'b1;
    svc_op[LOP_SEL_A+:2] = SEL_A_BUS;
    svc_op[LOP_SEL_B+:2] = SEL_B_ONE;
    svc_op[LOP_BUS+:32] = 32'd1;
    svc_op[LOP_MOD_BCAST] = 1'b1;
    svc_op[LOP_DST_WRAM] = 1'b1;
    svc_op[LOP_WD+:WADDR_W] = WADDR_W'(VEC_SETUP_BASE * VEC_WORDS);
    svc_op_valid = 1'b1;
    offered[SERVICE_SLOT] = product(SERVICE_SLOT, a, 2, SRC_WRAM, SRC_WRAM, 4, 5, 6);
    offer_taken[SERVICE_SLOT] = 1'b0;
    svc_prg_valid = 1'b1;
    svc_prg_desc = descriptor(offered[SERVICE_SLOT]);
    @(posedge clk);
    #1;
    raw_issue = cycle;
    @(negedge clk);
    svc_op_valid  = 1'b0;
    svc_prg_valid = 1'b0;
    check(raw_with_program == 1 && offer_taken[SERVICE_SLOT],
          "raw operation and service program not taken in one cycle");
    wait_done(SERVICE_SLOT);
    repeat (30) @(negedge clk);
    $display("service slot: raw long fence back at +%0d, program's first short fence at +%0d",
             service_long_at - raw_issue, service_short_first - raw_issue);
    check(service_short_first > 0 && service_short_first < service_long_at,
          "short fence of the service program did not overtake the raw long fence");
    check(service_long_at - raw_issue == pair.u_lanes.FENCE_LONG_LATENCY,
          "raw long fence at the wrong cycle");
    check(service_fences == 1, $sformatf("key setup fence pulsed %0d times", service_fences));
  endtask

  // Ladder steps: both products of a step read both results of the step
  // before, and products are offered in program order to any free job slot.
  task automatic ladder(int a, int bank, int steps, int first_vec);
    for (int n = 0; n < steps; n++) begin
      int from = first_vec + 2 * (n % 2);
      int to = first_vec + 2 * ((n + 1) % 2);
      start_product_any(a, bank, from, from + 1, to);
      start_product_any(a, bank, from + 1, from, to + 1);
    end
    wait_job_slots_free();
  endtask

  // back to back on one slot, and streams over two, three and four slots
  task automatic measure(int a);
    longint t0, t1;
    longint busy0;
    int products = 8;
    new_key(7, a, 1'b0);
    fresh_operands(a, 7, 16, 4);

    // one slot
    t0 = cycle;
    for (int i = 0; i < products; i++) run_product(0, a, 7, SRC_WRAM, SRC_WRAM, 16, 17, 18 + i % 2);
    t1 = cycle;
    $display("MEASURE class %0d: one slot, %0d products back to back, %0d cycles each", a,
             products, (t1 - t0) / products);

    // two slots, two independent products per step as in the ladder
    t0 = cycle;
    busy0 = busy_cycles;
    fork
      for (int i = 0; i < products; i++)
      run_product(0, a, 7, SRC_WRAM, SRC_WRAM, 16, 17, 20 + i % 2);
      for (int i = 0; i < products; i++)
      run_product(1, a, 7, SRC_WRAM, SRC_WRAM, 18, 19, 22 + i % 2);
    join
    t1 = cycle;
    $display("MEASURE class %0d: two slots, %0d products, %0d cycles per product, lanes busy %0d%%",
             a, 2 * products, (t1 - t0) / (2 * products), 100 * (busy_cycles - busy0) / (t1 - t0));
    $display("class %0d: issue cycles per product %0d", a, issue_count[0]);
    if (a == 2 && LANES == 32) begin
      check(issue_count[0] <= 296, $sformatf("issue cycles %0d above 296", issue_count[0]));
      check((t1 - t0) / (2 * products) <= 340, "two-slot product interval above 340 cycles");
    end

    // three slots, independent streams
    t0 = cycle;
    busy0 = busy_cycles;
    fork
      for (int i = 0; i < products; i++)
      run_product(0, a, 7, SRC_WRAM, SRC_WRAM, 16, 17, 24 + i % 2);
      for (int i = 0; i < products; i++)
      run_product(1, a, 7, SRC_WRAM, SRC_WRAM, 18, 19, 26 + i % 2);
      for (int i = 0; i < products; i++)
      run_product(2, a, 7, SRC_WRAM, SRC_WRAM, 20, 21, 28 + i % 2);
    join
    t1 = cycle;
    $display(
        "MEASURE class %0d: three slots, %0d products, %0d cycles per product, lanes busy %0d%%",
        a, 3 * products, (t1 - t0) / (3 * products), 100 * (busy_cycles - busy0) / (t1 - t0));

    // four independent streams share the three job slots, as the two ladders
    // of a CRT operation do
    if (a == 1) begin
      t0 = cycle;
      busy0 = busy_cycles;
      fork
        for (int i = 0; i < products; i++) run_product_any(a, 7, 16, 17, 24 + i % 2);
        for (int i = 0; i < products; i++) run_product_any(a, 7, 18, 19, 26 + i % 2);
        for (int i = 0; i < products; i++) run_product_any(a, 7, 20, 21, 28 + i % 2);
        for (int i = 0; i < products; i++) run_product_any(a, 7, 22, 23, 30 + i % 2);
      join
      t1 = cycle;
      $display(
          "MEASURE class %0d: four streams over three job slots, %0d products, %0d cycles per product, lanes busy %0d%%",
          a, 4 * products, (t1 - t0) / (4 * products), 100 * (busy_cycles - busy0) / (t1 - t0));
    end

    // ladder, two dependent products per step
    if (a == 2) begin
      int steps = 8;
      fresh_operands(a, 7, 0, 2);
      t0 = cycle;
      busy0 = busy_cycles;
      ladder(a, 7, steps, 0);
      t1 = cycle;
      $display(
          "MEASURE class %0d: ladder, %0d steps of two dependent products, %0d cycles per product, lanes busy %0d%%",
          a, steps, (t1 - t0) / (2 * steps), 100 * (busy_cycles - busy0) / (t1 - t0));
    end
  endtask

  // Fault injection. Each case forces an unused encoding for one cycle in the
  // middle of work, then checks the ending, and that the same unit then runs
  // normal work correctly. The cycle watchdogs catch a hang.
  logic [4:0] forced_step;

  task automatic force_step(int s);
    fault_forced[s] = 1'b1;
    case (s)
      0: force pair.u_seq.g_slot[0].u_slot.seq_state = forced_step;
      1: force pair.u_seq.g_slot[1].u_slot.seq_state = forced_step;
      default: force pair.u_seq.g_slot[2].u_slot.seq_state = forced_step;
    endcase
    @(posedge clk);
    #1;
    case (s)
      0: release pair.u_seq.g_slot[0].u_slot.seq_state;
      1: release pair.u_seq.g_slot[1].u_slot.seq_state;
      default: release pair.u_seq.g_slot[2].u_slot.seq_state;
    endcase
  endtask

  // waits until slot s is in step and has been granted there a number of
  // times, and returns at the falling edge
  task automatic wait_step(int s, int step, int grants);
    int waited = 0;
    while (slot_step[s] != 5'(step) || grants > 0) begin
      @(negedge clk);
      if (slot_step[s] == 5'(step) && pair.u_seq.slot_grant[s] && grants > 0) grants--;
      waited++;
      if (waited > DoneLimit) $fatal(1, "slot %0d never reached step %0d", s, step);
    end
  endtask

  // A program on slot s faulted at a step, next to a normal product on
  // another slot. A normal product follows on s at once, while results of the
  // faulted program may still be on their way.
  task automatic step_fault(program_t p, int step, int grants, int encoding);
    int s = p.slot;
    int neighbour = (s + 1) % JOB_SLOTS;
    forced_step = 5'(encoding);
    fork
      begin
        run_program(p);
        check(!fault_forced[s], $sformatf("slot %0d: no faulted done", s));
        run_product(s, p.a, p.bank, SRC_WRAM, SRC_WRAM, 24, 25, 29 + s);
      end
      begin
        wait_step(s, step, grants);
        force_step(s);
      end
      run_product(neighbour, p.a, p.bank, SRC_WRAM, SRC_WRAM, 24, 25, 26 + neighbour);
    join
  endtask

  // key setup's copy with its state forced to the unused encoding
  int copy_writes = 0;
  int copy_watch = -1;
  always @(posedge clk)
    if (rst_n && pair.u_seq.u_redundant.rs_write_enable &&
        int'(pair.u_seq.u_redundant.rs_write_address) == copy_watch)
      copy_writes <= copy_writes + 1;

  task automatic copy_fault(int destination, int source, int held);
    int waited = 0;
    int writes;
    rs_write(destination, ~rs_read(source));
    copy_watch = destination;
    writes = copy_writes;
    fork
      rs_copy(destination, source);
      begin
        while (pair.u_seq.u_redundant.copy_state != 2'(held ? 2 : 1)) begin
          @(negedge clk);
          waited++;
          if (waited > DoneLimit) $fatal(1, "copy never reached its step");
        end
        force pair.u_seq.u_redundant.copy_state = 2'd3;
        @(posedge clk);
        #1;
        release pair.u_seq.u_redundant.copy_state;
      end
    join
    @(negedge clk);
    check(rs_read(destination) == rs_read(source), $sformatf(
          "copy faulted in step %0d: word %h, source %h", held ? 2 : 1, rs_read(destination),
          rs_read(source)));
    check(copy_writes - writes == 1, $sformatf(
          "copy faulted in step %0d wrote %0d times", held ? 2 : 1, copy_writes - writes));
    copy_watch = -1;
  endtask

  task automatic test_faults();
    int a = CLASSES > 1 ? 2 : 1;
    int bank = 1;
    int first = RS_BANK_BASE + bank * BANK_SCALARS + BS_Q;
    program_t p;
    new_key(bank, a, 1'b0);
    load_inverses(bank, a);
    fresh_operands(a, bank, 16, 4);
    fresh_operands(a, bank, 24, 2);

    // program steps: at the start, in the middle of the split and with tree
    // results in flight, waiting for q, at the end, in the second term of
    // PRODUCT2 and in VERIFY
    step_fault(product(0, a, bank, SRC_WRAM, SRC_WRAM, 16, 17, 20), S_HL, 1, 21);
    step_fault(product(2, a, bank, SRC_WRAM, SRC_WRAM, 17, 16, 23), S_E1M, 1, 25);
    step_fault(product(1, a, bank, SRC_WRAM, SRC_BANK, 18, 0, 21), S_E1O, 0, 22);
    step_fault(product(2, a, bank, SRC_WRAM, SRC_WRAM, 16, 18, 22), S_E2O, 0, 23);
    step_fault(product(0, a, bank, SRC_WRAM, SRC_WRAM, 17, 19, 23), S_ZQ, 0, 31);
    step_fault(product(1, a, bank, SRC_WRAM, SRC_WRAM, 19, 17, 20), S_ZT, 0, 27);
    step_fault(product(2, a, bank, SRC_WRAM, SRC_WRAM, 16, 16, 21), S_XB, 0, 24);
    step_fault(plus(product(0, a, bank, SRC_WRAM, SRC_WRAM, 17, 18, 22), 19, SRC_WRAM, 0, 16),
               S_H2R, 1, 29);
    step_fault(verify_program(1, a, bank, 16, 17, 23), S_VB, 0, 30);

    // key setup's copy, faulted while it reads and while it holds the word,
    // then a normal copy and products
    copy_fault(first, 16, 0);
    copy_fault(first + 1, RS_BANK_BASE + bank * BANK_SCALARS + BS_N, 1);
    fork
      run_product(0, a, bank, SRC_WRAM, SRC_WRAM, 16, 17, 20);
      copy_fault(first + 2, 18, 1);
    join
    rs_copy(first + 3, 19);
    @(negedge clk);
    check(rs_read(first + 3) == vector_now(19) [31:0], "copy after the faulted copies");
    run_product(1, a, bank, SRC_WRAM, SRC_WRAM, 20, 18, 21);
    run_product(2, a, bank, SRC_WRAM, SRC_WRAM, 21, 20, 22);
  endtask

  initial begin
    int seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("seed %0d, first draw %h", seed, $urandom);
    for (int s = 0; s <= SLOTS; s++) read_go[s] = 1'b0;
    for (int v = 0; v < NVEC; v++) vector_version[v] = NoVersion;
    for (int s = 0; s < SLOTS; s++) last_short_fence[s] = 0;
    for (int a = 1; a <= CLASSES; a++) tree_after_fence[a] = 0;
    build_class_constants();
    build_cram_image();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cram_load = 1'b1;
    @(negedge clk);
    #1;
    cram_load = 1'b0;
    repeat (2) @(negedge clk);

    if ($test$plusargs("FAULT_INJECT")) begin
      test_faults();
      repeat (50) @(negedge clk);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "sequencer fault test failed");
      $finish;
    end

    test_classes();
    test_sources();
    test_interleaved();
    test_hazards();
    test_product2();
    test_verify();
    test_copy();
    test_hazards2();
    test_random();
    test_raw_service();
    test_service_overtake();
    test_reset();
    for (int a = 1; a <= CLASSES && a <= 4; a++) measure(a);

    repeat (50) @(negedge clk);
    check(fence_gap_early == 0, "operations issued before their fences allowed");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sequencer unit test failed");
    $finish;
  end

  initial begin
    #200ms;
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "sequencer unit test timed out");
  end

endmodule
