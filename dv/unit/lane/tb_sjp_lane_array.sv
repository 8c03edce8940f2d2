// Lane array unit testbench

module tb_sjp_lane_array #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096,
    parameter SEED = 1
);

  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  `include "sjp_tables.vh"

  // published latencies of the lane array
  localparam int WriteLatency = 11;
  localparam int CheckLatency = 14;
  localparam int TreeLatency = WriteLatency + $clog2(LANES) + 3;
  localparam int FenceLatency = WriteLatency - 2;
  localparam int FenceLongLatency = TreeLatency + 1;
  localparam int RcReadLatency = 4;

  localparam int WordsPerChannel = 12;
  localparam int RegionA = 0;
  localparam int RegionB = WRAM_DEPTH / 4;
  localparam int RegionC = WRAM_DEPTH / 2;
  localparam int RegionSize = WRAM_DEPTH / 4;
  localparam int CramRead = 64;
  localparam int CramWrite = 64;
  localparam int AccMaxBits = 72;

  localparam logic [32:0] KExact = 33'd0;
  localparam logic [32:0] KUnknown = 33'd1;
  localparam logic [32:0] TwoTo32 = 33'h1_0000_0000;

  typedef struct packed {
    logic [32:0]  k;
    logic [127:0] v;
  } val_t;

  typedef struct packed {
    logic [1:0] slot;
    logic [1:0] kind;
    logic clear;
    logic last;
    logic fence;
    logic fence_long;
    logic all_lanes;
    logic [1:0] sel_a;
    logic [1:0] sel_b;
    logic cond_bcast;
    logic cond_bit;
    logic mod_bcast;
    logic base;
    logic dst_wram;
    logic dst_tree;
    logic dst_cwreg;
    logic dst_check;
    logic tree_tag;
    logic check_same;
    logic check_clear;
    logic cwrite_data;
    logic bus_from_lane;
    logic [4:0] exp_index;
    logic [11:0] mod_c;
    logic [31:0] bus;
    logic [3:0] acc;
    logic [3:0] row;
    logic [4:0] lane;
    logic [4:0] bus_lane;
    logic [WADDR_W-1:0] wa0;
    logic [WADDR_W-1:0] wa1;
    logic [WADDR_W-1:0] wd;
    logic [11:0] ca;
  } lop_t;

  typedef struct packed {
    logic [1:0]  slot;
    logic        tag;
    logic [32:0] m;
    val_t        value;
  } tree_exp_t;

  typedef struct packed {
    logic [SLOTS-1:0] fail;
    logic [SLOTS-1:0] known;
  } check_exp_t;

  typedef struct packed {
    logic [WADDR_W-1:0] addr;
    logic adopt;
  } rc_req_t;

  // dut
  logic clk;
  logic rst_n;
  logic op_valid;
  logic [LOP_W-1:0] op;
  lop_t op_struct;
  logic fence_valid;
  logic [1:0] fence_slot;
  logic fence_long_valid;
  logic [1:0] fence_long_slot;
  logic tree_valid;
  logic [1:0] tree_slot;
  logic tree_tag;
  logic [31:0] tree_value;
  logic [SLOTS-1:0] check_fail;
  logic [LANES-1:0] fc_wr_valid;
  logic [LANES*WADDR_W-1:0] fc_wr_addr;
  logic [LANES*32-1:0] fc_wr_data;
  logic [LANES-1:0] fc_wr_ready;
  logic rc_rd_valid;
  logic [WADDR_W-1:0] rc_rd_addr;
  logic rc_rd_ready;
  logic rc_rd_data_valid;
  logic [LANES*32-1:0] rc_rd_data;

  sjp_lane_array #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) dut (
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
      .rc_rd_valid(rc_rd_valid),
      .rc_rd_addr(rc_rd_addr),
      .rc_rd_ready(rc_rd_ready),
      .rc_rd_data_valid(rc_rd_data_valid),
      .rc_rd_data(rc_rd_data)
  );

  // scoreboard counters
  int passed = 0;
  int failed = 0;
  int cycle = 0;
  bit monitor_on = 0;
  bit running = 0;

  task automatic fail_msg(string text);
    failed++;
    if (failed <= 30) $display("FAIL @%0d: %s", cycle, text);
  endtask

  task automatic expect_true(bit condition, string text);
    if (condition) passed++;
    else fail_msg(text);
  endtask

  // reference state
  val_t ref_wram[LANES][WRAM_DEPTH];
  val_t ref_cram[LANES][CRAM_DEPTH];
  val_t ref_cwreg[LANES][SLOTS];
  val_t ref_acc[LANES][SLOTS][ACCS];
  int acc_count[SLOTS][ACCS];
  int cwreg_written[SLOTS];
  bit pending_b[int];
  bit pending_c[int];
  bit ck_fail[SLOTS];
  bit ck_known[SLOTS];
  bit ck_ref_valid[SLOTS];
  logic [31:0] ck_ref[SLOTS];

  // expected events by cycle
  int exp_fence[int];
  int exp_fence_long[int];
  tree_exp_t exp_tree[int];
  check_exp_t exp_check[int];
  logic [LANES-1:0] exp_pipe_write[int];
  rc_req_t exp_rc[int];
  check_exp_t check_now;

  // coverage of the handshakes
  int fc_accepts = 0;
  int fc_stalls = 0;
  int rc_accepts = 0;
  int rc_stalls = 0;
  int tree_seen = 0;
  int fence_seen = 0;
  int fence_long_seen = 0;
  int check_fail_seen = 0;
  int unknown_words = 0;
  int unknown_trees = 0;

  // arithmetic helpers
  function automatic logic [11:0] own_c(int lane, int base, int row);
    logic [8:0] index;
    if (lane + LANES * row >= K_MAX) return 12'd0;
    index = 9'(2 * (lane + LANES * row) + base);
    return sjp_modulus_c(index);
  endfunction

  function automatic logic [31:0] own_exponent(int lane, int base, int row);
    logic [8:0] index;
    if (lane + LANES * row >= K_MAX) return 32'd0;
    index = 9'(2 * (lane + LANES * row) + base);
    return sjp_inverse_exponent(index);
  endfunction

  function automatic logic [32:0] modulus_of(logic [11:0] c);
    return TwoTo32 - {21'd0, c};
  endfunction

  function automatic val_t exact(logic [127:0] v);
    val_t r;
    r.k = KExact;
    r.v = v;
    return r;
  endfunction

  function automatic val_t unknown();
    val_t r;
    r.k = KUnknown;
    r.v = '0;
    return r;
  endfunction

  function automatic logic [32:0] k_combine(logic [32:0] a, logic [32:0] b);
    if (a == KExact) return b;
    if (b == KExact) return a;
    if (a == b) return a;
    return KUnknown;
  endfunction

  function automatic val_t vmul(val_t a, val_t b);
    val_t r;
    r.k = k_combine(a.k, b.k);
    if (r.k == KUnknown) return unknown();
    r.v = a.v * b.v;
    if (r.k != KExact) r.v = r.v % {95'd0, r.k};
    return r;
  endfunction

  function automatic val_t vadd(val_t a, val_t b);
    val_t r;
    r.k = k_combine(a.k, b.k);
    if (r.k == KUnknown) return unknown();
    r.v = a.v + b.v;
    if (r.k != KExact) r.v = r.v % {95'd0, r.k};
    return r;
  endfunction

  // A reduced result is only known modulo m. Modulo 2^32 that pins the word.
  function automatic val_t vreduce(val_t a, logic [32:0] m);
    val_t r;
    if (a.k != KExact && a.k != m) return unknown();
    r.v = a.v % {95'd0, m};
    r.k = (m == TwoTo32) ? KExact : m;
    return r;
  endfunction

  function automatic bit word_matches(logic [31:0] got, val_t expected);
    if (expected.k == KUnknown) return 1'b1;
    if (expected.k == KExact) return {96'd0, got} == expected.v;
    return ({96'd0, got} % {95'd0, expected.k}) == (expected.v % {95'd0, expected.k});
  endfunction

  function automatic logic [LOP_W-1:0] pack(lop_t o);
    logic [LOP_W-1:0] w;
    w = '0;
    w[LOP_SLOT+:2] = o.slot;
    w[LOP_KIND+:2] = o.kind;
    w[LOP_CLEAR] = o.clear;
    w[LOP_LAST] = o.last;
    w[LOP_FENCE] = o.fence;
    w[LOP_FENCE_LONG] = o.fence_long;
    w[LOP_ALL_LANES] = o.all_lanes;
    w[LOP_SEL_A+:2] = o.sel_a;
    w[LOP_SEL_B+:2] = o.sel_b;
    w[LOP_COND_BCAST] = o.cond_bcast;
    w[LOP_COND_BIT] = o.cond_bit;
    w[LOP_MOD_BCAST] = o.mod_bcast;
    w[LOP_BASE] = o.base;
    w[LOP_DST_WRAM] = o.dst_wram;
    w[LOP_DST_TREE] = o.dst_tree;
    w[LOP_DST_CWREG] = o.dst_cwreg;
    w[LOP_DST_CHECK] = o.dst_check;
    w[LOP_TREE_TAG] = o.tree_tag;
    w[LOP_CHECK_SAME] = o.check_same;
    w[LOP_CHECK_CLEAR] = o.check_clear;
    w[LOP_CWRITE_DATA] = o.cwrite_data;
    w[LOP_BUS_FROM_LANE] = o.bus_from_lane;
    w[LOP_EXP_INDEX+:5] = o.exp_index;
    w[LOP_MOD_C+:12] = o.mod_c;
    w[LOP_BUS+:32] = o.bus;
    w[LOP_ACC+:ACC_W] = o.acc;
    w[LOP_ROW+:ROW_W] = o.row;
    w[LOP_LANE+:LANE_W] = o.lane;
    w[LOP_BUS_LANE+:LANE_W] = o.bus_lane;
    w[LOP_WA0+:WADDR_W] = o.wa0;
    w[LOP_WA1+:WADDR_W] = o.wa1;
    w[LOP_WD+:WADDR_W] = o.wd;
    w[LOP_CA+:CADDR_W] = o.ca;
    return w;
  endfunction

  function automatic lop_t mac_op();
    lop_t o;
    o = '0;
    o.kind = LOP_KIND_MAC;
    o.all_lanes = 1'b1;
    o.clear = 1'b1;
    o.last = 1'b1;
    o.sel_a = SEL_A_WRAM;
    o.sel_b = SEL_B_WRAM;
    return o;
  endfunction

  function automatic int channel_word(int base, int row, int word);
    return RegionA + (2 * row + base) * WordsPerChannel + word;
  endfunction

  // reference model, applied in issue order
  task automatic ref_apply(lop_t o, int t);
    val_t bus;
    val_t a;
    val_t b;
    val_t partial[LANES];
    bit delivered[LANES];
    logic [31:0] canonical[LANES];
    bit canonical_known;
    logic [LANES-1:0] write_mask;
    int lane;
    logic [11:0] c_own;
    logic [11:0] c_reduce;
    logic [32:0] m_reduce;
    bit own;
    bit cond;
    logic [31:0] exponent;
    int first;
    check_exp_t e;

    if (o.fence && !o.fence_long) exp_fence[t+FenceLatency] = o.slot;
    if (o.fence && o.fence_long) exp_fence_long[t+FenceLongLatency] = o.slot;

    if (o.check_clear) begin
      ck_fail[o.slot] = 1'b0;
      ck_known[o.slot] = 1'b1;
      ck_ref_valid[o.slot] = 1'b0;
    end

    if (o.kind == LOP_KIND_CWRITE) begin
      for (lane = 0; lane < LANES; lane++) begin
        if (o.all_lanes || o.lane == lane)
          ref_cram[lane][o.ca] = o.cwrite_data ? ref_cwreg[lane][o.slot] : exact(0);
      end
    end

    if (o.kind == LOP_KIND_MAC) begin
      if (o.clear) acc_count[o.slot][o.acc] = 0;
      acc_count[o.slot][o.acc]++;
      bus = o.bus_from_lane ? ref_wram[o.bus_lane][o.wa0] : exact({96'd0, o.bus});
      write_mask = '0;
      canonical_known = 1'b1;
      for (lane = 0; lane < LANES; lane++) begin
        own   = o.all_lanes || (o.lane == lane);
        c_own = own_c(lane, o.base, o.row);
        case (o.sel_a)
          SEL_A_WRAM: a = ref_wram[lane][o.wa0];
          SEL_A_BUS:  a = bus;
          default: begin
            if (bus.k != KExact) a = unknown();
            else a = exact({96'd0, 32'(TwoTo32 - {21'd0, c_own} - bus.v[32:0])});
          end
        endcase
        if (!own) a = exact(0);
        exponent = own_exponent(lane, o.base, o.row);
        cond = o.cond_bcast ? o.cond_bit : exponent[o.exp_index];
        case (o.sel_b)
          SEL_B_WRAM: b = ref_wram[lane][o.wa1];
          SEL_B_CRAM: b = ref_cram[lane][o.ca];
          SEL_B_ONE: b = exact(1);
          default: b = cond ? ref_wram[lane][o.wa1] : exact(1);
        endcase
        ref_acc[lane][o.slot][o.acc] =
            vadd(o.clear ? exact(0) : ref_acc[lane][o.slot][o.acc], vmul(a, b));
        if (ref_acc[lane][o.slot][o.acc].k == KExact &&
            ref_acc[lane][o.slot][o.acc].v >= (128'd1 << AccMaxBits))
          fail_msg("testbench let an accumulator pass 2^72");

        delivered[lane] = 1'b0;
        if (o.last) begin
          c_reduce = o.mod_bcast ? o.mod_c : c_own;
          m_reduce = modulus_of(c_reduce);
          partial[lane] = vreduce(ref_acc[lane][o.slot][o.acc], m_reduce);
          if (own && o.dst_wram) begin
            ref_wram[lane][o.wd] = partial[lane];
            write_mask[lane] = 1'b1;
            pending_b[int'(o.wd)] = 1'b1;
          end
          if (own && o.dst_cwreg) begin
            ref_cwreg[lane][o.slot] = partial[lane];
            cwreg_written[o.slot]   = t;
          end
          if (own && o.dst_check) begin
            delivered[lane] = 1'b1;
            if (partial[lane].k == KUnknown) canonical_known = 1'b0;
            canonical[lane] = 32'(partial[lane].v % {95'd0, m_reduce});
          end
        end
      end

      if (o.last && o.dst_wram) exp_pipe_write[t+WriteLatency] = write_mask;

      // tree
      if (o.last && o.dst_tree) begin
        tree_exp_t te;
        val_t sum;
        sum = exact(0);
        for (lane = 0; lane < LANES; lane++) sum = vadd(sum, partial[lane]);
        te.slot = o.slot;
        te.tag = o.tree_tag;
        te.m = modulus_of(o.mod_c);
        te.value = vreduce(sum, te.m);
        exp_tree[t+TreeLatency] = te;
      end

      // check unit
      if (o.last && o.dst_check) begin
        if (!canonical_known) begin
          ck_known[o.slot] = 1'b0;
        end else if (!o.check_same) begin
          for (lane = 0; lane < LANES; lane++)
          if (delivered[lane] && canonical[lane] != o.bus) ck_fail[o.slot] = 1'b1;
        end else begin
          first = -1;
          for (lane = LANES - 1; lane >= 0; lane--) if (delivered[lane]) first = lane;
          if (first >= 0 && !ck_ref_valid[o.slot]) begin
            ck_ref[o.slot] = canonical[first];
            ck_ref_valid[o.slot] = 1'b1;
          end
          for (lane = 0; lane < LANES; lane++) begin
            if (delivered[lane] && (canonical[lane] != ck_ref[o.slot] || canonical[lane] > o.bus))
              ck_fail[o.slot] = 1'b1;
          end
        end
      end
    end

    if (o.check_clear || (o.kind == LOP_KIND_MAC && o.last && o.dst_check)) begin
      for (int s = 0; s < SLOTS; s++) begin
        e.fail[s]  = ck_fail[s];
        e.known[s] = ck_known[s];
      end
      exp_check[t+CheckLatency] = e;
    end
  endtask

  // operation driver, the reference model follows the operation port
  assign op = pack(op_struct);

  initial begin : reference_follower
    forever begin
      @(negedge clk);
      #1;
      if (rst_n && op_valid) ref_apply(op_struct, cycle);
    end
  end

  task automatic issue(lop_t o);
    @(negedge clk);
    op_valid  = 1'b1;
    op_struct = o;
    #2;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      op_valid  = 1'b0;
      op_struct = '0;
    end
  endtask

  // converter write driver
  bit fc_driver_on = 0;
  bit fc_enable = 0;
  int fc_percent = 50;
  logic [LANES-1:0] fc_busy = '0;

  function automatic logic [31:0] random_word();
    case ($urandom_range(
        0, 7
    ))
      0: return 32'd0;
      1: return 32'd1;
      2: return 32'hffff_ffff;
      3: return 32'hffff_ffff - $urandom_range(0, 4095);
      default: return $urandom();
    endcase
  endfunction

  initial begin : fc_driver
    fc_wr_valid = '0;
    fc_wr_addr  = '0;
    fc_wr_data  = '0;
    forever begin
      @(negedge clk);
      if (!fc_driver_on) continue;
      for (int lane = 0; lane < LANES; lane++) begin
        if (!fc_busy[lane]) begin
          if (fc_enable && $urandom_range(0, 99) < fc_percent) begin
            fc_wr_valid[lane] = 1'b1;
            fc_wr_addr[lane*WADDR_W+:WADDR_W] =
                WADDR_W'(RegionC + $urandom_range(0, RegionSize - 1));
            fc_wr_data[lane*32+:32] = random_word();
            fc_busy[lane] = 1'b1;
          end else begin
            fc_wr_valid[lane] = 1'b0;
          end
        end
      end
      #1;
      for (int lane = 0; lane < LANES; lane++) begin
        if (fc_wr_valid[lane] && fc_wr_ready[lane]) begin
          int addr;
          addr = int'(fc_wr_addr[lane*WADDR_W+:WADDR_W]);
          ref_wram[lane][addr] = exact({96'd0, fc_wr_data[lane*32+:32]});
          pending_c[addr] = 1'b1;
          fc_busy[lane] = 1'b0;
          fc_accepts++;
        end else if (fc_wr_valid[lane]) begin
          fc_stalls++;
        end
      end
    end
  end

  // converter read driver
  rc_req_t rc_queue[$];
  bit rc_busy = 0;

  function automatic bit port1_busy(logic valid, logic [LOP_W-1:0] word);
    logic [1:0] sel_b;
    sel_b = word[LOP_SEL_B+:2];
    return valid && word[LOP_KIND+:2] == LOP_KIND_MAC && (sel_b == SEL_B_WRAM || sel_b == SEL_B_COND);
  endfunction

  initial begin : rc_driver
    rc_req_t req;
    rc_rd_valid = 1'b0;
    rc_rd_addr  = '0;
    forever begin
      @(negedge clk);
      if (!rc_busy) begin
        if (rc_queue.size() > 0) begin
          req = rc_queue.pop_front();
          rc_rd_valid = 1'b1;
          rc_rd_addr = req.addr;
          rc_busy = 1'b1;
        end else begin
          rc_rd_valid = 1'b0;
        end
      end
      #1;
      if (running) begin
        if (rc_rd_ready != !port1_busy(op_valid, op))
          fail_msg($sformatf(
                   "rc_rd_ready %0d with port 1 busy %0d", rc_rd_ready, port1_busy(op_valid, op)));
      end
      if (rc_rd_valid && rc_rd_ready) begin
        exp_rc[cycle+RcReadLatency] = req;
        rc_busy = 1'b0;
        rc_accepts++;
      end else if (rc_rd_valid) begin
        rc_stalls++;
      end
    end
  end

  // output monitor
  task automatic monitor_step();
    // fences
    if (exp_fence.exists(cycle)) begin
      expect_true(fence_valid && fence_slot == 2'(exp_fence[cycle]), $sformatf(
                  "short fence expected slot %0d, got valid %0d slot %0d",
                  exp_fence[cycle],
                  fence_valid,
                  fence_slot
                  ));
      exp_fence.delete(cycle);
      fence_seen++;
    end else if (fence_valid) begin
      fail_msg("unexpected short fence");
    end
    if (exp_fence_long.exists(cycle)) begin
      expect_true(fence_long_valid && fence_long_slot == 2'(exp_fence_long[cycle]), $sformatf(
                  "long fence expected slot %0d, got valid %0d slot %0d",
                  exp_fence_long[cycle],
                  fence_long_valid,
                  fence_long_slot
                  ));
      exp_fence_long.delete(cycle);
      fence_long_seen++;
    end else if (fence_long_valid) begin
      fail_msg("unexpected long fence");
    end

    // tree
    if (exp_tree.exists(cycle)) begin
      tree_exp_t te;
      te = exp_tree[cycle];
      expect_true(tree_valid && tree_slot == te.slot && tree_tag == te.tag, $sformatf(
                  "tree control: valid %0d slot %0d tag %0d, expected slot %0d tag %0d",
                  tree_valid,
                  tree_slot,
                  tree_tag,
                  te.slot,
                  te.tag
                  ));
      if (te.value.k == KUnknown) unknown_trees++;
      if (te.value.k != KUnknown)
        expect_true(word_matches(tree_value, te.value), $sformatf(
                    "tree value %h, expected %h mod %h", tree_value, te.value.v, te.m));
      exp_tree.delete(cycle);
      tree_seen++;
    end else if (tree_valid) begin
      fail_msg("unexpected tree result");
    end

    // check units
    if (exp_check.exists(cycle)) begin
      check_now = exp_check[cycle];
      exp_check.delete(cycle);
      expect_true(
          (check_fail & check_now.known) == (check_now.fail & check_now.known), $sformatf(
          "check_fail %b, expected %b (known %b)", check_fail, check_now.fail, check_now.known));
      if ((check_now.fail & check_now.known) != 0) check_fail_seen++;
    end else if ((check_fail & check_now.known) != (check_now.fail & check_now.known)) begin
      fail_msg($sformatf("check_fail changed to %b without a cause", check_fail));
    end

    // converter write ready against the pipeline writes
    if (running) begin
      logic [LANES-1:0] mask;
      mask = exp_pipe_write.exists(cycle) ? exp_pipe_write[cycle] : '0;
      if (exp_pipe_write.exists(cycle)) exp_pipe_write.delete(cycle);
      if (mask != 0)
        expect_true(fc_wr_ready == ~mask, $sformatf(
                    "fc_wr_ready %h with pipeline writes %h", fc_wr_ready, mask));
      else if (fc_wr_ready != '1)
        fail_msg($sformatf("fc_wr_ready %h with no pipeline write", fc_wr_ready));
    end

    // converter reads
    if (exp_rc.exists(cycle)) begin
      rc_req_t req;
      bit ok;
      req = exp_rc[cycle];
      exp_rc.delete(cycle);
      expect_true(rc_rd_data_valid, "rc_rd_data_valid missing");
      ok = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [31:0] got;
        got = rc_rd_data[lane*32+:32];
        if (ref_wram[lane][req.addr].k == KUnknown) unknown_words++;
        if (!word_matches(got, ref_wram[lane][req.addr])) begin
          ok = 1'b0;
          fail_msg($sformatf(
                   "wram lane %0d addr %0d: %h, expected %h (k %h)",
                   lane,
                   req.addr,
                   got,
                   ref_wram[lane][req.addr].v,
                   ref_wram[lane][req.addr].k
                   ));
        end
        if (req.adopt) ref_wram[lane][req.addr] = exact({96'd0, got});
      end
      if (ok) passed++;
    end else if (rc_rd_data_valid) begin
      fail_msg("unexpected rc_rd_data_valid");
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin : monitor
    forever begin
      @(negedge clk);
      #2;
      if (monitor_on) monitor_step();
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // flush helpers
  task automatic drain();
    idle(FenceLongLatency + 2);
    while (exp_fence.size() || exp_fence_long.size() || exp_tree.size() || exp_check.size() ||
           exp_pipe_write.size())
      idle(1);
  endtask

  task automatic read_rows(bit adopt, bit region_b, bit region_c);
    rc_req_t req;
    if (region_b) begin
      foreach (pending_b[addr]) begin
        req.addr  = WADDR_W'(addr);
        req.adopt = adopt;
        rc_queue.push_back(req);
      end
      pending_b.delete();
    end
    if (region_c) begin
      foreach (pending_c[addr]) begin
        req.addr  = WADDR_W'(addr);
        req.adopt = adopt;
        rc_queue.push_back(req);
      end
      pending_c.delete();
    end
    while (rc_queue.size() || rc_busy || exp_rc.size()) idle(1);
  endtask

  task automatic verify_all();
    drain();
    read_rows(1'b1, 1'b1, 1'b1);
  endtask

  task automatic fc_stop();
    fc_enable = 0;
    while (fc_busy != 0) idle(1);
  endtask

  // Fill every word through the converter write port, with the pipeline idle.
  task automatic fill_wram();
    for (int addr = 0; addr < WRAM_DEPTH; addr++) begin
      @(negedge clk);
      op_valid = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [31:0] value;
        int word;
        int channel;
        logic [32:0] m;
        value = random_word();
        word = (addr - RegionA) % WordsPerChannel;
        channel = (addr - RegionA) / WordsPerChannel;
        if (addr < RegionA + 2 * ROWS * WordsPerChannel) begin
          m = modulus_of(own_c(lane, channel % 2, channel / 2));
          case (word)
            0: value = 32'd0;
            1: value = 32'd1;
            2: value = 32'(m - 33'd1);
            3: value = 32'(m);
            4: value = 32'hffff_ffff;
            5: value = 32'(m + 33'd1);
            default: value = $urandom();
          endcase
        end
        fc_wr_valid[lane] = 1'b1;
        fc_wr_addr[lane*WADDR_W+:WADDR_W] = WADDR_W'(addr);
        fc_wr_data[lane*32+:32] = value;
        ref_wram[lane][addr] = exact({96'd0, value});
      end
      #1;
      expect_true(fc_wr_ready == '1, "fc_wr_ready low on an idle pipeline");
    end
    @(negedge clk);
    fc_wr_valid  = '0;
    fc_driver_on = 1;
  endtask

  // tests
  task automatic test_readback_all();
    rc_req_t req;
    for (int addr = 0; addr < WRAM_DEPTH; addr++) begin
      req.addr  = WADDR_W'(addr);
      req.adopt = 1'b0;
      rc_queue.push_back(req);
    end
    while (rc_queue.size() || rc_busy || exp_rc.size()) idle(1);
  endtask

  // CRAM words 0..CramRead-1 get lane-specific values through CWREG
  task automatic test_cram_fill();
    lop_t o;
    for (int word = 0; word < CramRead; word += SLOTS) begin
      for (int s = 0; s < SLOTS; s++) begin
        o = mac_op();
        o.slot = 2'(s);
        o.acc = 4'(s);
        o.sel_a = SEL_A_WRAM;
        o.wa0 = WADDR_W'(channel_word(0, 0, 6 + (word + s) % 6));
        o.sel_b = SEL_B_ONE;
        o.mod_bcast = 1'b1;
        o.mod_c = 12'd0;
        o.dst_cwreg = 1'b1;
        issue(o);
      end
      idle(WriteLatency - SLOTS);
      for (int s = 0; s < SLOTS; s++) begin
        o = '0;
        o.kind = LOP_KIND_CWRITE;
        o.slot = 2'(s);
        o.all_lanes = 1'b1;
        o.cwrite_data = 1'b1;
        o.ca = 12'(word + s);
        issue(o);
      end
    end
    idle(2);
  endtask

  // read CRAM words back through a MAC with the bus at one
  task automatic test_cram_readback(int first, int count, logic [11:0] c, int all_lanes);
    lop_t o;
    for (int word = first; word < first + count; word++) begin
      o = mac_op();
      o.slot = 2'($urandom_range(0, SLOTS - 1));
      o.acc = 4'($urandom_range(0, ACCS - 1));
      o.sel_a = SEL_A_BUS;
      o.bus = 32'd1;
      o.sel_b = SEL_B_CRAM;
      o.ca = 12'(word);
      o.mod_bcast = 1'b1;
      o.mod_c = c;
      o.all_lanes = all_lanes[0];
      o.lane = 5'($urandom_range(0, LANES - 1));
      o.dst_wram = 1'b1;
      o.wd = WADDR_W'(RegionB + (word % RegionSize));
      issue(o);
    end
    verify_all();
  endtask

  // every own modulus, with the corner operands
  task automatic test_own_moduli();
    lop_t o;
    int   dst;
    dst = RegionB;
    for (int row = 0; row < ROWS; row++) begin
      for (int base = 0; base < 2; base++) begin
        for (int wa = 0; wa < WordsPerChannel; wa++) begin
          o = mac_op();
          o.slot = 2'((row + wa) % SLOTS);
          o.acc = 4'(wa % ACCS);
          o.row = 4'(row);
          o.base = 1'(base);
          o.wa0 = WADDR_W'(channel_word(base, row, wa));
          o.wa1 = WADDR_W'(channel_word(base, row, (wa * 7 + 4) % WordsPerChannel));
          o.dst_wram = 1'b1;
          o.wd = WADDR_W'(dst);
          dst = (dst + 1 - RegionB) % RegionSize + RegionB;
          issue(o);
        end
      end
      verify_all();
    end
  endtask

  // K_MAX products of (2^32-1)^2 into one accumulator, every row and base
  task automatic test_max_accumulation();
    lop_t o;
    int   dst;
    dst = RegionB;
    for (int row = 0; row < ROWS; row++) begin
      for (int base = 0; base < 2; base++) begin
        for (int n = 0; n < K_MAX; n++) begin
          o = mac_op();
          o.slot = 2'((row * 2 + base) % SLOTS);
          o.acc = 4'(ACCS - 1);
          o.row = 4'(row);
          o.base = 1'(base);
          o.clear = (n == 0);
          o.last = (n == K_MAX - 1);
          o.wa0 = WADDR_W'(channel_word(base, row, 4));
          o.wa1 = WADDR_W'(channel_word(base, row, 4));
          o.dst_wram = o.last;
          o.dst_tree = o.last && (row == 0);
          o.mod_bcast = o.dst_tree;
          o.mod_c = 12'd0;
          o.wd = WADDR_W'(dst);
          issue(o);
        end
        dst++;
      end
    end
    verify_all();
  endtask

  // broadcast moduli, c = 0 and others, also into the tree
  task automatic test_mod_bcast();
    lop_t o;
    logic [11:0] cs[8];
    cs = '{12'd0, 12'd1, 12'd4095, 12'd5, own_c(0, 1, 1), own_c(0, 0, 1), 12'd2, 12'd3};
    for (int i = 0; i < 8; i++) begin
      for (int n = 0; n < 6; n++) begin
        o = mac_op();
        o.slot = 2'(i % SLOTS);
        o.acc = 4'(n % ACCS);
        o.clear = 1'b1;
        o.last = 1'b0;
        o.wa0 = WADDR_W'(channel_word(0, 0, 4 + n));
        o.wa1 = WADDR_W'(channel_word(1, 0, 4));
        issue(o);
        o.clear = 1'b0;
        o.last = 1'b1;
        o.wa1 = WADDR_W'(channel_word(0, 0, 3 + n));
        o.mod_bcast = 1'b1;
        o.mod_c = cs[i];
        o.dst_wram = 1'b1;
        o.dst_tree = 1'b1;
        o.tree_tag = 1'(n);
        o.wd = WADDR_W'(RegionB + i * 8 + n);
        issue(o);
      end
    end
    verify_all();
  endtask

  // operand selects: COND over every exponent bit, MSUB, bus from every lane
  task automatic test_selects();
    lop_t o;
    int   dst;
    dst = RegionB;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      o = mac_op();
      o.slot = 2'(bit_index % SLOTS);
      o.row = 4'(bit_index % ROWS);
      o.base = 1'((bit_index / ROWS) % 2);
      o.sel_a = SEL_A_BUS;
      o.bus = 32'd1;
      o.sel_b = SEL_B_COND;
      o.exp_index = 5'(bit_index);
      o.wa1 = WADDR_W'(channel_word(0, 0, 6));
      o.mod_bcast = 1'b1;
      o.mod_c = 12'd0;
      o.dst_wram = 1'b1;
      o.wd = WADDR_W'(dst++);
      issue(o);
    end
    for (int cond_bit = 0; cond_bit < 2; cond_bit++) begin
      o = mac_op();
      o.sel_a = SEL_A_WRAM;
      o.wa0 = WADDR_W'(channel_word(0, 1, 7));
      o.sel_b = SEL_B_COND;
      o.cond_bcast = 1'b1;
      o.cond_bit = 1'(cond_bit);
      o.wa1 = WADDR_W'(channel_word(0, 1, 8));
      o.row = 4'd1;
      o.dst_wram = 1'b1;
      o.wd = WADDR_W'(dst++);
      issue(o);
    end
    begin
      logic [31:0] subtrahends[6];
      subtrahends = '{32'd0, 32'd1, 32'd17, 32'(K_MAX), 32'hffff_efff, 32'hffff_f000};
      for (int i = 0; i < 6; i++) begin
        o = mac_op();
        o.slot = 2'(i % SLOTS);
        o.row = 4'(i % ROWS);
        o.base = 1'(i % 2);
        o.sel_a = SEL_A_MSUB;
        o.bus = subtrahends[i];
        o.sel_b = SEL_B_WRAM;
        o.wa1 = WADDR_W'(channel_word(1'(i % 2), i % ROWS, 6 + i));
        o.dst_wram = 1'b1;
        o.wd = WADDR_W'(dst++);
        issue(o);
        o.mod_bcast = 1'b1;
        o.mod_c = 12'd0;
        o.wd = WADDR_W'(dst++);
        issue(o);
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      o = mac_op();
      o.slot = 2'(lane % SLOTS);
      o.bus_from_lane = 1'b1;
      o.bus_lane = 5'(lane);
      o.wa0 = WADDR_W'(channel_word(0, 0, 6 + lane % 6));
      o.sel_a = (lane % 2) ? SEL_A_BUS : SEL_A_MSUB;
      o.sel_b = SEL_B_WRAM;
      o.wa1 = WADDR_W'(channel_word(0, 0, 4));
      o.dst_wram = 1'b1;
      o.dst_tree = (lane % 4) == 0;
      o.mod_bcast = o.dst_tree;
      o.mod_c = 12'(lane * 97);
      o.wd = WADDR_W'(dst++);
      issue(o);
    end
    verify_all();
  endtask

  // one lane at a time, the others accumulate nothing but still feed the tree
  task automatic test_single_lane();
    lop_t o;
    for (int lane = 0; lane < LANES; lane++) begin
      o = mac_op();
      o.slot = 2'(lane % SLOTS);
      o.acc = 4'd1;
      o.clear = 1'b1;
      o.last = 1'b0;
      o.wa0 = WADDR_W'(channel_word(0, 0, 6));
      o.wa1 = WADDR_W'(channel_word(0, 0, 7));
      issue(o);
      o.clear = 1'b0;
      o.last = 1'b1;
      o.all_lanes = 1'b0;
      o.lane = 5'(lane);
      o.wa0 = WADDR_W'(channel_word(0, 0, 4));
      o.wa1 = WADDR_W'(channel_word(0, 0, 4));
      o.mod_bcast = 1'b1;
      o.mod_c = own_c(0, 1, 0);
      o.dst_wram = 1'b1;
      o.dst_tree = 1'b1;
      o.dst_cwreg = 1'b1;
      o.wd = WADDR_W'(RegionB + lane);
      issue(o);
    end
    idle(WriteLatency);
    for (int lane = 0; lane < LANES; lane++) begin
      o = '0;
      o.kind = LOP_KIND_CWRITE;
      o.slot = 2'(lane % SLOTS);
      o.all_lanes = 1'b0;
      o.lane = 5'(lane);
      o.cwrite_data = 1'b1;
      o.ca = 12'(CramWrite + lane % SLOTS);
      if (lane >= LANES - SLOTS) issue(o);
    end
    verify_all();
    test_cram_readback(CramWrite, SLOTS, own_c(0, 1, 0), 1);
  endtask

  // CWRITE with CWRITE_DATA 0 clears a word in every lane
  task automatic test_cram_zero();
    lop_t o;
    o = '0;
    o.kind = LOP_KIND_CWRITE;
    o.all_lanes = 1'b1;
    o.cwrite_data = 1'b0;
    o.ca = 12'(CramWrite + 5);
    issue(o);
    test_cram_readback(CramWrite + 5, 1, 12'd0, 1);
  endtask

  // check units in both modes, passing and failing
  task automatic test_check();
    lop_t o;
    // EQ: bus * 1 reduced with c = 0 is the bus value everywhere
    for (int s = 0; s < SLOTS; s++) begin
      o = mac_op();
      o.slot = 2'(s);
      o.sel_a = SEL_A_BUS;
      o.bus = 32'd1;
      o.sel_b = SEL_B_ONE;
      o.mod_bcast = 1'b1;
      o.mod_c = 12'd0;
      o.dst_check = 1'b1;
      o.check_clear = 1'b1;
      issue(o);
      o.check_clear = 1'b0;
      o.bus = 32'd2;
      o.mod_c = 12'd1;
      issue(o);
      o.fence = 1'b1;
      o.bus   = 32'hffff_ffff;
      issue(o);
    end
    drain();
    // EQ failing in one lane only, then cleared
    o = mac_op();
    o.slot = 2'd1;
    o.check_clear = 1'b1;
    o.sel_a = SEL_A_BUS;
    o.bus = 32'd5;
    o.sel_b = SEL_B_ONE;
    o.dst_check = 1'b1;
    o.mod_bcast = 1'b1;
    o.mod_c = 12'd3;
    issue(o);
    o.check_clear = 1'b0;
    o.all_lanes = 1'b0;
    o.lane = 5'(LANES - 1);
    o.sel_b = SEL_B_WRAM;
    o.wa1 = WADDR_W'(channel_word(0, 0, 6));
    issue(o);
    idle(3);
    o = '0;
    o.slot = 2'd1;
    o.check_clear = 1'b1;
    issue(o);
    // SAME: one value in every lane, then a second equal one, then a larger one
    o = mac_op();
    o.slot = 2'd2;
    o.check_clear = 1'b1;
    o.check_same = 1'b1;
    o.sel_a = SEL_A_BUS;
    o.bus = 32'd9;
    o.sel_b = SEL_B_ONE;
    o.dst_check = 1'b1;
    o.mod_bcast = 1'b1;
    o.mod_c = 12'd4095;
    issue(o);
    o.check_clear = 1'b0;
    o.bus = 32'd9;
    issue(o);
    o.bus = 32'd10;
    issue(o);
    idle(2);
    // SAME with the value above the bound
    o.check_clear = 1'b1;
    o.bus = 32'd8;
    o.sel_a = SEL_A_WRAM;
    o.wa0 = WADDR_W'(channel_word(0, 0, 1));
    o.sel_b = SEL_B_CRAM;
    o.ca = 12'd0;
    issue(o);
    // SAME with own moduli: distinct canonical values fail
    o.check_clear = 1'b1;
    o.slot = 2'd0;
    o.mod_bcast = 1'b0;
    o.sel_a = SEL_A_WRAM;
    o.wa0 = WADDR_W'(channel_word(0, 0, 4));
    o.sel_b = SEL_B_ONE;
    o.bus = 32'hffff_ffff;
    issue(o);
    // SAME with own moduli: m - 1 + 1 is 0 in every channel
    o.slot = 2'd1;
    o.clear = 1'b1;
    o.last = 1'b0;
    o.dst_check = 1'b0;
    o.wa0 = WADDR_W'(channel_word(0, 0, 2));
    issue(o);
    o.clear = 1'b0;
    o.last = 1'b1;
    o.dst_check = 1'b1;
    o.wa0 = WADDR_W'(channel_word(0, 0, 1));
    o.bus = 32'd0;
    issue(o);
    drain();
  endtask

  // A short fence returns FenceLatency cycles after its operation. The
  // sequencer clears its fence count in the next cycle and registers the
  // dependent operation in the one after, so that operation issues exactly
  // WriteLatency cycles after the fenced one. It must read the new word, and
  // an operation issued one cycle earlier must still read the old one. A long
  // fence's reader issues in the fence cycle itself.
  task automatic test_fence_and_latency();
    lop_t writer;
    lop_t reader;
    lop_t early;
    int writer_cycle;
    int fence_cycle;
    logic [31:0] old_word;
    logic [31:0] new_word;
    for (int round = 0; round < 2 * SLOTS; round++) begin
      bit long_kind = round % 2;
      old_word = $urandom();
      new_word = $urandom();

      // a known old word, written well ahead
      writer = mac_op();
      writer.slot = 2'(round % SLOTS);
      writer.sel_a = SEL_A_BUS;
      writer.bus = old_word;
      writer.sel_b = SEL_B_ONE;
      writer.dst_wram = 1'b1;
      writer.mod_bcast = 1'b1;
      writer.mod_c = 12'd0;
      writer.wd = WADDR_W'(RegionB + 100 + round);
      issue(writer);
      idle(WriteLatency);

      // the fenced write of the new word
      writer.bus = new_word;
      writer.fence = 1'b1;
      writer.fence_long = long_kind;
      issue(writer);
      writer_cycle = cycle;

      reader = mac_op();
      reader.slot = 2'((round + 1) % SLOTS);
      reader.sel_a = SEL_A_WRAM;
      reader.wa0 = writer.wd;
      reader.sel_b = SEL_B_WRAM;
      reader.wa1 = writer.wd;
      reader.mod_bcast = 1'b1;
      reader.mod_c = 12'd0;
      reader.dst_wram = 1'b1;
      reader.wd = WADDR_W'(RegionB + 110 + round);
      early = reader;
      early.wd = WADDR_W'(RegionB + 130 + round);

      fence_cycle = -1;
      forever begin
        @(negedge clk);
        op_valid = 1'b0;
        if (long_kind ? fence_long_valid : fence_valid) begin
          fence_cycle = cycle;
          break;
        end
        if (cycle > writer_cycle + FenceLongLatency) break;
      end
      expect_true(fence_cycle == writer_cycle + (long_kind ? FenceLongLatency : FenceLatency),
                  $sformatf(
                  "fence of kind %0d after %0d cycles", long_kind, fence_cycle - writer_cycle));
      if (long_kind) begin
        op_valid  = 1'b1;
        op_struct = reader;
        #2;
      end else begin
        issue(early);
        issue(reader);
        expect_true(cycle == writer_cycle + WriteLatency, $sformatf(
                    "dependent read %0d cycles after the fenced write", cycle - writer_cycle));
      end

      // the reference model saw the new word at once, so give the early
      // reader the old one
      if (!long_kind) begin
        @(negedge clk);
        op_valid = 1'b0;
        for (int lane = 0; lane < LANES; lane++)
        ref_wram[lane][early.wd] = exact({96'd0, 32'(64'(old_word) * 64'(old_word))});
      end

      reader.sel_a = SEL_A_BUS;
      reader.sel_b = SEL_B_ONE;
      reader.bus_from_lane = 1'b1;
      reader.bus_lane = 5'(round % LANES);
      reader.wd = WADDR_W'(RegionB + 120 + round);
      issue(reader);
    end
    verify_all();
  endtask

  // Tree results and long fences keep their latency behind a short fence:
  // a short fence overtakes a tree result and a long fence of its own slot,
  // and a short and a long fence can return in the same cycle.
  task automatic test_fence_kinds();
    lop_t o;
    int   start;
    int   short_at;
    int   long_at;
    int   tree_at;
    int   both_at;
    for (int s = 0; s < SLOTS; s++) begin
      short_at = -1;
      long_at = -1;
      tree_at = -1;
      both_at = -1;

      // tree result, then a long fence, then a short fence, all of slot s
      o = mac_op();
      o.slot = 2'(s);
      o.acc = 4'(ACCS - 1);
      o.wa0 = WADDR_W'(channel_word(0, 0, 6));
      o.wa1 = WADDR_W'(channel_word(0, 0, 7));
      o.mod_bcast = 1'b1;
      o.mod_c = 12'd0;
      o.dst_tree = 1'b1;
      o.tree_tag = TREE_TAG_MR;
      issue(o);
      start = cycle;
      fork
        begin
          o.dst_tree = 1'b0;
          o.fence = 1'b1;
          o.fence_long = 1'b1;
          issue(o);
          o.fence_long = 1'b0;
          issue(o);

          // another slot's short fence lands on the long one
          idle(FenceLongLatency - FenceLatency - 2);
          o.slot = 2'((s + 1) % SLOTS);
          issue(o);
          idle(1);
        end
        while (cycle < start + FenceLongLatency + 2) begin
          @(negedge clk);
          #3;
          if (fence_valid && fence_slot == 2'(s) && short_at < 0) short_at = cycle;
          if (fence_long_valid && fence_long_slot == 2'(s)) long_at = cycle;
          if (tree_valid && tree_slot == 2'(s)) tree_at = cycle;
          if (fence_valid && fence_long_valid && fence_slot != fence_long_slot) both_at = cycle;
        end
      join
      expect_true(
          short_at == start + 2 + FenceLatency && tree_at == start + TreeLatency &&
                      long_at == start + 1 + FenceLongLatency && both_at == long_at,
          $sformatf(
          "slot %0d: short fence %0d, tree %0d, long fence %0d, both %0d",
          s,
          short_at - start,
          tree_at - start,
          long_at - start,
          both_at - start
          ));
    end
    drain();
  endtask

  // random operations with converter traffic on both ports
  function automatic logic [11:0] random_c();
    case ($urandom_range(
        0, 5
    ))
      0: return 12'd0;
      1: return 12'd4095;
      2:
      return own_c($urandom_range(0, LANES - 1), $urandom_range(0, 1), $urandom_range(0, ROWS - 1));
      default: return 12'($urandom_range(0, 4095));
    endcase
  endfunction

  function automatic logic [31:0] random_bus();
    case ($urandom_range(
        0, 5
    ))
      0: return 32'd0;
      1: return 32'd1;
      2: return 32'($urandom_range(0, K_MAX + 1));
      3: return 32'hffff_ffff;
      default: return $urandom();
    endcase
  endfunction

  function automatic lop_t random_op(int t);
    lop_t o;
    int   r;
    o = mac_op();
    r = $urandom_range(0, 99);
    o.slot = 2'($urandom_range(0, SLOTS - 1));
    o.fence = ($urandom_range(0, 99) < 5);
    o.fence_long = $urandom_range(0, 1);
    o.check_clear = ($urandom_range(0, 99) < 8);
    o.all_lanes = ($urandom_range(0, 99) < 85);
    o.lane = 5'($urandom_range(0, LANES - 1));
    if (r < 8) begin
      o.kind = LOP_KIND_NOP;
      return o;
    end
    if (r < 14) begin
      o.kind = LOP_KIND_CWRITE;
      o.ca = 12'(CramWrite + $urandom_range(0, 31));
      o.cwrite_data = ($urandom_range(0, 1) == 1) && (t - cwreg_written[o.slot] >= WriteLatency);
      return o;
    end
    o.row = 4'($urandom_range(0, ROWS - 1));
    o.base = 1'($urandom_range(0, 1));
    o.acc = 4'($urandom_range(0, ACCS - 1));
    o.clear = ($urandom_range(0, 99) < 30) || acc_count[o.slot][o.acc] >= K_MAX;
    o.last = ($urandom_range(0, 99) < 45);
    o.sel_a = 2'($urandom_range(0, 2));
    o.sel_b = 2'($urandom_range(0, 3));
    o.wa0 = WADDR_W'(($urandom_range(0, 3) == 0) ? $urandom_range(0, 2 * ROWS * WordsPerChannel - 1)
                     : channel_word(o.base, o.row, $urandom_range(0, WordsPerChannel - 1)));
    o.wa1 = WADDR_W'(($urandom_range(0, 3) == 0) ? $urandom_range(0, 2 * ROWS * WordsPerChannel - 1)
                     : channel_word(o.base, o.row, $urandom_range(0, WordsPerChannel - 1)));
    o.ca = 12'(($urandom_range(0, 4) == 0) ? CramWrite + $urandom_range(0, 31) :
               $urandom_range(0, CramRead - 1));
    o.cond_bcast = $urandom_range(0, 1);
    o.cond_bit = $urandom_range(0, 1);
    o.exp_index = 5'($urandom_range(0, 31));
    o.bus_from_lane = ($urandom_range(0, 99) < 30);
    o.bus_lane = 5'($urandom_range(0, LANES - 1));
    o.bus = random_bus();
    o.mod_bcast = ($urandom_range(0, 99) < 40);
    o.mod_c = random_c();
    o.dst_wram = ($urandom_range(0, 99) < 55);
    o.wd = WADDR_W'(RegionB + $urandom_range(0, RegionSize - 1));
    o.dst_tree = ($urandom_range(0, 99) < 30);
    if (o.dst_tree) o.mod_bcast = 1'b1;
    o.tree_tag   = $urandom_range(0, 1);
    o.dst_cwreg  = ($urandom_range(0, 99) < 20);
    o.dst_check  = ($urandom_range(0, 99) < 25);
    o.check_same = $urandom_range(0, 1);
    if (o.dst_check && $urandom_range(0, 1) == 1) begin
      // values that pass a check now and then
      o.sel_a = SEL_A_BUS;
      o.bus_from_lane = 1'b0;
      o.bus = $urandom_range(0, 3);
      o.sel_b = SEL_B_ONE;
      o.clear = 1'b1;
    end
    return o;
  endfunction

  task automatic test_random(int batches, int ops);
    for (int batch = 0; batch < batches; batch++) begin
      rc_req_t req;
      fc_enable  = 1;
      fc_percent = $urandom_range(20, 90);
      for (int i = 0; i < 8; i++) begin
        req.addr  = WADDR_W'($urandom_range(0, 2 * ROWS * WordsPerChannel - 1));
        req.adopt = 1'b0;
        rc_queue.push_back(req);
      end
      for (int i = 0; i < ops; i++) begin
        if ($urandom_range(0, 99) < 10) idle($urandom_range(1, 3));
        issue(random_op(cycle + 1));
        if ($urandom_range(0, 99) < 10) begin
          req.addr = WADDR_W'($urandom_range(0, 2 * ROWS * WordsPerChannel - 1));
          rc_queue.push_back(req);
        end
      end
      fc_stop();
      verify_all();
    end
  endtask

  // reset in mid-traffic, then an operation in the first cycle after it
  task automatic test_reset();
    lop_t o;
    fc_enable = 1;
    for (int i = 0; i < 30; i++) issue(random_op(cycle + 1));
    @(negedge clk);
    monitor_on = 0;
    running = 0;
    rst_n = 1'b0;
    op_valid = 1'b0;
    fc_enable = 0;
    idle(3);
    expect_true(
        fence_valid == 0 && fence_long_valid == 0 && tree_valid == 0 && check_fail == 0 &&
                rc_rd_ready == 0 &&
                fc_wr_ready == '0 && rc_rd_data_valid == 0,
        "outputs quiet in reset");
    // In-flight results may or may not have landed, so forget them.
    exp_fence.delete();
    exp_fence_long.delete();
    exp_tree.delete();
    exp_check.delete();
    exp_pipe_write.delete();
    exp_rc.delete();
    rc_queue.delete();
    rc_busy = 0;
    fc_busy = '0;
    fc_wr_valid = '0;
    rc_rd_valid = 1'b0;
    check_now = '0;
    for (int s = 0; s < SLOTS; s++) begin
      ck_fail[s] = 0;
      ck_known[s] = 1;
      ck_ref_valid[s] = 0;
      cwreg_written[s] = 0;
      for (int a = 0; a < ACCS; a++) acc_count[s][a] = K_MAX;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      for (int addr = RegionB; addr < RegionB + 2 * RegionSize; addr++)
      ref_wram[lane][addr] = unknown();
      for (int s = 0; s < SLOTS; s++) begin
        ref_cwreg[lane][s] = unknown();
        for (int a = 0; a < ACCS; a++) ref_acc[lane][s][a] = unknown();
      end
      for (int w = CramWrite; w < CramWrite + 32; w++) ref_cram[lane][w] = unknown();
    end
    pending_b.delete();
    pending_c.delete();
    @(negedge clk);
    rst_n = 1'b1;
    monitor_on = 1;
    o = mac_op();
    o.fence = 1'b1;
    o.wa0 = WADDR_W'(channel_word(0, 0, 6));
    o.wa1 = WADDR_W'(channel_word(0, 0, 7));
    o.dst_wram = 1'b1;
    o.dst_tree = 1'b1;
    o.mod_bcast = 1'b1;
    o.mod_c = 12'd0;
    o.wd = WADDR_W'(RegionB);
    op_valid = 1'b1;
    op_struct = o;
    @(negedge clk);
    running  = 1;
    op_valid = 1'b0;
    verify_all();
    for (int addr = RegionB; addr < RegionB + 2 * RegionSize; addr++) pending_b[addr] = 1'b1;
    read_rows(1'b1, 1'b1, 1'b0);
    test_random(2, 100);
  endtask

  initial begin
    int seed;
    int unused_state;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    unused_state = $urandom(seed);
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    op_valid  = 1'b0;
    op_struct = '0;
    check_now = '0;
    for (int s = 0; s < SLOTS; s++) begin
      ck_known[s] = 1;
      cwreg_written[s] = -100;
      for (int a = 0; a < ACCS; a++) acc_count[s][a] = K_MAX;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      for (int w = 0; w < CRAM_DEPTH; w++) ref_cram[lane][w] = unknown();
      for (int s = 0; s < SLOTS; s++) begin
        ref_cwreg[lane][s] = unknown();
        for (int a = 0; a < ACCS; a++) ref_acc[lane][s][a] = unknown();
      end
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    monitor_on = 1;
    @(negedge clk);
    running = 1;

    $display("lanes %0d, classes %0d, k_max %0d, wram %0d words, seed %0d", LANES, CLASSES, K_MAX,
             WRAM_DEPTH, seed);
    expect_true(
        dut.WRITE_LATENCY == WriteLatency && dut.CHECK_LATENCY == CheckLatency &&
                dut.TREE_LATENCY == TreeLatency && dut.FENCE_LATENCY == FenceLatency &&
                dut.FENCE_LONG_LATENCY == FenceLongLatency &&
                dut.RC_READ_LATENCY == RcReadLatency,
        "published latencies");

    fill_wram();
    test_readback_all();
    test_cram_fill();
    test_cram_readback(0, CramRead, 12'd0, 1);
    test_cram_readback(0, 16, own_c(3 % LANES, 0, 0), 0);
    test_own_moduli();
    test_max_accumulation();
    test_mod_bcast();
    test_selects();
    test_single_lane();
    test_cram_zero();
    test_check();
    test_fence_and_latency();
    test_fence_kinds();
    test_random(60, 200);
    test_reset();
    drain();

    $display("fc writes %0d accepted, %0d stalled; rc reads %0d accepted, %0d stalled", fc_accepts,
             fc_stalls, rc_accepts, rc_stalls);
    $display("tree results %0d, short fences %0d, long fences %0d, failing checks %0d", tree_seen,
             fence_seen, fence_long_seen, check_fail_seen);
    $display("words read with no expected value %0d, such tree results %0d", unknown_words,
             unknown_trees);
    expect_true(fc_stalls > 0 && rc_stalls > 0 && check_fail_seen > 0, "handshake coverage");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "lane array test failed");
    $finish;
  end

endmodule
