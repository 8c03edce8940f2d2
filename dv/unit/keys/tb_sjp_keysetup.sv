// Unit testbench of key setup with the key store, the sequencer and the lane array.
`timescale 1ns / 1ps

module tb_sjp_keysetup;
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;
  parameter SEED = 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  `include "sjp_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WIDE = 4352;
  typedef bit [WIDE-1:0] wide_t;
  localparam longint TWO32 = 64'h1_0000_0000;
  localparam int KEY_BITS = 1024;
  localparam int KEY_WORDS = KEY_BITS / 64;
  localparam longint BLOB_GOOD = 64'h1000;
  localparam longint BLOB_BAD_R2 = 64'h3000;
  localparam longint BLOB_BAD_TYPE = 64'h5000;
  localparam longint BLOB_EVEN_N = 64'h7000;
  localparam longint BLOB_BUS_ERROR = 64'h9000;
  localparam longint BLOB_RELOAD = 64'hb000;
  localparam longint BLOB_LARGE = 64'h20f80;

  // clock and reset
  logic clk = 1'b0;
  // Reset falls just after time 0, so the asynchronous reset sees an edge
  // and clears every register from its random initial value at once.
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  always #5 clk = !clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ------------------------------------------------------------------
  // units
  wire ready;
  logic load_valid = 1'b0;
  logic [CTX_W-1:0] load_ctx = '0;
  logic [BANK_W-1:0] load_bank = '0;
  logic [31:0] load_addr = '0;
  wire load_ready;
  wire load_done;
  wire [2:0] load_status;
  wire [WORDS_W-1:0] load_words;
  wire [CLASS_W-1:0] load_class;
  wire [6:0] load_ebits;
  wire [63:0] load_e;
  wire load_private;
  logic load_abort = 1'b0;
  logic zero_valid = 1'b0;
  logic [BANK_W-1:0] zero_bank = '0;
  wire zero_ready;
  wire zero_done;
  logic wipe_valid = 1'b0;
  logic [CTX_W-1:0] wipe_ctx = '0;
  wire wipe_ready;
  wire wipe_done;
  wire [JOB_SLOTS-1:0] job_hold_request;
  logic [JOB_SLOTS-1:0] job_hold_grant = '0;
  wire [SLOTS-1:0] slot_scrub;

  wire svc_prg_valid;
  wire [PRG_W-1:0] svc_prg_desc;
  wire svc_prg_ready;
  wire svc_prg_done;
  wire svc_prg_fail;
  wire svc_op_valid;
  wire [LOP_W-1:0] svc_op;
  wire svc_op_ready;
  wire svc_fence;
  wire ks_rs_valid;
  wire [RS_W-1:0] ks_rs_addr;
  wire [31:0] ks_rs_data;
  wire ks_rs_copy;
  wire [RS_W-1:0] ks_rs_src;
  wire ks_rs_ready;
  wire [SLOTS-1:0] check_fail;

  wire fc_req_valid;
  wire fc_req_src_ks;
  wire [31:0] fc_req_src;
  wire [WORDS_W-1:0] fc_req_words;
  wire [CLASS_W-1:0] fc_req_class;
  wire [VEC_W-1:0] fc_req_vec;
  wire [RS_W-1:0] fc_req_rs;
  wire fc_req_cmp;
  wire [KS_ADDR_W-1:0] fc_req_cmp_addr;
  wire fc_req_ready;
  wire fc_done;
  wire fc_below;
  wire fc_bus_error;

  wire [2:0] ks_req_valid;
  wire [2:0] ks_req_write;
  wire [3*KS_ADDR_W-1:0] ks_req_addr;
  wire [3*64-1:0] ks_req_wdata;
  wire [2:0] ks_req_ready;
  wire [2:0] ks_rsp_valid;
  wire [3*64-1:0] ks_rsp_data;
  wire setup_ks_valid;
  wire setup_ks_write;
  wire [KS_ADDR_W-1:0] setup_ks_addr;
  wire [63:0] setup_ks_wdata;
  logic probe_ks_valid = 1'b0;
  logic [KS_ADDR_W-1:0] probe_ks_addr = '0;

  wire rd_req_valid;
  wire [31:0] rd_req_addr;
  wire [WORDS_W:0] rd_req_words;
  wire rd_req_ready;
  wire rd_data_valid;
  wire [63:0] rd_data;
  wire rd_data_last;
  wire rd_data_error;
  wire rd_data_ready;

  wire fc_rs_valid;
  wire [RS_W-1:0] fc_rs_addr;
  wire [31:0] fc_rs_data;
  wire fc_rs_ready;
  wire [LANES-1:0] fc_wr_valid;
  wire [LANES*WADDR_W-1:0] fc_wr_addr;
  wire [LANES*32-1:0] fc_wr_data;
  wire [LANES-1:0] fc_wr_ready;

  logic [JOB_SLOTS-1:0] job_prg_valid = '0;
  logic [JOB_SLOTS*PRG_W-1:0] job_prg_desc = '0;
  wire [JOB_SLOTS-1:0] job_prg_ready;
  wire [JOB_SLOTS-1:0] job_prg_done;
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
  wire rc_rd_ready;
  wire rc_rd_data_valid;
  wire [LANES*32-1:0] rc_rd_data;

  sjp_keysetup #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .load_valid(load_valid),
      .load_ctx(load_ctx),
      .load_bank(load_bank),
      .load_addr(load_addr),
      .load_ready(load_ready),
      .load_done(load_done),
      .load_status(load_status),
      .load_words(load_words),
      .load_class(load_class),
      .load_ebits(load_ebits),
      .load_e(load_e),
      .load_private(load_private),
      .load_abort(load_abort),
      .zero_valid(zero_valid),
      .zero_bank(zero_bank),
      .zero_ready(zero_ready),
      .zero_done(zero_done),
      .wipe_valid(wipe_valid),
      .wipe_ctx(wipe_ctx),
      .wipe_ready(wipe_ready),
      .wipe_done(wipe_done),
      .job_hold_request(job_hold_request),
      .job_hold_grant(job_hold_grant),
      .slot_scrub(slot_scrub),
      .svc_prg_valid(svc_prg_valid),
      .svc_prg_desc(svc_prg_desc),
      .svc_prg_ready(svc_prg_ready),
      .svc_prg_done(svc_prg_done),
      .svc_prg_fail(svc_prg_fail),
      .svc_op_valid(svc_op_valid),
      .svc_op(svc_op),
      .svc_op_ready(svc_op_ready),
      .svc_fence(svc_fence),
      .ks_rs_valid(ks_rs_valid),
      .ks_rs_addr(ks_rs_addr),
      .ks_rs_data(ks_rs_data),
      .ks_rs_copy(ks_rs_copy),
      .ks_rs_src(ks_rs_src),
      .ks_rs_ready(ks_rs_ready),
      .check_fail(check_fail[SERVICE_SLOT]),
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
      .ks_req_valid(setup_ks_valid),
      .ks_req_write(setup_ks_write),
      .ks_req_addr(setup_ks_addr),
      .ks_req_wdata(setup_ks_wdata),
      .ks_req_ready(ks_req_ready[0]),
      .rd_req_valid(rd_req_valid),
      .rd_req_addr(rd_req_addr),
      .rd_req_words(rd_req_words),
      .rd_req_ready(rd_req_ready),
      .rd_data_valid(rd_data_valid),
      .rd_data(rd_data),
      .rd_data_last(rd_data_last),
      .rd_data_error(rd_data_error),
      .rd_data_ready(rd_data_ready)
  );

  // client 1 is the forward converter, client 2 probes the read path
  wire converter_ks_valid;
  wire converter_ks_write;
  wire [KS_ADDR_W-1:0] converter_ks_addr;
  wire [63:0] converter_ks_wdata;
  assign ks_req_valid = {probe_ks_valid, converter_ks_valid, setup_ks_valid};
  assign ks_req_write = {1'b0, converter_ks_write, setup_ks_write};
  assign ks_req_addr  = {probe_ks_addr, converter_ks_addr, setup_ks_addr};
  assign ks_req_wdata = {64'd0, converter_ks_wdata, setup_ks_wdata};

  sjp_keystore #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) dut_store (
      .clk(clk),
      .rst_n(rst_n),
      .ks_req_valid(ks_req_valid),
      .ks_req_write(ks_req_write),
      .ks_req_addr(ks_req_addr),
      .ks_req_wdata(ks_req_wdata),
      .ks_req_ready(ks_req_ready),
      .ks_rsp_valid(ks_rsp_valid),
      .ks_rsp_data(ks_rsp_data)
  );

  sjp_seq #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) dut_seq (
      .clk(clk),
      .rst_n(rst_n),
      .job_prg_valid(job_prg_valid),
      .job_prg_desc(job_prg_desc),
      .job_prg_ready(job_prg_ready),
      .job_prg_done(job_prg_done),
      .job_prg_fail(),
      .svc_prg_valid(svc_prg_valid),
      .svc_prg_desc(svc_prg_desc),
      .svc_prg_ready(svc_prg_ready),
      .svc_prg_done(svc_prg_done),
      .svc_prg_fail(svc_prg_fail),
      .svc_op_valid(svc_op_valid),
      .svc_op(svc_op),
      .svc_op_ready(svc_op_ready),
      .svc_fence(svc_fence),
      .slot_scrub(slot_scrub),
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
      .check_fail(check_fail),
      .fc_rs_valid(fc_rs_valid),
      .fc_rs_addr(fc_rs_addr),
      .fc_rs_data(fc_rs_data),
      .fc_rs_ready(fc_rs_ready),
      .ks_rs_valid(ks_rs_valid),
      .ks_rs_addr(ks_rs_addr),
      .ks_rs_data(ks_rs_data),
      .ks_rs_copy(ks_rs_copy),
      .ks_rs_src(ks_rs_src),
      .ks_rs_ready(ks_rs_ready)
  );

  sjp_lane_array #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) dut_lanes (
      .clk(clk),
      .rst_n(rst_n),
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
      .check_fail(check_fail),
      .fc_wr_valid(fc_wr_valid),
      .fc_wr_addr(fc_wr_addr),
      .fc_wr_data(fc_wr_data),
      .fc_wr_ready(fc_wr_ready),
      .rc_rd_valid(1'b0),
      .rc_rd_addr({WADDR_W{1'b0}}),
      .rc_rd_ready(rc_rd_ready),
      .rc_rd_data_valid(rc_rd_data_valid),
      .rc_rd_data(rc_rd_data)
  );

  // ------------------------------------------------------------------
  // results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 40) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // ------------------------------------------------------------------
  // channel arithmetic
  function automatic longint channel_modulus(int index);
    return TWO32 - longint'(sjp_modulus_c(9'(index)));
  endfunction

  function automatic longint left_modulus(int i);
    return channel_modulus(2 * i);
  endfunction

  function automatic longint right_modulus(int j);
    return channel_modulus(2 * j + 1);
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

  function automatic bit same_residue(bit [31:0] word, longint expected, longint m);
    return (longint'(word) % m) == expected;
  endfunction

  // The simulator multiplies and divides at most 4,096 bits, so the wide
  // arithmetic below works word by word or bit by bit.
  function automatic longint wide_mod(wide_t value, longint m);
    bit [63:0] r = 0;
    for (int w = WIDE / 32 - 1; w >= 0; w--) r = ((r << 32) | 64'(value[w*32+:32])) % 64'(m);
    return longint'(r);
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

  function automatic longint gcd(longint a, longint b);
    while (b != 0) begin
      longint t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  // ------------------------------------------------------------------
  // backdoor views of the RAMs
  bit [31:0] cram_image[LANES][CRAM_DEPTH];
  bit cram_snap = 1'b0;

  genvar lane_g;
  generate
    for (lane_g = 0; lane_g < LANES; lane_g = lane_g + 1) begin : g_backdoor
      always @(negedge clk) begin
        if (cram_snap) begin
          for (int a = 0; a < CRAM_DEPTH; a++)
          cram_image[lane_g][a] = dut_lanes.g_lane[lane_g].u_lane.u_cram.g_model.ram_array[a];
        end
      end
    end
  endgenerate

  // working RAM, both copies of every lane
  bit [31:0] wram_image[LANES][2][WRAM_DEPTH];
  bit wram_snap = 1'b0;

  generate
    for (lane_g = 0; lane_g < LANES; lane_g = lane_g + 1) begin : g_wram_backdoor
      always @(negedge clk) begin
        if (wram_snap) begin
          for (int a = 0; a < WRAM_DEPTH; a++) begin
            wram_image[lane_g][0][a] = dut_lanes.g_lane[lane_g].u_lane.u_wram.u_copy0.g_model.ram_array[a];
            wram_image[lane_g][1][a] = dut_lanes.g_lane[lane_g].u_lane.u_wram.u_copy1.g_model.ram_array[a];
          end
        end
      end
    end
  endgenerate

  task automatic snap_wram();
    @(posedge clk);
    wram_snap = 1'b1;
    @(negedge clk);
    #1;
    wram_snap = 1'b0;
  endtask

  // Every working RAM word in [first, last] of every lane, and every
  // redundant-store entry in [rs_first, rs_last], must be zero.
  task automatic check_wram_zero(string what, int first, int last, int rs_first = 0,
                                 int rs_last = -1);
    int bad = 0;
    snap_wram();
    for (int l = 0; l < LANES; l++)
      for (int copy = 0; copy < 2; copy++)
        for (int a = first; a <= last; a++) if (wram_image[l][copy][a] != 0) bad++;
    for (int r = rs_first; r <= rs_last; r++) if (rs_word(r) != 0) bad++;
    check(bad == 0, $sformatf("%s: %0d working words not zero", what, bad));
  endtask

  // after a load: the setup vectors, the service slot's temporaries and
  // the m_r words of its script
  task automatic check_setup_wiped(string what);
    check_wram_zero({what, ", setup vectors"},
                    (VEC_SLOT_BASE + SERVICE_SLOT * SLOT_VECS) * VEC_WORDS, NVEC * VEC_WORDS - 1,
                    VEC_SETUP_BASE, NVEC - 1);
    check(
        dut_seq.u_redundant.g_slot[SERVICE_SLOT].rc_h == 0 &&
          dut_seq.u_redundant.g_slot[SERVICE_SLOT].rc_z == 0 &&
          dut_seq.u_redundant.g_slot[SERVICE_SLOT].rc_n == 0,
        {what, ": m_r words of the service slot not cleared"});
  endtask

  task automatic snap_cram();
    @(posedge clk);
    cram_snap = 1'b1;
    @(negedge clk);
    #1;
    cram_snap = 1'b0;
  endtask

  function automatic bit [63:0] ks_word(int address);
    return dut_store.u_ram.g_model.ram_array[address];
  endfunction

  function automatic bit [31:0] rs_word(int address);
    return dut_seq.u_redundant.u_store.g_model.ram_array[address];
  endfunction

  // ------------------------------------------------------------------
  // memory behind the AXI read client
  bit [63:0] memory[longint];
  longint error_low = -1;
  longint error_high = -1;

`ifdef KEYS_STANDIN
  logic model_rd_req_ready = 1'b0;
  logic model_rd_data_valid = 1'b0;
  logic [63:0] model_rd_data = '0;
  logic model_rd_data_last = 1'b0;
  logic model_rd_data_error = 1'b0;
  logic model_fc_req_ready = 1'b0;
  logic model_fc_done = 1'b0;
  logic model_fc_below = 1'b0;
  logic model_fc_rs_valid = 1'b0;
  logic [RS_W-1:0] model_fc_rs_addr = '0;
  logic [31:0] model_fc_rs_data = '0;
  logic [LANES-1:0] model_fc_wr_valid = '0;
  logic [LANES*WADDR_W-1:0] model_fc_wr_addr = '0;
  logic [LANES*32-1:0] model_fc_wr_data = '0;
  assign rd_req_ready = model_rd_req_ready;
  assign rd_data_valid = model_rd_data_valid;
  assign rd_data = model_rd_data;
  assign rd_data_last = model_rd_data_last;
  assign rd_data_error = model_rd_data_error;
  assign fc_req_ready = model_fc_req_ready;
  assign fc_done = model_fc_done;
  assign fc_below = model_fc_below;
  assign fc_bus_error = 1'b0;
  assign fc_rs_valid = model_fc_rs_valid;
  assign fc_rs_addr = model_fc_rs_addr;
  assign fc_rs_data = model_fc_rs_data;
  assign fc_wr_valid = model_fc_wr_valid;
  assign fc_wr_addr = model_fc_wr_addr;
  assign fc_wr_data = model_fc_wr_data;
  assign converter_ks_valid = 1'b0;
  assign converter_ks_write = 1'b0;
  assign converter_ks_addr = '0;
  assign converter_ks_wdata = '0;

  // Models drive and sample in the middle of the cycle, so a handshake is
  // seen exactly as the design sees it at the next rising edge.
  initial begin : axi_read_model
    longint address;
    int words;
    forever begin
      @(negedge clk);
      if (!(rst_n && rd_req_valid)) continue;
      model_rd_req_ready = 1'b1;
      address = longint'(rd_req_addr);
      words = int'(rd_req_words);
      if ($test$plusargs("trace"))
        $display("%0d read %h words %0d known %0d", cycle, address, words, memory.num());
      @(negedge clk);
      model_rd_req_ready = 1'b0;
      for (int beat = 0; beat < words; beat++) begin
        automatic longint beat_address = address + 8 * beat;
        bit taken;
        repeat ($urandom_range(0, 2)) @(negedge clk);
        model_rd_data_valid = 1'b1;
        model_rd_data = memory.exists(beat_address) ? memory[beat_address] :
            64'hdead_beef_0bad_f00d;
        model_rd_data_last = (beat == words - 1);
        model_rd_data_error = (beat_address >= error_low) && (beat_address <= error_high);
        do begin
          #1;
          taken = rd_data_ready;
          @(negedge clk);
        end while (!taken);
        model_rd_data_valid = 1'b0;
        model_rd_data_last  = 1'b0;
        model_rd_data_error = 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // forward converter port 1: residues of a key store operand in every
  // channel of the class, written through the lanes' converter ports
  int conversions = 0;

  initial begin : converter_model
    forever begin
      int words;
      int a;
      int vector;
      wide_t value;
      wide_t compare;
      @(negedge clk);
      if (!(rst_n && fc_req_valid)) continue;
      model_fc_req_ready = 1'b1;
      words = int'(fc_req_words);
      a = int'(fc_req_class);
      vector = int'(fc_req_vec);
      value = '0;
      compare = '0;
      for (int w = 0; w < words; w++) begin
        value[w*64+:64]   = ks_word(int'(fc_req_src) + w);
        compare[w*64+:64] = ks_word(int'(fc_req_cmp_addr) + w);
      end
      model_fc_rs_addr = fc_req_rs;
      @(negedge clk);
      model_fc_req_ready = 1'b0;
      conversions++;
      repeat (20) @(negedge clk);

      for (int base = 0; base < 2; base++) begin
        for (int r = 0; r <= a; r++) begin
          automatic logic [LANES-1:0] pending = '0;
          for (int l = 0; l < LANES; l++) begin
            if (r < a || l == 0) begin
              pending[l] = 1'b1;
              model_fc_wr_addr[l*WADDR_W+:WADDR_W] = WADDR_W'(vector * VEC_WORDS + base * ROWS + r);
              model_fc_wr_data[l*32+:32] =
                  32'(wide_mod(value, channel_modulus(2 * (l + LANES * r) + base)));
            end
          end
          while (pending != '0) begin
            model_fc_wr_valid = pending;
            #1;
            pending = pending & ~fc_wr_ready;
            @(negedge clk);
          end
          model_fc_wr_valid = '0;
        end
      end

      begin
        bit taken;
        model_fc_rs_valid = 1'b1;
        model_fc_rs_data  = value[31:0];
        do begin
          #1;
          taken = fc_rs_ready;
          @(negedge clk);
        end while (!taken);
        model_fc_rs_valid = 1'b0;
      end

      model_fc_done  = 1'b1;
      model_fc_below = (value < compare);
      @(negedge clk);
      model_fc_done  = 1'b0;
      model_fc_below = 1'b0;
    end
  end

`else
  // forward converter, port 1 serves key setup
  int conversions = 0;
  wire [1:0] converter_req_ready;
  wire [1:0] converter_done;
  wire [1:0] converter_below;
  wire [1:0] converter_bus_error;
  wire converter_rd_req_valid;
  wire [31:0] converter_rd_req_addr;
  wire [WORDS_W:0] converter_rd_req_words;
  wire [1:0] master_rd_req_ready;
  wire [1:0] master_rd_data_valid;
  wire converter_rd_data_ready;
  wire [63:0] master_rd_data;
  wire master_rd_data_last;
  wire master_rd_data_error;

  always @(posedge clk) if (fc_req_valid && fc_req_ready) conversions <= conversions + 1;

  sjp_fwdconv #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) dut_converter (
      .clk(clk),
      .rst_n(rst_n),
      .fc_req_valid({fc_req_valid, 1'b0}),
      .fc_req_src_ks({fc_req_src_ks, 1'b0}),
      .fc_req_src({fc_req_src, 32'd0}),
      .fc_req_words({fc_req_words, {WORDS_W{1'b0}}}),
      .fc_req_class({fc_req_class, {CLASS_W{1'b0}}}),
      .fc_req_vec({fc_req_vec, {VEC_W{1'b0}}}),
      .fc_req_rs({fc_req_rs, {RS_W{1'b0}}}),
      .fc_req_cmp({fc_req_cmp, 1'b0}),
      .fc_req_cmp_addr({fc_req_cmp_addr, {KS_ADDR_W{1'b0}}}),
      .fc_req_clear(2'b00),
      .fc_req_ready(converter_req_ready),
      .fc_done(converter_done),
      .fc_below(converter_below),
      .fc_bus_error(converter_bus_error),
      .fc_rd_req_valid(converter_rd_req_valid),
      .fc_rd_req_addr(converter_rd_req_addr),
      .fc_rd_req_words(converter_rd_req_words),
      .fc_rd_req_ready(master_rd_req_ready[0]),
      .fc_rd_data_valid(master_rd_data_valid[0]),
      .fc_rd_data(master_rd_data),
      .fc_rd_data_last(master_rd_data_last),
      .fc_rd_data_error(master_rd_data_error),
      .fc_rd_data_ready(converter_rd_data_ready),
      .fc_ks_req_valid(converter_ks_valid),
      .fc_ks_req_write(converter_ks_write),
      .fc_ks_req_addr(converter_ks_addr),
      .fc_ks_req_wdata(converter_ks_wdata),
      .fc_ks_req_ready(ks_req_ready[1]),
      .fc_ks_rsp_valid(ks_rsp_valid[1]),
      .fc_ks_rsp_data(ks_rsp_data[64+:64]),
      .fc_wr_valid(fc_wr_valid),
      .fc_wr_addr(fc_wr_addr),
      .fc_wr_data(fc_wr_data),
      .fc_wr_ready(fc_wr_ready),
      .fc_rs_valid(fc_rs_valid),
      .fc_rs_addr(fc_rs_addr),
      .fc_rs_data(fc_rs_data),
      .fc_rs_ready(fc_rs_ready)
  );

  assign fc_req_ready = converter_req_ready[1];
  assign fc_done = converter_done[1];
  assign fc_below = converter_below[1];
  assign fc_bus_error = converter_bus_error[1];

  // AXI master, read client 1 serves key setup
  logic m_axi_arready = 1'b0;
  logic [63:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;
  logic m_axi_rvalid = 1'b0;
  wire [31:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire m_axi_arvalid;
  wire m_axi_rready;

  sjp_axi_master #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) dut_master (
      .clk(clk),
      .rst_n(rst_n),
      .rd_req_valid({rd_req_valid, converter_rd_req_valid}),
      .rd_req_ready(master_rd_req_ready),
      .rd_req_addr({rd_req_addr, converter_rd_req_addr}),
      .rd_req_words({rd_req_words, converter_rd_req_words}),
      .rd_data_valid(master_rd_data_valid),
      .rd_data_ready({rd_data_ready, converter_rd_data_ready}),
      .rd_data(master_rd_data),
      .rd_data_last(master_rd_data_last),
      .rd_data_error(master_rd_data_error),
      .wr_req_valid(1'b0),
      .wr_req_ready(),
      .wr_req_addr(32'd0),
      .wr_req_words({(WORDS_W + 1) {1'b0}}),
      .wr_data_valid(1'b0),
      .wr_data_ready(),
      .wr_data(64'd0),
      .wr_data_strobe_off(1'b0),
      .wr_done(),
      .wr_error(),
      .m_axi_awaddr(),
      .m_axi_awlen(),
      .m_axi_awsize(),
      .m_axi_awburst(),
      .m_axi_awcache(),
      .m_axi_awprot(),
      .m_axi_awvalid(),
      .m_axi_awready(1'b0),
      .m_axi_wdata(),
      .m_axi_wstrb(),
      .m_axi_wlast(),
      .m_axi_wvalid(),
      .m_axi_wready(1'b0),
      .m_axi_bresp(2'b00),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(),
      .m_axi_arburst(),
      .m_axi_arcache(),
      .m_axi_arprot(),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

  assign rd_req_ready = master_rd_req_ready[1];
  assign rd_data_valid = master_rd_data_valid[1];
  assign rd_data = master_rd_data;
  assign rd_data_last = master_rd_data_last;
  assign rd_data_error = master_rd_data_error;

  // memory slave: address handshakes queue up, bursts return in order
  longint burst_address[$];
  int burst_beats[$];

  initial begin : axi_address_model
    forever begin
      @(negedge clk);
      m_axi_arready = rst_n && ($urandom_range(0, 3) != 0);
      #1;
      if (m_axi_arvalid && m_axi_arready) begin
        burst_address.push_back(longint'(m_axi_araddr));
        burst_beats.push_back(int'(m_axi_arlen) + 1);
      end
    end
  end

  initial begin : axi_data_model
    forever begin
      longint address;
      int beats;
      @(negedge clk);
      if (burst_address.size() == 0) continue;
      address = burst_address.pop_front();
      beats   = burst_beats.pop_front();
      for (int beat = 0; beat < beats; beat++) begin
        automatic longint beat_address = address + 8 * beat;
        bit taken;
        repeat ($urandom_range(0, 1)) @(negedge clk);
        m_axi_rvalid = 1'b1;
        m_axi_rdata = memory.exists(beat_address) ? memory[beat_address] : 64'hdead_beef_0bad_f00d;
        m_axi_rlast = (beat == beats - 1);
        m_axi_rresp = ((beat_address >= error_low) && (beat_address <= error_high)) ? 2'b10 : 2'b00;
        do begin
          #1;
          taken = m_axi_rready;
          @(negedge clk);
        end while (!taken);
        m_axi_rvalid = 1'b0;
        m_axi_rlast  = 1'b0;
      end
    end
  end
`endif

  // ------------------------------------------------------------------
  // Cycle watchdogs. The table build takes about 60,000 cycles in either build.
  // A public load needs at most about 6,300 cycles, but a 2,048-bit private
  // load in the small build takes about 17,000 alone and more beside jobs, so
  // we allow 100,000. This also covers a zeroize and a product that waits
  // behind a load.
  localparam int TableLimit = 250_000;
  localparam int LoadLimit = 100_000;
  localparam int ProbeLimit = 100;

  // ------------------------------------------------------------------
  // products on every job slot, to load the lanes while a key loads
  bit jobs_on = 1'b0;
  int jobs_done = 0;
  int job_vector_base = 0;

  function automatic bit [PRG_W-1:0] job_descriptor(int slot);
    bit [PRG_W-1:0] d = '0;
    d[PRG_KIND+:2] = PRG_PRODUCT;
    d[PRG_CLASS+:CLASS_W] = CLASS_W'(key_class);
    d[PRG_BANK+:BANK_W] = BANK_W'(3);
    d[PRG_X_SRC+:2] = SRC_ONE;
    d[PRG_Y_SRC+:2] = SRC_ONE;
    d[PRG_Z+:VEC_W] = VEC_W'(job_vector_base + slot);
    return d;
  endfunction

  // wipe ops the sequencer takes in the cycle a program of the load ends
  int wipe_at_program_end = 0;
  always @(posedge clk)
    if (dut.svc_op_valid && dut.svc_op_ready && dut.issuer == 2'd2 &&
        dut.load_engine.prg_pending && dut.svc_prg_done)
      wipe_at_program_end <= wipe_at_program_end + 1;

  // Lane arbiter stand-in for the wipe's hold: a slot is held only once its
  // product is done, and takes no product while it is asked for or held.
  logic [JOB_SLOTS-1:0] job_in_use = '0;
  always @(posedge clk) begin
    job_in_use <= (job_in_use & ~job_prg_done) | (job_prg_valid & job_prg_ready);
    job_hold_grant <= job_hold_request & (job_hold_grant | ~(job_prg_valid | job_in_use));
  end

  for (genvar slot_g = 0; slot_g < JOB_SLOTS; slot_g++) begin : g_jobs
    initial begin
      forever begin
        bit taken;
        int waited;
        @(negedge clk);
        if (!jobs_on || job_hold_request[slot_g] || job_hold_grant[slot_g]) continue;
        waited = 0;
        job_prg_desc[slot_g*PRG_W+:PRG_W] = job_descriptor(slot_g);
        job_prg_valid[slot_g] = 1'b1;
        do begin
          #1;
          taken = job_prg_ready[slot_g];
          @(negedge clk);
          waited++;
          if (waited > LoadLimit) $fatal(1, "slot %0d: product not accepted", slot_g);
        end while (!taken);
        job_prg_valid[slot_g] = 1'b0;
        while (!job_prg_done[slot_g]) begin
          @(negedge clk);
          waited++;
          if (waited > LoadLimit) $fatal(1, "slot %0d: product not done", slot_g);
        end
        jobs_done++;
      end
    end
  end

  // ------------------------------------------------------------------
  // table check
  task automatic check_tables();
    int bad_mat = 0, bad_split = 0, bad_class = 0, bad_zero = 0;
    snap_cram();
    for (int l = 0; l < LANES; l++) begin
      for (int t = 0; t < CLASSES; t++) begin
        longint target_right = right_modulus(l + LANES * t);
        longint target_left = left_modulus(l + LANES * t);
        for (int i = 0; i < K_MAX; i++) begin
          longint m1 = mod_inverse(left_modulus(i) % target_right, target_right);
          longint m2 = mod_inverse(right_modulus(i) % target_left, target_left);
          if (!same_residue(cram_image[l][CRAM_MAT1+t*K_MAX+i], m1, target_right)) bad_mat++;
          if (!same_residue(cram_image[l][CRAM_MAT2+t*K_MAX+i], m2, target_left)) bad_mat++;
        end
      end
      for (int d = 0; d < 2; d++) begin
        for (int u = 0; u <= CLASSES; u++) begin
          for (int r = 0; r < ROWS; r++) begin
            int channel = l + LANES * r;
            longint target;
            longint own;
            longint expected;
            bit [31:0] word = cram_image[l][CRAM_SPLIT+(d*(CLASSES+1)+u)*ROWS+r];
            if (channel >= K_MAX) continue;
            own = channel_modulus(2 * channel + d);
            if (u == CLASSES) begin
              expected = mod_inverse(own, TWO32);
              if (longint'(word) != expected) bad_split++;
            end else begin
              target   = channel_modulus(2 * (LANES * (u + 1)) + (d == 0 ? 1 : 0));
              expected = mod_inverse(own % target, target);
              if (!same_residue(word, expected, target)) bad_split++;
            end
          end
        end
      end
      for (int a = 1; a <= CLASSES; a++) begin
        for (int kind = 0; kind < 5; kind++) begin
          for (int r = 0; r < ROWS; r++) begin
            if (cram_image[l][CRAM_CLASS+((a-1)*5+kind)*ROWS+r] != class_word(
                    a, kind, l + LANES * r
                ))
              bad_class++;
          end
        end
      end
      for (int w = CRAM_BANK; w < CRAM_DEPTH; w++) if (cram_image[l][w] != 0) bad_zero++;
    end
    check(bad_mat == 0, $sformatf("matrix words wrong: %0d", bad_mat));
    check(bad_split == 0, $sformatf("split words wrong: %0d", bad_split));
    check(bad_class == 0, $sformatf("class words wrong: %0d", bad_class));
    check(bad_zero == 0, $sformatf("bank words not cleared: %0d", bad_zero));
  endtask

  // ------------------------------------------------------------------
  // keys
  wide_t key_n;
  wide_t key_r2;
  int key_bits = KEY_BITS;
  int key_words = KEY_WORDS;
  int key_class;
  int key_k;

  function automatic wide_t random_key_n();
    wide_t n;
    bit ok;
    do begin
      n = '0;
      for (int w = 0; w < key_bits / 32; w++) n[w*32+:32] = $urandom;
      n[key_bits-1] = 1'b1;
      n[0] = 1'b1;
      ok = 1'b1;
      for (int i = 0; i < key_k; i++) begin
        if (gcd(wide_mod(n, left_modulus(i)), left_modulus(i)) != 1) ok = 1'b0;
      end
    end while (!ok);
    return n;
  endfunction

  function automatic wide_t r2_of(wide_t n);
    wide_t m = 1;
    for (int i = 0; i < key_k; i++) m = wide_mul_small(m, left_modulus(i));
    return mulmod_n(m, m, n);
  endfunction

  task automatic write_blob(longint address, bit [63:0] header, bit [63:0] e, wide_t n, wide_t r2);
    memory[address]   = header;
    memory[address+8] = e;
    for (int w = 0; w < key_words; w++) begin
      memory[address+16+8*w] = n[w*64+:64];
      memory[address+16+8*(key_words+w)] = r2[w*64+:64];
    end
  endtask

  function automatic bit [63:0] public_header(int bits, int key_type, int ebits);
    return {24'd0, 8'(ebits), 8'd0, 8'(key_type), 16'(bits)};
  endfunction

  // ------------------------------------------------------------------
  // requests
  task automatic run_load(int bank, longint address, output bit [2:0] status, output int cycles,
                          input int abort_after = -1);
    longint start;
    bit taken;
    int waited = 0;
    @(negedge clk);
    load_valid = 1'b1;
    load_bank  = BANK_W'(bank);
    load_ctx   = CTX_W'(bank / 2);
    load_addr  = 32'(address);
    do begin
      #1;
      taken = load_ready;
      @(negedge clk);
      waited++;
      if (waited > LoadLimit) $fatal(1, "bank %0d: load not accepted", bank);
    end while (!taken);
    load_valid = 1'b0;
    start = cycle;
    fork
      begin
        // a negative count aborts during the clear that precedes the load
        if (abort_after < 0 && abort_after != -1) begin
          repeat (-abort_after) @(negedge clk);
          load_abort = 1'b1;
        end else if (abort_after >= 0) begin
          while (!dut.load_start) begin
            @(negedge clk);
            if (cycle - start > LoadLimit) $fatal(1, "bank %0d: load not started", bank);
          end
          repeat (abort_after) @(negedge clk);
          load_abort = 1'b1;
        end
      end
    join_none
    while (!load_done) begin
      @(negedge clk);
      if (cycle - start > LoadLimit)
        $fatal(1, "bank %0d: load not done after %0d cycles", bank, cycle - start);
    end
    status = load_status;
    cycles = int'(cycle - start);
    load_abort = 1'b0;
    @(negedge clk);
    check_setup_wiped($sformatf("load into bank %0d", bank));
  endtask

  // A wipe as the exponentiation controller asks for it at a job's end.
  task automatic run_wipe(int ctx, output int cycles);
    longint start;
    bit taken;
    @(negedge clk);
    wipe_valid = 1'b1;
    wipe_ctx = CTX_W'(ctx);
    start = cycle;
    do begin
      #1;
      taken = wipe_ready;
      @(negedge clk);
      if (cycle - start > LoadLimit) $fatal(1, "ctx %0d: wipe not accepted", ctx);
    end while (!taken);
    wipe_valid = 1'b0;
    while (!wipe_done) begin
      @(negedge clk);
      if (cycle - start > LoadLimit) $fatal(1, "ctx %0d: wipe not done", ctx);
    end
    cycles = int'(cycle - start);
    @(negedge clk);
  endtask

  // context vectors, their redundant entries and the key store scratch area
  task automatic check_context_wiped(int ctx, string what);
    int bad = 0;
    check_wram_zero(what, ctx * CTX_VECS * VEC_WORDS, (ctx + 1) * CTX_VECS * VEC_WORDS - 1,
                    ctx * CTX_VECS, (ctx + 1) * CTX_VECS - 1);
    for (int w = 0; w < KS_SCRATCH_WORDS; w++)
      if (ks_word(KS_SCRATCH_BASE + ctx * KS_SCRATCH_WORDS + w) != 0) bad++;
    check(bad == 0, $sformatf("%s: %0d scratch words not zero", what, bad));
  endtask

  // temporaries of the job slots and the m_r words of every slot's script
  wire [SLOTS-1:0] script_zero;
  for (genvar slot_g = 0; slot_g < SLOTS; slot_g++) begin : g_script
    assign script_zero[slot_g] = dut_seq.u_redundant.g_slot[slot_g].rc_x == 0 &&
        dut_seq.u_redundant.g_slot[slot_g].rc_y == 0 &&
        dut_seq.u_redundant.g_slot[slot_g].rc_x2 == 0 &&
        dut_seq.u_redundant.g_slot[slot_g].rc_y2 == 0 &&
        dut_seq.u_redundant.g_slot[slot_g].rc_n == 0 &&
        dut_seq.u_redundant.g_slot[slot_g].rc_h == 0 &&
        dut_seq.u_redundant.g_slot[slot_g].rc_s == 0 &&
        dut_seq.u_redundant.g_slot[slot_g].rc_sigma == 0 &&
        dut_seq.u_redundant.g_slot[slot_g].rc_z == 0 &&
        dut_seq.u_redundant.g_slot[slot_g].rc_q == 0;
  end

  localparam int JobSlotFirst = VEC_SLOT_BASE * VEC_WORDS;
  localparam int JobSlotLast = (VEC_SLOT_BASE + JOB_SLOTS * SLOT_VECS) * VEC_WORDS - 1;

  function automatic int job_slot_words();
    int found = 0;
    for (int l = 0; l < LANES; l++) begin
      for (int a = JobSlotFirst; a <= JobSlotLast; a++) if (wram_image[l][0][a] != 0) found++;
    end
    return found;
  endfunction

  task automatic check_job_slots_wiped(string what);
    check_wram_zero({what, ", job slot temporaries"}, JobSlotFirst, JobSlotLast);
    for (int s = 0; s < JOB_SLOTS; s++)
      check(script_zero[s], $sformatf("%s: m_r words of job slot %0d not cleared", what, s));
  endtask

  // Products fill a context's vectors, then the wipe clears them, first
  // while products of another context keep every job slot busy, then on
  // idle lanes.
  task automatic wipe_tests();
    int cycles;
    int products_before;
    job_vector_base = CTX_VECS;
    jobs_on = 1'b1;
    repeat (400) @(negedge clk);
    jobs_on = 1'b0;
    while (dut_seq.slot_busy[JOB_SLOTS-1:0] != '0) @(negedge clk);
    check_wram_nonzero(CTX_VECS * VEC_WORDS, "products into context 1");
    for (int w = 0; w < KS_SCRATCH_WORDS; w++)
      dut_store.u_ram.g_model.ram_array[KS_SCRATCH_BASE+KS_SCRATCH_WORDS+w] = 64'h5a5a;

    job_vector_base = 0;
    jobs_on = 1'b1;
    repeat (100) @(negedge clk);
    products_before = jobs_done;
    run_wipe(1, cycles);
    $display("MEASURE wipe_beside_jobs_cycles=%0d", cycles);
    check(jobs_done > products_before, "products ran beside the wipe");
    check_context_wiped(1, "wipe beside jobs");
    jobs_on = 1'b0;
    while (dut_seq.slot_busy[JOB_SLOTS-1:0] != '0) @(negedge clk);

    snap_wram();
    check(job_slot_words() != 0, "products left no temporary in the job slots");
    run_wipe(0, cycles);
    $display("MEASURE wipe_cycles=%0d", cycles);
    check_context_wiped(0, "wipe on idle lanes");
    check_job_slots_wiped("wipe on idle lanes");
  endtask

  // at least one word of the vector at word address first is not zero
  task automatic check_wram_nonzero(int first, string what);
    int found = 0;
    snap_wram();
    for (int l = 0; l < LANES; l++)
      for (int a = first; a < first + VEC_WORDS; a++) if (wram_image[l][0][a] != 0) found++;
    check(found != 0, {what, ": nothing written"});
  endtask

  task automatic run_zero(int bank);
    bit taken;
    int waited = 0;
    @(negedge clk);
    zero_valid = 1'b1;
    zero_bank  = BANK_W'(bank);
    do begin
      #1;
      taken = zero_ready;
      @(negedge clk);
      waited++;
      if (waited > LoadLimit) $fatal(1, "bank %0d: zeroize not accepted", bank);
    end while (!taken);
    zero_valid = 1'b0;
    while (!zero_done) begin
      @(negedge clk);
      waited++;
      if (waited > LoadLimit) $fatal(1, "bank %0d: zeroize not done", bank);
    end
    @(negedge clk);
  endtask

  task automatic check_bank_zero(int bank, string what);
    int bad = 0;
    snap_cram();
    for (int l = 0; l < LANES; l++)
      for (int w = 0; w < BANK_WORDS; w++)
        if (cram_image[l][CRAM_BANK+bank*BANK_WORDS+w] != 0) bad++;
    for (int w = 0; w < KS_BANK_WORDS; w++) if (ks_word(bank * KS_BANK_WORDS + w) != 0) bad++;
    for (int w = 0; w < BANK_SCALARS; w++)
      if (rs_word(RS_BANK_BASE + bank * BANK_SCALARS + w) != 0) bad++;
    check(bad == 0, $sformatf("%s: %0d words of bank %0d not zero", what, bad, bank));
  endtask

  task automatic check_bank_constants(int bank, wide_t n, wide_t r2);
    int bad = 0;
    int a = key_class;
    snap_cram();
    for (int i = 0; i <= LANES * a; i++) begin
      int l = i % LANES;
      int r = i / LANES;
      int base_address = CRAM_BANK + bank * BANK_WORDS + r;
      longint m = left_modulus(i);
      longint mp = right_modulus(i);
      longint n_left = wide_mod(n, m);
      longint n_right = wide_mod(n, mp);
      longint ninv = mod_inverse(n_left, m);
      longint quotient_left = 1;
      longint quotient_right = 1;
      longint neg_d;
      longint dp;
      for (int j = 0; j < key_k; j++) begin
        if (j != i) begin
          quotient_left  = mulmod(quotient_left, left_modulus(j) % m, m);
          quotient_right = mulmod(quotient_right, right_modulus(j) % mp, mp);
        end
      end
      neg_d = (m - mod_inverse(quotient_left, m)) % m;
      dp = mod_inverse(quotient_right, mp);
      if (!same_residue(cram_image[l][base_address+BK_C*ROWS], mulmod(ninv, neg_d, m), m)) bad++;
      if (!same_residue(cram_image[l][base_address+BK_B*ROWS], mulmod(n_right, dp, mp), mp)) bad++;
      if (!same_residue(cram_image[l][base_address+BK_R2*ROWS], wide_mod(r2, m), m)) bad++;
      if (!same_residue(cram_image[l][base_address+(BK_R2+1)*ROWS], wide_mod(r2, mp), mp)) bad++;
      if (!same_residue(cram_image[l][base_address+BK_NINV*ROWS], ninv, m)) bad++;
    end
    check(bad == 0, $sformatf("bank %0d constants wrong: %0d", bank, bad));
    check(rs_word(RS_BANK_BASE + bank * BANK_SCALARS + BS_N) == n[31:0], "bank scalar N mod 2^32");
    check(rs_word(RS_BANK_BASE + bank * BANK_SCALARS + BS_R2) == r2[31:0],
          "bank scalar R2 mod 2^32");
    bad = 0;
    for (int w = 0; w < key_words; w++) begin
      if (ks_word(bank * KS_BANK_WORDS + KS_N + w) != n[w*64+:64]) bad++;
      if (ks_word(bank * KS_BANK_WORDS + KS_R2 + w) != r2[w*64+:64]) bad++;
    end
    check(bad == 0, $sformatf("bank %0d key store words wrong: %0d", bank, bad));
  endtask

  // key store read path through client 2
  task automatic probe_key_store(int address, bit [63:0] expected);
    bit taken;
    int waited = 0;
    @(negedge clk);
    probe_ks_valid = 1'b1;
    probe_ks_addr  = KS_ADDR_W'(address);
    do begin
      #1;
      taken = ks_req_ready[2];
      @(negedge clk);
      waited++;
      if (waited > ProbeLimit) $fatal(1, "key store read at %0d not accepted", address);
    end while (!taken);
    probe_ks_valid = 1'b0;
    while (!ks_rsp_valid[2]) begin
      @(negedge clk);
      waited++;
      if (waited > ProbeLimit) $fatal(1, "key store read at %0d not answered", address);
    end
    check(ks_rsp_data[2*64+:64] == expected, $sformatf("key store read at %0d", address));
  endtask

  // ------------------------------------------------------------------
  // A multiple of 3 with R2 off by N/3. The test value 3 would carry the
  // error through the round trip, the value 2 does not.
  task automatic check_r2_modulus_three();
    wide_t third;
    wide_t n;
    wide_t r2;
    wide_t wrong_r2;
    bit [2:0] status;
    int cycles;
    bit ok;
    do begin
      third = '0;
      for (int w = 0; w < key_bits / 32; w++) third[w*32+:32] = $urandom;
      third[key_bits-1] = 1'b0;
      third[key_bits-2] = 1'b0;
      third[key_bits-3] = 1'b1;
      third[0] = 1'b1;
      n = wide_mul_small(third, 3);
      ok = 1'b1;
      for (int i = 0; i < key_k; i++) begin
        if (gcd(wide_mod(n, left_modulus(i)), left_modulus(i)) != 1) ok = 1'b0;
      end
    end while (!ok);
    r2 = r2_of(n);
    wrong_r2 = r2 + third;
    if (wrong_r2 >= n) wrong_r2 = wrong_r2 - n;

    write_blob(BLOB_BAD_R2, public_header(key_bits, 0, 17), 64'h10001, n, r2);
    run_load(5, BLOB_BAD_R2, status, cycles);
    check(status == ST_OK, $sformatf("N divisible by 3, right R2: status %0d", status));
    check_bank_constants(5, n, r2);
    write_blob(BLOB_BAD_R2, public_header(key_bits, 0, 17), 64'h10001, n, wrong_r2);
    run_load(5, BLOB_BAD_R2, status, cycles);
    check(status == ST_KEY_INVALID, $sformatf("N divisible by 3, R2 + N/3: status %0d", status));
    check_bank_zero(5, "N divisible by 3, R2 + N/3");
  endtask

  // ------------------------------------------------------------------
  // private keys
  typedef struct {
    int bits;
    wide_t n;
    wide_t r2;
    wide_t p;
    wide_t q;
    wide_t dp;
    wide_t dq;
    wide_t qinv;
    wide_t r2p;
    wide_t r2q;
  } private_key_t;

  localparam longint BLOB_PRIVATE = 64'h40000;
  localparam longint BLOB_PRIVATE_BAD = 64'h48000;

  function automatic int class_of(int bits);
    return (bits + 32 * LANES - 1) / (32 * LANES);
  endfunction

  function automatic int channels_of(int bits);
    return LANES * class_of(bits) + 1;
  endfunction

  function automatic wide_t wide_mul(wide_t a, wide_t b);
    wide_t product = '0;
    for (int w = WIDE / 32 - 1; w >= 0; w--) begin
      product = product << 32;
      if (b[w*32+:32] != 0) product = product + wide_mul_small(a, longint'(b[w*32+:32]));
    end
    return product;
  endfunction

  // binary extended Euclid, for an odd modulus
  function automatic bit wide_inverse(wide_t a, wide_t m, output wide_t inverse);
    wide_t u = mod_n(a, m);
    wide_t v = m;
    wide_t x1 = 1;
    wide_t x2 = 0;
    inverse = '0;
    while (u != 1 && v != 1) begin
      if (u == 0) return 1'b0;
      while (!u[0]) begin
        u  = u >> 1;
        x1 = x1[0] ? (x1 + m) >> 1 : x1 >> 1;
      end
      while (!v[0]) begin
        v  = v >> 1;
        x2 = x2[0] ? (x2 + m) >> 1 : x2 >> 1;
      end
      if (u >= v) begin
        u  = u - v;
        x1 = (x1 >= x2) ? x1 - x2 : x1 + m - x2;
      end else begin
        v  = v - u;
        x2 = (x2 >= x1) ? x2 - x1 : x2 + m - x1;
      end
    end
    inverse = (u == 1) ? x1 : x2;
    return 1'b1;
  endfunction

  function automatic wide_t class_m(int channels);
    wide_t m = 1;
    for (int i = 0; i < channels; i++) m = wide_mul_small(m, left_modulus(i));
    return m;
  endfunction

  function automatic wide_t random_bits(int bits);
    wide_t value = '0;
    for (int w = 0; w < bits / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  // odd, exactly bits long, and invertible in every left channel of N's class
  function automatic wide_t random_factor(int bits, int channels);
    wide_t factor;
    bit ok;
    do begin
      factor = random_bits(bits);
      factor[bits-1] = 1'b1;
      factor[0] = 1'b1;
      ok = 1'b1;
      for (int i = 0; i < channels; i++) begin
        if (gcd(wide_mod(factor, left_modulus(i)), left_modulus(i)) != 1) ok = 1'b0;
      end
    end while (!ok);
    return factor;
  endfunction

  // p and q need not be prime here, only odd and coprime
  function automatic private_key_t make_private_key(int bits);
    private_key_t key;
    wide_t m = class_m(channels_of(bits));
    wide_t m_half = class_m(channels_of(bits / 2));
    wide_t q_mod_p;
    wide_t inverse;
    bit ok;
    key.bits = bits;
    do begin
      key.p = random_factor(bits / 2, channels_of(bits));
      key.q = random_factor(bits / 2, channels_of(bits));
      q_mod_p = (key.q >= key.p) ? key.q - key.p : key.q;
      ok = (key.p != key.q) && wide_inverse(q_mod_p, key.p, inverse);
    end while (!ok);
    key.qinv = inverse;
    key.n = wide_mul(key.p, key.q);
    key.r2 = mulmod_n(m, m, key.n);
    key.r2p = mulmod_n(m_half, m_half, key.p);
    key.r2q = mulmod_n(m_half, m_half, key.q);
    key.dp = random_bits(bits / 2);
    key.dq = random_bits(bits / 2);
    return key;
  endfunction

  task automatic write_private_blob(longint address, private_key_t key);
    int words = key.bits / 64;
    int half = key.bits / 128;
    wide_t fields[7];
    fields = '{key.p, key.q, key.dp, key.dq, key.qinv, key.r2p, key.r2q};
    memory[address] = public_header(key.bits, 1, 17);
    memory[address+8] = 64'h10001;
    for (int w = 0; w < words; w++) begin
      memory[address+16+8*w] = key.n[w*64+:64];
      memory[address+16+8*(words+w)] = key.r2[w*64+:64];
    end
    for (int f = 0; f < 7; f++) begin
      for (int w = 0; w < half; w++) memory[address+16+8*(2*words+f*half+w)] = fields[f][w*64+:64];
    end
  endtask

  // bank words and scalars checked so far, the rest must be zero
  bit cram_checked  [LANES][int];
  bit scalar_checked[int];
  int private_bad;

  function automatic void expect_word(int lane, int address, longint expected, longint m,
                                      string what);
    cram_checked[lane][address] = 1'b1;
    if (!same_residue(cram_image[lane][address], expected, m)) begin
      private_bad++;
      if (private_bad < 8)
        $display(
            "  %s: lane %0d word %0d is %h, expected %h mod %h",
            what,
            lane,
            address,
            cram_image[lane][address],
            expected,
            m
        );
    end
  endfunction

  function automatic void expect_scalar(int bank, int index, bit [31:0] expected, string what);
    scalar_checked[index] = 1'b1;
    if (rs_word(RS_BANK_BASE + bank * BANK_SCALARS + index) != expected) begin
      private_bad++;
      $display("  scalar %s is %h, expected %h", what, rs_word(
               RS_BANK_BASE + bank * BANK_SCALARS + index), expected);
    end
  endfunction

  // C, B and R2 of one modulus in its class
  function automatic void expect_group(int bank, int group_base, int height, wide_t modulus,
                                       wide_t r2, int channels, string what);
    for (int i = 0; i < channels; i++) begin
      int l = i % LANES;
      int address = CRAM_BANK + bank * BANK_WORDS + group_base + i / LANES;
      longint m = left_modulus(i);
      longint mp = right_modulus(i);
      longint quotient_left = 1;
      longint quotient_right = 1;
      longint inverse = mod_inverse(wide_mod(modulus, m), m);
      for (int j = 0; j < channels; j++) begin
        if (j != i) begin
          quotient_left  = mulmod(quotient_left, left_modulus(j) % m, m);
          quotient_right = mulmod(quotient_right, right_modulus(j) % mp, mp);
        end
      end
      expect_word(l, address + BK_C * height, mulmod(
                  inverse, (m - mod_inverse(quotient_left, m)) % m, m), m, {what, " C"});
      expect_word(l, address + BK_B * height, mulmod(
                  wide_mod(modulus, mp), mod_inverse(quotient_right, mp), mp), mp, {what, " B"});
      expect_word(l, address + BK_R2 * height, wide_mod(r2, m), m, {what, " R2 left"});
      expect_word(l, address + (BK_R2 + 1) * height, wide_mod(r2, mp), mp, {what, " R2 right"});
    end
  endfunction

  // A product result is value + j modulus for one small j, the same in every
  // channel and in the scalar.
  function automatic void expect_result(int bank, int address_base, int height, int scalar,
                                        wide_t value, wide_t modulus, int channels, int j_max,
                                        string what);
    int found = -1;
    wide_t exact;
    for (int j = 0; j <= j_max && found < 0; j++) begin
      exact = value + wide_mul_small(modulus, j);
      if (same_residue(
              cram_image[0][address_base], wide_mod(exact, left_modulus(0)), left_modulus(0)
          ) && same_residue(
              cram_image[1%LANES][address_base+1/LANES],
              wide_mod(
                  exact, left_modulus(1)
              ),
              left_modulus(
                  1)
          ))
        found = j;
    end
    if (found < 0) begin
      private_bad++;
      $display("  %s: no multiple of the modulus matches", what);
      found = 0;
    end
    exact = value + wide_mul_small(modulus, found);
    for (int i = 0; i < channels; i++) begin
      int address = address_base + i / LANES;
      expect_word(i % LANES, address, wide_mod(exact, left_modulus(i)), left_modulus(i), {
                  what, " left"});
      expect_word(i % LANES, address + height, wide_mod(exact, right_modulus(i)), right_modulus(i),
                  {what, " right"});
    end
    if (scalar >= 0) expect_scalar(bank, scalar, exact[31:0], what);
  endfunction

  task automatic check_private_bank(int bank, private_key_t key);
    int channels = channels_of(key.bits);
    int half_channels = channels_of(key.bits / 2);
    int bank_base = CRAM_BANK + bank * BANK_WORDS;
    int words = key.bits / 64;
    int half = key.bits / 128;
    int unexpected = 0;
    wide_t t = wide_t'(1) << (key.bits / 2);
    wide_t m_half = class_m(half_channels);
    wide_t fields[7];
    snap_cram();
    private_bad = 0;
    foreach (cram_checked[l]) cram_checked[l].delete();
    scalar_checked.delete();

    // group N
    expect_group(bank, GROUP_N_BASE, ROWS, key.n, key.r2, channels, "N");
    for (int i = 0; i < channels; i++) begin
      longint m = left_modulus(i);
      longint inverse = mod_inverse(wide_mod(key.n, m), m);
      int address = bank_base + GROUP_N_BASE + i / LANES;
      expect_word(i % LANES, address + BK_NINV * ROWS, inverse, m, "N^-1");
      expect_word(i % LANES, address + BK_NNINV * ROWS, (m - inverse) % m, m, "-N^-1");
    end
    expect_result(bank, bank_base + GROUP_N_BASE + BK_QR2 * ROWS, ROWS, BS_QR2, mulmod_n(
                  key.q, key.r2, key.n), key.n, channels, channels + 1, "QR2");
    expect_scalar(bank, BS_N, key.n[31:0], "N");
    expect_scalar(bank, BS_R2, key.r2[31:0], "R2");

    // group p
    expect_group(bank, GROUP_P_BASE, HALF_ROWS, key.p, key.r2p, half_channels, "p");
    expect_result(bank, bank_base + GROUP_P_BASE + BK_X * HALF_ROWS, HALF_ROWS, BS_XP, mulmod_n(
                  t, key.r2p, key.p), key.p, half_channels, half_channels + 1, "Xp");
    expect_result(bank, bank_base + GROUP_P_BASE + BK_QINV * HALF_ROWS, HALF_ROWS, BS_QINV,
                  key.qinv, key.p, half_channels, 0, "QINV");
    expect_result(bank, bank_base + GROUP_P_BASE + BK_QNM * HALF_ROWS, HALF_ROWS, BS_QNM, mulmod_n(
                  key.p - key.qinv, m_half, key.p), key.p, half_channels, half_channels + 1, "QNM");
    expect_scalar(bank, BS_P, key.p[31:0], "p");
    expect_scalar(bank, BS_R2P, key.r2p[31:0], "R2p");

    // group q
    expect_group(bank, GROUP_Q_BASE, HALF_ROWS, key.q, key.r2q, half_channels, "q");
    expect_result(bank, bank_base + GROUP_Q_BASE + BK_X * HALF_ROWS, HALF_ROWS, BS_XQ, mulmod_n(
                  t, key.r2q, key.q), key.q, half_channels, half_channels + 1, "Xq");
    expect_scalar(bank, BS_Q, key.q[31:0], "q");
    expect_scalar(bank, BS_R2Q, key.r2q[31:0], "R2q");

    // nothing else in the bank
    for (int l = 0; l < LANES; l++) begin
      for (int w = bank_base; w < bank_base + BANK_WORDS; w++)
      if (!cram_checked[l].exists(w) && cram_image[l][w] != 0) unexpected++;
    end
    for (int s = 0; s < BANK_SCALARS; s++)
      if (!scalar_checked.exists(s) && rs_word(RS_BANK_BASE + bank * BANK_SCALARS + s) != 0)
        unexpected++;
    check(private_bad == 0, $sformatf(
          "private bank %0d, %0d bits: %0d constants wrong", bank, key.bits, private_bad));
    check(unexpected == 0, $sformatf(
          "private bank %0d, %0d bits: %0d stray words", bank, key.bits, unexpected));

    // key store
    fields = '{key.p, key.q, key.dp, key.dq, key.qinv, key.r2p, key.r2q};
    unexpected = 0;
    for (int w = 0; w < words; w++) begin
      if (ks_word(bank * KS_BANK_WORDS + KS_N + w) != key.n[w*64+:64]) unexpected++;
      if (ks_word(bank * KS_BANK_WORDS + KS_R2 + w) != key.r2[w*64+:64]) unexpected++;
    end
    for (int f = 0; f < 7; f++) begin
      for (int w = 0; w < half; w++)
      if (ks_word(bank * KS_BANK_WORDS + KS_P + f * HALF_WORDS + w) != fields[f][w*64+:64])
        unexpected++;
    end
    check(unexpected == 0, $sformatf("private bank %0d key store words wrong: %0d", bank, unexpected
          ));
  endtask

  task automatic run_private_load(int bank, private_key_t key, longint address,
                                  output bit [2:0] status, output int cycles,
                                  input int abort_after = -1);
    write_private_blob(address, key);
    run_load(bank, address, status, cycles, abort_after);
  endtask

  // every field and bank check of a private key fails on its own
  task automatic check_private_invalid(private_key_t good);
    private_key_t key;
    bit [2:0] status;
    int cycles;
    wide_t half_top = wide_t'(1) << (good.bits / 2 - 1);
    for (int fault = 0; fault < 7; fault++) begin
      string what;
      key = good;
      case (fault)
        0: begin
          bit coprime;
          what = "p q != N";
          do begin
            key.n   = key.n + 2;
            coprime = 1'b1;
            for (int i = 0; i < channels_of(key.bits); i++) begin
              if (gcd(wide_mod(key.n, left_modulus(i)), left_modulus(i)) != 1) coprime = 1'b0;
            end
          end while (!coprime);
          key.r2 = mulmod_n(class_m(channels_of(key.bits)), class_m(channels_of(key.bits)), key.n);
        end
        1: begin
          what  = "p even";
          key.p = key.p - 1;
        end
        2: begin
          what  = "p one bit short";
          key.p = key.p - half_top;
        end
        3: begin
          what = "qinv not the inverse";
          key.qinv = (key.qinv + 1 < key.p) ? key.qinv + 1 : key.qinv - 1;
        end
        4: begin
          what = "qinv >= p";
          key.qinv = key.qinv + key.p;
          if (key.qinv >= (wide_t'(1) << (key.bits / 2))) key.qinv = key.p;
        end
        5: begin
          what = "R2p wrong";
          key.r2p = (key.r2p + 1 < key.p) ? key.r2p + 1 : key.r2p - 1;
        end
        default: begin
          what = "R2q >= q";
          key.r2q = key.q;
        end
      endcase
      run_private_load(5, key, BLOB_PRIVATE_BAD, status, cycles);
      $display("KEY_LOAD private, %s: status %0d, %0d cycles", what, status, cycles);
      check(status == ST_KEY_INVALID, $sformatf("private %s: status %0d", what, status));
      check(!load_private, $sformatf("private %s: reported as a private key", what));
      check_bank_zero(5, {"private ", what});
    end
  endtask

  // groups p and q and the private kinds of group N are clear
  task automatic check_private_clear(int bank, string what);
    int bad = 0;
    snap_cram();
    for (int l = 0; l < LANES; l++) begin
      for (int w = BK_NNINV * ROWS; w < BANK_WORDS; w++)
      if (cram_image[l][CRAM_BANK+bank*BANK_WORDS+w] != 0) bad++;
    end
    for (int s = BS_R2 + 1; s < BANK_SCALARS; s++)
      if (rs_word(RS_BANK_BASE + bank * BANK_SCALARS + s) != 0) bad++;
    check(bad == 0, $sformatf("%s: %0d private words left in bank %0d", what, bad, bank));
  endtask

  task automatic private_tests();
    private_key_t key;
    private_key_t small_key;
    bit [2:0] status;
    int cycles;
    int private_1024_cycles;
    bit load_over;
    int ends_before;

    // good keys of every size
    for (int size = 1024; size <= MAX_BITS; size *= 2) begin
      key = make_private_key(size);
      run_private_load(2, key, BLOB_PRIVATE, status, cycles);
      $display("KEY_LOAD private %0d bits: status %0d, %0d cycles", size, status, cycles);
      $display("MEASURE key_load_private_%0d_cycles=%0d", size, cycles);
      check(status == ST_OK, $sformatf("private %0d-bit key status %0d", size, status));
      check(load_private, $sformatf("private %0d-bit key not reported private", size));
      check(load_words == size / 64 && load_class == class_of(size), "private words and class");
      check_private_bank(2, key);
      if (size == 1024) begin
        small_key = key;
        private_1024_cycles = cycles;
      end
      run_zero(2);
      check_bank_zero(2, $sformatf("zeroize after private %0d-bit key", size));
    end

    // an abort while the slot is cleared reports no key type
    run_private_load(6, small_key, BLOB_PRIVATE, status, cycles, -20);
    check(status == ST_ABORTED && !load_private, $sformatf(
          "private abort during clear: status %0d, private %0d", status, load_private));
    check_bank_zero(6, "private abort during clear");

    // beside products on every job slot
    key = make_private_key(2048);
    key_class = class_of(2048);
    jobs_on = 1'b1;
    repeat (50) @(negedge clk);
    run_private_load(4, key, BLOB_PRIVATE, status, cycles);
    jobs_on = 1'b0;
    $display("MEASURE key_load_private_2048_beside_jobs_cycles=%0d", cycles);
    $display("KEY_LOAD private 2048 bits beside jobs: status %0d, %0d cycles, %0d products",
             status, cycles, jobs_done);
    check(status == ST_OK, $sformatf("private load beside jobs status %0d", status));
    check_private_bank(4, key);
    repeat (500) @(negedge clk);

    // A job's wipe, run over and over beside a private load, meets the end of
    // the load's products, where the service slot takes raw ops again.
    ends_before = wipe_at_program_end;
    load_over = 1'b0;
    fork
      begin
        run_private_load(6, small_key, BLOB_PRIVATE, status, cycles);
        load_over = 1'b1;
      end
      while (!load_over) begin
        int wipe_cycles;
        run_wipe(1, wipe_cycles);
      end
    join
    $display("private load beside wipes: status %0d, %0d cycles, %0d wipe ops at a program end",
             status, cycles, wipe_at_program_end - ends_before);
    check(status == ST_OK, $sformatf("private load beside wipes: status %0d", status));
    check(wipe_at_program_end > ends_before, "no wipe op taken as a program of the load ended");
    check_private_bank(6, small_key);
    check_context_wiped(1, "wipes beside a private load");
    run_zero(6);
    check_bank_zero(6, "zeroize after private load beside wipes");

    // faults, bus errors and aborts on a 1,024-bit key
    check_private_invalid(small_key);
    error_low  = BLOB_PRIVATE_BAD + 16 + 8 * (2 * 16 + 8 * 2 + 3);
    error_high = error_low;
    run_private_load(5, small_key, BLOB_PRIVATE_BAD, status, cycles);
    error_low  = -1;
    error_high = -1;
    check(status == ST_BUS_ERROR, $sformatf("bus error in qinv: status %0d", status));
    check_bank_zero(5, "bus error in qinv");
    for (int point = 0; point < 7; point++) begin
      int after = (point < 3) ? 40 + 40 * point : (point == 3) ? private_1024_cycles / 3 :
          private_1024_cycles * (point + 1) / 9;
      run_private_load(5, small_key, BLOB_PRIVATE, status, cycles, after);
      check(status == ST_ABORTED, $sformatf("private abort after %0d: status %0d", after, status));
      check_bank_zero(5, $sformatf("private abort after %0d", after));
    end
    run_private_load(5, small_key, BLOB_PRIVATE, status, cycles);
    check(status == ST_OK, $sformatf("private reload after abort: status %0d", status));
    check_private_bank(5, small_key);

    // a public key replaces the private one in the same slot
    key_bits = KEY_BITS;
    key_words = KEY_WORDS;
    key_class = class_of(KEY_BITS);
    key_k = channels_of(KEY_BITS);
    key_n = random_key_n();
    key_r2 = r2_of(key_n);
    write_blob(BLOB_GOOD, public_header(KEY_BITS, 0, 17), 64'h10001, key_n, key_r2);
    run_load(5, BLOB_GOOD, status, cycles);
    check(status == ST_OK && !load_private, $sformatf("public after private: status %0d", status));
    check_bank_constants(5, key_n, key_r2);
    check_private_clear(5, "public after private");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  endtask

  // ------------------------------------------------------------------
  // Fault injection. At the first falling edge where its moment has come,
  // the armed fault puts a state register into its unused encoding, where it
  // stays until the logic assigns it again, as after an upset: a Fermat
  // engine, a wipe, the kind of the blob fetch, or the service slot of the
  // sequencer, which then ends its program (or none, when it was idle) as
  // failed.
  localparam int FaultLoadWait = 1;
  localparam int FaultLoadIssue = 2;
  localparam int FaultTableWait = 3;
  localparam int FaultProgram = 4;
  localparam int FaultSlotLoad = 5;
  localparam int FaultSlotClear = 6;
  localparam int FaultSlotWipe = 7;
  localparam int FaultSlotZero = 8;
  localparam int FaultSlotTable = 9;
  localparam int FaultFetch = 10;
  localparam int FaultWipeSetup = 11;
  localparam int FaultWipeJob = 12;
  localparam int FaultConvert = 13;

  localparam bit [4:0] ServiceUnused = 5'd27;

  int fault_armed = 0;
  bit fault_forced = 1'b0;
  int fermat_faults = 0;
  int fermat_runs = 0;
  int zero_runs = 0;

  always @(posedge clk) begin
    if (dut.load_engine.ops.fermat.fm_fault || dut.table_engine.fermat.fm_fault)
      fermat_faults <= fermat_faults + 1;
    if (dut.zero_start) zero_runs <= zero_runs + 1;
    if (dut.load_engine.fm_start) fermat_runs <= fermat_runs + 1;
  end

  wire service_quiet = !dut_seq.slot_busy[SERVICE_SLOT] && !dut.load_engine.prg_pending;

  function automatic bit fault_due(int kind);
    case (kind)
      FaultLoadWait: return dut.load_engine.ops.fermat.state == 2'd2;
      FaultLoadIssue:
      return dut.load_engine.ops.fermat.state == 2'd1 && dut.load_engine.ops.fermat.fm_chain != 0;
      FaultTableWait: return dut.table_engine.fermat.state == 2'd2;
      FaultProgram:
      return dut_seq.g_slot[SERVICE_SLOT].u_slot.seq_state == 5'd7 && dut.state == 3'd3;
      FaultSlotLoad: return service_quiet && dut.load_engine.ops.fermat.state == 2'd2;
      FaultSlotClear: return service_quiet && dut.state == 3'd6 && dut.zero_cram_busy;
      FaultSlotWipe: return service_quiet && dut.state == 3'd7;
      FaultSlotZero: return service_quiet && dut.state == 3'd5 && dut.zero_cram_busy;
      FaultSlotTable: return service_quiet && dut.table_engine.fermat.state == 2'd2;
      FaultFetch:
      return dut.load_engine.fetch.active && dut.load_engine.fetch.kind == 2'd1 &&
          dut.load_engine.fetch.beat == 4;
      FaultWipeSetup: return dut.setup_wipe.state == 3'd6;
      FaultWipeJob: return dut.job_wipe.state == 3'd3;
      FaultConvert: return dut_converter.fc_state == 3'd3;
      default: return 1'b0;
    endcase
  endfunction

  initial begin : fault_injector
    forever begin
      @(negedge clk);
      if (fault_armed != 0 && !fault_forced && fault_due(fault_armed)) begin
        fault_forced = 1'b1;
        case (fault_armed)
          FaultLoadWait, FaultLoadIssue: force dut.load_engine.ops.fermat.state = 2'd3;
          FaultTableWait: force dut.table_engine.fermat.state = 2'd3;
          FaultFetch: force dut.load_engine.fetch.kind = 2'd3;
          FaultWipeSetup: force dut.setup_wipe.state = 3'd7;
          FaultWipeJob: force dut.job_wipe.state = 3'd7;
          FaultConvert: force dut_converter.fc_state = 3'd7;
          default: force dut_seq.g_slot[SERVICE_SLOT].u_slot.seq_state = ServiceUnused;
        endcase
        #1;
        case (fault_armed)
          FaultLoadWait, FaultLoadIssue: release dut.load_engine.ops.fermat.state;
          FaultTableWait: release dut.table_engine.fermat.state;
          FaultFetch: release dut.load_engine.fetch.kind;
          FaultWipeSetup: release dut.setup_wipe.state;
          FaultWipeJob: release dut.job_wipe.state;
          FaultConvert: release dut_converter.fc_state;
          default: release dut_seq.g_slot[SERVICE_SLOT].u_slot.seq_state;
        endcase
      end
    end
  end

  task automatic check_scripts_zero(string what);
    for (int s = 0; s < SLOTS; s++)
      check(script_zero[s], $sformatf("%s: m_r words of slot %0d not zero", what, s));
  endtask

  task automatic reset_block(output longint reset_end);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reset_end = cycle;
  endtask

  task automatic wait_ready(longint reset_end);
    while (!ready) begin
      @(negedge clk);
      if (cycle - reset_end > TableLimit)
        $fatal(1, "table build not done after %0d cycles", cycle - reset_end);
    end
  endtask

  task automatic arm_fault(int kind);
    fault_armed  = kind;
    fault_forced = 1'b0;
  endtask

  // a public load with the armed fault ends KEY_INVALID with its bank zeroized
  task automatic run_faulted_load(int kind, int bank, string what);
    bit [2:0] status;
    int cycles;
    int faults_before = fermat_faults;
    int runs_before = fermat_runs;
    arm_fault(kind);
    run_load(bank, BLOB_GOOD, status, cycles);
    fault_armed = 0;
    $display("KEY_LOAD with a fault %s: status %0d, %0d cycles", what, status, cycles);
    check(fault_forced, {what, ": fault not forced"});
    check(status == ST_KEY_INVALID, $sformatf("%s: status %0d", what, status));
    check_bank_zero(bank, what);
    if (kind == FaultLoadWait || kind == FaultLoadIssue)
      check(fermat_faults == faults_before + 1, {what, ": the Fermat engine reported no fault"});
    // a faulted fetch ends the load at its field check, before any inversion
    if (kind == FaultFetch) check(fermat_runs == runs_before, {what, ": the load went on"});
  endtask

  task automatic fault_tests();
    bit [2:0] status;
    int cycles;
    int runs_before;
    int faults_before;
    longint reset_end;

    key_n  = random_key_n();
    key_r2 = r2_of(key_n);
    write_blob(BLOB_GOOD, public_header(KEY_BITS, 0, 17), 64'h10001, key_n, key_r2);

    // loads
    run_faulted_load(FaultLoadWait, 1, "in a Fermat wait of a load");
    run_faulted_load(FaultLoadIssue, 1, "in a Fermat issue of a load");
    run_faulted_load(FaultProgram, 1, "on a program of a load");
    run_faulted_load(FaultSlotLoad, 1, "of the service slot in a load");
    run_faulted_load(FaultSlotClear, 1, "of the service slot in the clear before a load");
    run_faulted_load(FaultSlotWipe, 1, "of the service slot in the wipe after a load");
    run_faulted_load(FaultFetch, 1, "in the blob fetch of a load");
    run_faulted_load(FaultConvert, 1, "in a conversion of a load");
    run_load(1, BLOB_GOOD, status, cycles);
    check(status == ST_OK, $sformatf("load after the faults: status %0d", status));
    check_bank_constants(1, key_n, key_r2);

    // A wipe that faults runs its request again, so the load still passes
    // and its setup vectors are clear (run_load checks them).
    arm_fault(FaultWipeSetup);
    run_load(3, BLOB_GOOD, status, cycles);
    fault_armed = 0;
    check(fault_forced, "setup wipe: fault not forced");
    check(status == ST_OK, $sformatf("load with a fault in its wipe: status %0d", status));
    check_bank_constants(3, key_n, key_r2);

    // the same for a job's wipe while it holds a job slot
    job_vector_base = CTX_VECS;
    jobs_on = 1'b1;
    repeat (400) @(negedge clk);
    jobs_on = 1'b0;
    while (dut_seq.slot_busy[JOB_SLOTS-1:0] != '0) @(negedge clk);
    check_wram_nonzero(CTX_VECS * VEC_WORDS, "products into context 1");
    arm_fault(FaultWipeJob);
    run_wipe(1, cycles);
    fault_armed = 0;
    check(fault_forced, "job wipe: fault not forced");
    check_context_wiped(1, "wipe with a fault");
    check_job_slots_wiped("wipe with a fault");

    // A zeroize that meets a fault of the service slot runs once more.
    runs_before = zero_runs;
    arm_fault(FaultSlotZero);
    run_zero(1);
    fault_armed = 0;
    check(fault_forced, "zeroize: fault not forced");
    check(zero_runs == runs_before + 2, $sformatf(
          "zeroize with a fault: %0d runs", zero_runs - runs_before));
    check_bank_zero(1, "zeroize with a fault");
    run_zero(1);
    check(zero_runs == runs_before + 3, "zeroize after the fault ran more than once");

    // A fault in the table build leaves READY at 0 until the next reset.
    faults_before = fermat_faults;
    reset_block(reset_end);
    arm_fault(FaultTableWait);
    while (fermat_faults == faults_before || dut.table_engine.state != 0) begin
      @(negedge clk);
      if (cycle - reset_end > TableLimit) $fatal(1, "faulted table build did not end");
    end
    fault_armed = 0;
    repeat (2000) @(negedge clk);
    check(!ready && !dut.table_finished, "READY after a Fermat fault in the table build");

    reset_block(reset_end);
    arm_fault(FaultSlotTable);
    while (!dut.table_finished || !dut.wipe_table_done || dut.zero_busy) begin
      @(negedge clk);
      if (cycle - reset_end > TableLimit)
        $fatal(1, "table build not done after %0d cycles", cycle - reset_end);
    end
    fault_armed = 0;
    repeat (100) @(negedge clk);
    check(fault_forced, "table build: fault not forced");
    check(!ready, "READY after a failed program of the service slot in the table build");

    // a clean table build and load after the faults
    reset_block(reset_end);
    wait_ready(reset_end);
    $display("table build after the faults: %0d cycles", cycle - reset_end);
    check_tables();
    check_scripts_zero("after the faults");
    run_load(2, BLOB_GOOD, status, cycles);
    check(status == ST_OK, $sformatf("load after the table faults: status %0d", status));
    check_bank_constants(2, key_n, key_r2);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  endtask

  // ------------------------------------------------------------------
  initial begin
    bit [2:0] status;
    int cycles;
    longint reset_end;
    wide_t bad_r2;
    wide_t first_n;
    wide_t first_r2;
    process::self().srandom(SEED);

    key_class = (KEY_BITS + 32 * LANES - 1) / (32 * LANES);
    key_k = LANES * key_class + 1;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    reset_end = cycle;
    while (!ready) begin
      @(posedge clk);
      if (cycle - reset_end > TableLimit)
        $fatal(1, "table build not done after %0d cycles", cycle - reset_end);
    end
    $display("table build after reset: %0d cycles", cycle - reset_end);
    $display("MEASURE table_build_cycles=%0d", cycle - reset_end);
    check_tables();
    check(conversions == 0, "no conversion before ready");
    check_wram_zero("after reset", 0, WRAM_DEPTH - 1, 0, RS_BANK_BASE - 1);
    check_scripts_zero("after reset");
    if ($test$plusargs("FAULT_INJECT")) fault_tests();
    if ($test$plusargs("private")) private_tests();

    // a good public key
    key_n  = random_key_n();
    key_r2 = r2_of(key_n);
    write_blob(BLOB_GOOD, public_header(KEY_BITS, 0, 17), 64'h10001, key_n, key_r2);
    run_load(3, BLOB_GOOD, status, cycles);
    $display("KEY_LOAD 1024 bits: status %0d, %0d cycles", status, cycles);
    $display("MEASURE key_load_%0d_cycles=%0d", KEY_BITS, cycles);
    check(status == ST_OK, $sformatf("good key status %0d", status));
    check(load_words == KEY_WORDS && load_class == key_class, "load words and class");
    check(load_ebits == 17 && load_e == 64'h10001, "load e");
    check_bank_constants(3, key_n, key_r2);
    probe_key_store(3 * KS_BANK_WORDS + KS_N, key_n[63:0]);
    probe_key_store(3 * KS_BANK_WORDS + KS_E, 64'h10001);

    // the same key into a second bank while every job slot runs products
    jobs_on = 1'b1;
    repeat (50) @(negedge clk);
    run_load(4, BLOB_GOOD, status, cycles);
    $display("MEASURE key_load_%0d_beside_jobs_cycles=%0d", KEY_BITS, cycles);
    $display("KEY_LOAD 1024 bits beside jobs: status %0d, %0d cycles, %0d products", status,
             cycles, jobs_done);
    jobs_on = 1'b0;
    check(status == ST_OK, $sformatf("load beside jobs status %0d", status));
    check(jobs_done > 0, "products ran beside the load");
    check_bank_constants(4, key_n, key_r2);
    repeat (500) @(negedge clk);
    run_zero(4);
    check_bank_zero(4, "zeroize after load beside jobs");
    wipe_tests();

    // R2 off by one fails the round trip
    bad_r2 = key_r2 + 1;
    if (bad_r2 >= key_n) bad_r2 = key_r2 - 1;
    write_blob(BLOB_BAD_R2, public_header(KEY_BITS, 0, 17), 64'h10001, key_n, bad_r2);
    run_load(5, BLOB_BAD_R2, status, cycles);
    $display("KEY_LOAD wrong R2: status %0d, %0d cycles", status, cycles);
    check(status == ST_KEY_INVALID, $sformatf("wrong R2 status %0d", status));
    check_bank_zero(5, "wrong R2");
    check_r2_modulus_three();

    // field checks
    write_blob(BLOB_BAD_TYPE, public_header(KEY_BITS, 1, 17), 64'h10001, key_n, key_r2);
    run_load(6, BLOB_BAD_TYPE, status, cycles);
    check(status == ST_KEY_INVALID, $sformatf("private key type status %0d", status));
    check_bank_zero(6, "private key type");
    write_blob(BLOB_EVEN_N, public_header(KEY_BITS, 0, 17), 64'h10001, key_n - 1, key_r2);
    run_load(6, BLOB_EVEN_N, status, cycles);
    check(status == ST_KEY_INVALID, $sformatf("even N status %0d", status));
    check_bank_zero(6, "even N");
    write_blob(BLOB_BAD_TYPE, public_header(KEY_BITS, 0, 16), 64'h10001, key_n, key_r2);
    run_load(6, BLOB_BAD_TYPE, status, cycles);
    check(status == ST_KEY_INVALID, $sformatf("short ebits status %0d", status));

    write_blob(BLOB_BAD_TYPE, public_header(KEY_BITS, 0, 65), 64'hffff_ffff_ffff_ffff, key_n,
               key_r2);
    run_load(6, BLOB_BAD_TYPE, status, cycles);
    check(status == ST_KEY_INVALID, $sformatf("65-bit e status %0d", status));
    write_blob(BLOB_BAD_TYPE, public_header(KEY_BITS, 0, 17), 64'h10001, key_n, key_n);
    run_load(6, BLOB_BAD_TYPE, status, cycles);
    check(status == ST_KEY_INVALID, $sformatf("R2 equal to N status %0d", status));
    check_bank_zero(6, "R2 equal to N");

    // bus error in the body
    write_blob(BLOB_BUS_ERROR, public_header(KEY_BITS, 0, 17), 64'h10001, key_n, key_r2);
    error_low  = BLOB_BUS_ERROR + 16 + 8 * 5;
    error_high = error_low;
    run_load(7, BLOB_BUS_ERROR, status, cycles);
    error_low  = -1;
    error_high = -1;
    check(status == ST_BUS_ERROR, $sformatf("bus error status %0d", status));
    check_bank_zero(7, "bus error");

    // aborts at several points, then a clean load of the same slot
    for (int point = 0; point < 6; point++) begin
      automatic
      int
      after = (point == 0) ? 5 : (point == 1) ? 60 : (point == 2) ? 400 :
          (point == 3) ? 1500 : (point == 4) ? 1800 : 2150;
      write_blob(BLOB_RELOAD, public_header(KEY_BITS, 0, 17), 64'h10001, key_n, key_r2);
      run_load(1, BLOB_RELOAD, status, cycles, after);
      check(status == ST_ABORTED, $sformatf("abort after %0d: status %0d", after, status));
      check_bank_zero(1, $sformatf("abort after %0d", after));
    end
    // abort while the slot is cleared ahead of the load
    run_load(1, BLOB_RELOAD, status, cycles, -20);
    check(status == ST_ABORTED, $sformatf("abort during clear: status %0d", status));
    check_bank_zero(1, "abort during clear");

    // aborts on consecutive cycles of the blob fetch
    for (int after = 20; after < 28; after++) begin
      run_load(1, BLOB_RELOAD, status, cycles, after);
      check(status == ST_ABORTED, $sformatf("abort after %0d: status %0d", after, status));
      check_bank_zero(1, $sformatf("abort after %0d", after));
    end
    run_load(1, BLOB_RELOAD, status, cycles);
    check(status == ST_OK, $sformatf("reload after abort status %0d", status));
    check_bank_constants(1, key_n, key_r2);

    // larger keys, the blob placed across a 4 KB boundary
    first_n  = key_n;
    first_r2 = key_r2;
    for (int size = 2048; size <= MAX_BITS; size += MAX_BITS - 2048) begin
      key_bits = size;
      key_words = size / 64;
      key_class = (size + 32 * LANES - 1) / (32 * LANES);
      key_k = LANES * key_class + 1;
      key_n = random_key_n();
      key_r2 = r2_of(key_n);
      write_blob(BLOB_LARGE, public_header(size, 0, 64), 64'hffff_ffff_ffff_ffff, key_n, key_r2);
      run_load(2, BLOB_LARGE, status, cycles);
      $display("KEY_LOAD %0d bits: status %0d, %0d cycles", size, status, cycles);
      $display("MEASURE key_load_%0d_cycles=%0d", size, cycles);
      check(status == ST_OK, $sformatf("%0d-bit key status %0d", size, status));
      check(load_words == key_words && load_class == key_class, "load words and class");
      check(load_ebits == 64 && load_e == 64'hffff_ffff_ffff_ffff, "load e of 64 bits");
      check_bank_constants(2, key_n, key_r2);
      run_zero(2);
      check_bank_zero(2, "zeroize after large key");
      if (size == MAX_BITS) break;
    end
    key_bits = KEY_BITS;
    key_words = KEY_WORDS;
    key_class = (KEY_BITS + 32 * LANES - 1) / (32 * LANES);
    key_k = LANES * key_class + 1;
    key_n = first_n;
    key_r2 = first_r2;

    // zeroize of a loaded bank
    run_zero(3);
    check_bank_zero(3, "zeroize");
    check_bank_constants(1, key_n, key_r2);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #50ms;
    $display("TIMEOUT");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
