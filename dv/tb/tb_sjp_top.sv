// Top-level testbench of sjp_top
`timescale 1ns / 1ps

module tb_sjp_top;
  import sjp_tb_pkg::*;

  parameter int LANES = 32;
  parameter int CONTEXTS = 16;
  parameter int MAX_BITS = 4096;

  logic clk = 0;
  logic rst_n = 1;
  longint unsigned cycle = 0;
  longint unsigned cycle_limit = 20_000_000;
  int reset_cycles = 0;
  logic reset_window;
  logic sampled_high_once;
  logic sampled_high_twice;
  logic sampled_high_thrice;

  always #5 clk = ~clk;

  // Reset falls at 1 ns rather than starting low. A level held from time 0
  // has no falling edge, so the flip-flops would keep their random initial
  // state until the first clock edge and the checkers would see it.
  initial #1 rst_n = 0;

  sjp_axil_if host_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sjp_axi_if mem_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sjp_top #(
      .LANES   (LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .irq           (host_if.irq),
      .s_axil_awaddr (host_if.awaddr),
      .s_axil_awprot (host_if.awprot),
      .s_axil_awvalid(host_if.awvalid),
      .s_axil_awready(host_if.awready),
      .s_axil_wdata  (host_if.wdata),
      .s_axil_wstrb  (host_if.wstrb),
      .s_axil_wvalid (host_if.wvalid),
      .s_axil_wready (host_if.wready),
      .s_axil_bresp  (host_if.bresp),
      .s_axil_bvalid (host_if.bvalid),
      .s_axil_bready (host_if.bready),
      .s_axil_araddr (host_if.araddr),
      .s_axil_arprot (host_if.arprot),
      .s_axil_arvalid(host_if.arvalid),
      .s_axil_arready(host_if.arready),
      .s_axil_rdata  (host_if.rdata),
      .s_axil_rresp  (host_if.rresp),
      .s_axil_rvalid (host_if.rvalid),
      .s_axil_rready (host_if.rready),
      .m_axi_awaddr  (mem_if.awaddr),
      .m_axi_awlen   (mem_if.awlen),
      .m_axi_awsize  (mem_if.awsize),
      .m_axi_awburst (mem_if.awburst),
      .m_axi_awcache (mem_if.awcache),
      .m_axi_awprot  (mem_if.awprot),
      .m_axi_awvalid (mem_if.awvalid),
      .m_axi_awready (mem_if.awready),
      .m_axi_wdata   (mem_if.wdata),
      .m_axi_wstrb   (mem_if.wstrb),
      .m_axi_wlast   (mem_if.wlast),
      .m_axi_wvalid  (mem_if.wvalid),
      .m_axi_wready  (mem_if.wready),
      .m_axi_bresp   (mem_if.bresp),
      .m_axi_bvalid  (mem_if.bvalid),
      .m_axi_bready  (mem_if.bready),
      .m_axi_araddr  (mem_if.araddr),
      .m_axi_arlen   (mem_if.arlen),
      .m_axi_arsize  (mem_if.arsize),
      .m_axi_arburst (mem_if.arburst),
      .m_axi_arcache (mem_if.arcache),
      .m_axi_arprot  (mem_if.arprot),
      .m_axi_arvalid (mem_if.arvalid),
      .m_axi_arready (mem_if.arready),
      .m_axi_rdata   (mem_if.rdata),
      .m_axi_rresp   (mem_if.rresp),
      .m_axi_rlast   (mem_if.rlast),
      .m_axi_rvalid  (mem_if.rvalid),
      .m_axi_rready  (mem_if.rready)
  );

  // Backdoor layout of the key store and the constant RAMs
  localparam int KS_BANK_WORDS = 6 * (MAX_BITS / 64);
  localparam int CLASSES = MAX_BITS / (32 * LANES);
  localparam int ROWS = CLASSES + 1;
  localparam int K_MAX = LANES * CLASSES + 1;
  localparam int CRAM_BANK = 2 * CLASSES * K_MAX + 2 * (CLASSES + 1) * ROWS + CLASSES * 5 * ROWS;
  localparam int CRAM_BANK_WORDS = 16 * ROWS;

  int cram_probe_bank = -1;
  int cram_nonzero[LANES];

  function automatic int keystore_nonzero_words(int bank);
    int count = 0;
    for (int w = 0; w < KS_BANK_WORDS; w++)
    if (dut.u_keystore.u_ram.g_model.ram_array[bank*KS_BANK_WORDS+w] !== '0) count++;
    return count;
  endfunction

  // Each lane counts the non-zero words of the probed bank once per cycle
  for (genvar l = 0; l < LANES; l++) begin : g_cram_probe
    always @(negedge clk) begin
      if (cram_probe_bank >= 0) begin
        // a block variable is static, so it is cleared here and not in its declaration
        int count;
        count = 0;
        for (int w = 0; w < CRAM_BANK_WORDS; w++)
        if (dut.u_lane_array.g_lane[l].u_lane.u_cram.g_model.ram_array[
                  CRAM_BANK + cram_probe_bank * CRAM_BANK_WORDS + w] !== '0)
          count++;
        cram_nonzero[l] = count;
      end
    end
  end

  // Backdoor layout of the working RAM, the redundant store and the key store scratch
  localparam int VEC_WORDS = 2 * ROWS;
  localparam int CTX_VECS = 11;
  localparam int SLOT_VECS = 3;
  localparam int SETUP_VECS = 12;
  localparam int SLOTS = 4;
  localparam int VEC_SLOT_BASE = CONTEXTS * CTX_VECS;
  localparam int VEC_SETUP_BASE = VEC_SLOT_BASE + SLOTS * SLOT_VECS;
  localparam int NVEC = VEC_SETUP_BASE + SETUP_VECS;
  localparam int WRAM_DEPTH = 2048;
  localparam int RS_DEPTH = (LANES >= 32) ? 1024 : 256;
  localparam int KS_SCRATCH_BASE = 2 * CONTEXTS * KS_BANK_WORDS;
  localparam int KS_SCRATCH_WORDS = MAX_BITS / 64 + 2;
  localparam int KS_DEPTH = KS_SCRATCH_BASE + CONTEXTS * KS_SCRATCH_WORDS + MAX_BITS / 128 + 1;
  localparam int RESIDUE_KINDS = 9;

  int wram_probe_low = -1;
  int wram_probe_high = 0;
  int wram_nonzero[LANES];

  // Each lane counts the words of the probed range that are non-zero in either copy
  for (genvar l = 0; l < LANES; l++) begin : g_wram_probe
    always @(negedge clk) begin
      if (wram_probe_low >= 0) begin
        int count;
        count = 0;
        for (int a = wram_probe_low; a < wram_probe_high; a++)
        if (dut.u_lane_array.g_lane[l].u_lane.u_wram.u_copy0.g_model.ram_array[a] !== '0 ||
            dut.u_lane_array.g_lane[l].u_lane.u_wram.u_copy1.g_model.ram_array[a] !== '0)
          count++;
        wram_nonzero[l] = count;
      end
    end
  end

  // Non-zero words of working RAM [low, high) summed over the lanes
  task automatic wram_count(int low, int high, output int words);
    foreach (wram_nonzero[l]) wram_nonzero[l] = -1;
    wram_probe_high = high;
    wram_probe_low  = low;
    @(negedge clk);
    @(negedge clk);
    wram_probe_low = -1;
    words = 0;
    foreach (wram_nonzero[l]) words += (wram_nonzero[l] < 0) ? 1 : wram_nonzero[l];
  endtask

  task automatic wram_nonzero_all(output int words);
    wram_count(0, WRAM_DEPTH, words);
  endtask

  function automatic int rs_nonzero_words(int low, int high);
    int count = 0;
    for (int r = low; r < high; r++)
    if (dut.u_seq.u_redundant.u_store.g_model.ram_array[r] !== '0) count++;
    return count;
  endfunction

  function automatic int keystore_range_nonzero(int low, int high);
    int count = 0;
    for (int w = low; w < high; w++)
    if (dut.u_keystore.u_ram.g_model.ram_array[w] !== '0) count++;
    return count;
  endfunction

  localparam int SCRIPT_REGISTERS = 10;

  // The m_r script registers of one slot, in the order of script_register_name
  function automatic void script_registers(int slot, output logic [31:0] registers[SCRIPT_REGISTERS]);
    case (slot)
      0: registers = '{dut.u_seq.u_redundant.g_slot[0].rc_x, dut.u_seq.u_redundant.g_slot[0].rc_y,
                       dut.u_seq.u_redundant.g_slot[0].rc_x2, dut.u_seq.u_redundant.g_slot[0].rc_y2,
                       dut.u_seq.u_redundant.g_slot[0].rc_n, dut.u_seq.u_redundant.g_slot[0].rc_h,
                       dut.u_seq.u_redundant.g_slot[0].rc_s, dut.u_seq.u_redundant.g_slot[0].rc_sigma,
                       dut.u_seq.u_redundant.g_slot[0].rc_z, dut.u_seq.u_redundant.g_slot[0].rc_q};
      1: registers = '{dut.u_seq.u_redundant.g_slot[1].rc_x, dut.u_seq.u_redundant.g_slot[1].rc_y,
                       dut.u_seq.u_redundant.g_slot[1].rc_x2, dut.u_seq.u_redundant.g_slot[1].rc_y2,
                       dut.u_seq.u_redundant.g_slot[1].rc_n, dut.u_seq.u_redundant.g_slot[1].rc_h,
                       dut.u_seq.u_redundant.g_slot[1].rc_s, dut.u_seq.u_redundant.g_slot[1].rc_sigma,
                       dut.u_seq.u_redundant.g_slot[1].rc_z, dut.u_seq.u_redundant.g_slot[1].rc_q};
      2: registers = '{dut.u_seq.u_redundant.g_slot[2].rc_x, dut.u_seq.u_redundant.g_slot[2].rc_y,
                       dut.u_seq.u_redundant.g_slot[2].rc_x2, dut.u_seq.u_redundant.g_slot[2].rc_y2,
                       dut.u_seq.u_redundant.g_slot[2].rc_n, dut.u_seq.u_redundant.g_slot[2].rc_h,
                       dut.u_seq.u_redundant.g_slot[2].rc_s, dut.u_seq.u_redundant.g_slot[2].rc_sigma,
                       dut.u_seq.u_redundant.g_slot[2].rc_z, dut.u_seq.u_redundant.g_slot[2].rc_q};
      default:
      registers = '{dut.u_seq.u_redundant.g_slot[3].rc_x, dut.u_seq.u_redundant.g_slot[3].rc_y,
                    dut.u_seq.u_redundant.g_slot[3].rc_x2, dut.u_seq.u_redundant.g_slot[3].rc_y2,
                    dut.u_seq.u_redundant.g_slot[3].rc_n, dut.u_seq.u_redundant.g_slot[3].rc_h,
                    dut.u_seq.u_redundant.g_slot[3].rc_s, dut.u_seq.u_redundant.g_slot[3].rc_sigma,
                    dut.u_seq.u_redundant.g_slot[3].rc_z, dut.u_seq.u_redundant.g_slot[3].rc_q};
    endcase
  endfunction

  function automatic string script_register_name(int index);
    string names[SCRIPT_REGISTERS] = '{
        "rc_x", "rc_y", "rc_x2", "rc_y2", "rc_n", "rc_h", "rc_s", "rc_sigma", "rc_z", "rc_q"
    };
    return names[index];
  endfunction

  // Non-zero m_r script registers of one slot
  function automatic int script_nonzero(int slot);
    logic [31:0] registers[SCRIPT_REGISTERS];
    int count = 0;
    script_registers(slot, registers);
    foreach (registers[i]) if (registers[i] !== '0) count++;
    return count;
  endfunction

  function automatic string residue_kind_name(int kind);
    case (kind)
      0: return "the context's working vectors";
      1: return "the context's redundant store entries";
      2: return "the context's key store scratch";
      3: return "key setup's working vectors";
      4: return "the service slot's temporaries";
      5: return "key setup's redundant store entries";
      6: return "the service slot's script registers";
      7: return "the job slots' temporaries";
      default: return "the job slots' script registers";
    endcase
  endfunction

  // What a private job of context c may leave, by kind
  task automatic residue_job_words(int c, output int words[RESIDUE_KINDS]);
    words = '{default: 0};
    wram_count(c * CTX_VECS * VEC_WORDS, (c + 1) * CTX_VECS * VEC_WORDS, words[0]);
    words[1] = rs_nonzero_words(c * CTX_VECS, (c + 1) * CTX_VECS);
    words[2] = keystore_range_nonzero(KS_SCRATCH_BASE + c * KS_SCRATCH_WORDS,
                                      KS_SCRATCH_BASE + (c + 1) * KS_SCRATCH_WORDS);
  endtask

  // What a private load may leave, by kind
  task automatic residue_load_words(output int words[RESIDUE_KINDS]);
    words = '{default: 0};
    wram_count(VEC_SETUP_BASE * VEC_WORDS, NVEC * VEC_WORDS, words[3]);
    wram_count((VEC_SLOT_BASE + 3 * SLOT_VECS) * VEC_WORDS, VEC_SETUP_BASE * VEC_WORDS, words[4]);
    words[5] = rs_nonzero_words(VEC_SETUP_BASE, NVEC);
    words[6] = script_nonzero(3);
  endtask

  // What the job slots may leave
  task automatic residue_slot_words(output int words[RESIDUE_KINDS]);
    words = '{default: 0};
    wram_count(VEC_SLOT_BASE * VEC_WORDS, (VEC_SLOT_BASE + 3 * SLOT_VECS) * VEC_WORDS, words[7]);
    for (int s = 0; s < 3; s++) words[8] += script_nonzero(s);
  endtask

  sjp_env env;
  int passed = 0;
  int failed = 0;
  string current_test = "";
  longint unsigned test_start = 0;

  // Watchdog on each test
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - test_start > cycle_limit) begin
      $display("FAIL %s (watchdog: no end after %0d cycles, %0d errors)", current_test,
               cycle_limit, error_count);
      $display("memory: %0d read and %0d write bursts, %0d and %0d beats, %0d reads open",
               env.mem.bursts_read, env.mem.bursts_written, env.mem.beats_read,
               env.mem.beats_written, env.mem.read_queue.size());
      env.sb.report_left();
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Reset window: rst_n low, then edges 1 and 2 at which it is sampled high
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sampled_high_once   <= 1'b0;
      sampled_high_twice  <= 1'b0;
      sampled_high_thrice <= 1'b0;
    end else begin
      sampled_high_once   <= 1'b1;
      sampled_high_twice  <= sampled_high_once;
      sampled_high_thrice <= sampled_high_twice;
    end
  end

  assign reset_window = !rst_n || !sampled_high_thrice;

  always @(negedge clk) begin
    #2;
    if (reset_window && reset_cycles > 0) begin
      if (host_if.awready || host_if.wready || host_if.bvalid || host_if.arready ||
          host_if.rvalid || host_if.irq)
        tb_error("register port not idle in the reset window");
      if (mem_if.awvalid || mem_if.wvalid || mem_if.bready || mem_if.arvalid || mem_if.rready)
        tb_error("memory port not idle in the reset window");
    end
  end

  task automatic apply_reset(int cycles = 8);
    @(posedge clk);
    #3;
    rst_n = 0;
    reset_cycles++;
    env.host.drive_idle();
    env.reset_model();
    repeat (cycles) @(negedge clk);
    rst_n = 1;
  endtask

  `include "tests/sjp_tests.svh"
  `include "tests/sjp_perf_tests.svh"
  `include "tests/sjp_bound_tests.svh"
  `include "tests/sjp_private_tests.svh"
  `include "tests/sjp_bank_tests.svh"
  `include "tests/sjp_abort_tests.svh"
  `include "tests/sjp_corner_tests.svh"
  `include "tests/sjp_same_cycle_tests.svh"
  `include "tests/sjp_residue_tests.svh"

  task automatic run_test(string name);
    int errors_before = error_count;
    current_test = name;
    test_start   = cycle;
    $display("[%0t] ---- %s", $time, name);
    env.mem.clear_errors();
    env.mem.restore_speed();
    if (debug) $display("[%0t] reset", $time);
    apply_reset();
    if (debug) $display("[%0t] reset done", $time);
    case (name)
      "registers": test_registers();
      "reset_and_ready": test_reset_and_ready();
      "key_load_commit_1024": test_key_load_commit_1024();
      "rsa_public_1024": test_rsa_public_1024();
      "rsa_public_sizes": test_rsa_public_sizes();
      "exponents": test_exponents();
      "no_key": test_no_key();
      "bad_command": test_bad_command();
      "queue_full": test_queue_full();
      "cpl_queue_full": test_cpl_queue_full();
      "key_invalid": test_key_invalid();
      "input_range": test_input_range();
      "bus_error": test_bus_error();
      "abort_waiting": test_abort_waiting();
      "abort_running": test_abort_running();
      "abort_load": test_abort_load();
      "abort_after_load": test_abort_after_load();
      "reset_mid_traffic": test_reset_mid_traffic();
      "random": test_random();
      "perf_product_2048": test_perf_product_2048();
      "perf_half_rate": test_perf_half_rate();
      "perf_key_setup_loaded": test_perf_key_setup_loaded();
      "load_commit_order": test_load_commit_order();
      "load_waits_own_slot": test_load_waits_own_slot();
      "no_active_two_loads": test_no_active_two_loads();
      "abort_load_slow_memory": test_abort_load_slow_memory();
      "abort_after_swap": test_abort_after_swap();
      "reset_during_job": test_reset_during_job();
      "abort_writeback": test_abort_writeback();
      "modulus_at_bound": test_modulus_at_bound();
      "rsa_private_sizes": test_rsa_private_sizes();
      "private_corners": test_private_corners();
      "verify_fail": test_verify_fail();
      "private_key_invalid": test_private_key_invalid();
      "private_commit_abort": test_private_commit_abort();
      "random_private": test_random_private();
      "perf_crt_2048": test_perf_crt_2048();
      "perf_crt_key_setup_loaded": test_perf_crt_key_setup_loaded();
      "crt_timing": test_crt_timing();
      "two_loaders": test_two_loaders();
      "zeroize_after_commit": test_zeroize_after_commit();
      "private_key_fields": test_private_key_fields();
      "exponents_all_classes": test_exponents_all_classes();
      "abort_cpl_full": test_abort_cpl_full();
      "abort_neighbours": test_abort_neighbours();
      "random_abort": test_random_abort();
      "private_corner_sizes": test_private_corner_sizes();
      "same_cycle_registers": test_same_cycle_registers();
      "same_cycle_ready": test_same_cycle_ready();
      "same_cycle_abort": test_same_cycle_abort();
      "private_residues": test_private_residues();
      "slot_residues": test_slot_residues();
      "slot_residue_endings": test_slot_residue_endings();
      "private_neighbour": test_private_neighbour();
      "reset_residues": test_reset_residues();
      "reset_mid_load": test_reset_mid_load();
      "clear_beside_load": test_clear_beside_load();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
    env.sb.report_left();
    $display("%s: %0d completions checked, %0d results compared", name, env.sb.checked,
             env.sb.compared);
    env.sb.checked  = 0;
    env.sb.compared = 0;
    if (error_count == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, error_count - errors_before);
    end
  endtask

  initial begin
    string test_list = "all";
    string names[$];
    string all_tests[$] = '{
        "registers",
        "reset_and_ready",
        "key_load_commit_1024",
        "rsa_public_1024",
        "rsa_public_sizes",
        "exponents",
        "no_key",
        "bad_command",
        "queue_full",
        "cpl_queue_full",
        "key_invalid",
        "input_range",
        "bus_error",
        "abort_waiting",
        "abort_running",
        "abort_load",
        "abort_after_load",
        "reset_mid_traffic",
        "random",
        "load_commit_order",
        "load_waits_own_slot",
        "no_active_two_loads",
        "abort_load_slow_memory",
        "abort_after_swap",
        "reset_during_job",
        "abort_writeback",
        "modulus_at_bound",
        "rsa_private_sizes",
        "private_corners",
        "verify_fail",
        "private_key_invalid",
        "private_commit_abort",
        "random_private"
    };
    int seed = 1;
    longint unsigned limit;

    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    else void'($urandom(seed));
    if ($value$plusargs("MAX_CYCLES=%d", limit)) cycle_limit = limit;
    void'($value$plusargs("TEST=%s", test_list));
    debug = $test$plusargs("DEBUG");

    env   = new(host_if, mem_if, LANES, CONTEXTS, MAX_BITS);
    env.host.drive_idle();
    fork
      env.mem.run();
      env.host.count_edges();
    join_none

    if (test_list == "all") names = all_tests;
    else begin
      string item = "";
      foreach (test_list[i]) begin
        if (test_list[i] == ",") begin
          names.push_back(item);
          item = "";
        end else item = {item, string'(test_list[i])};
      end
      if (item != "") names.push_back(item);
    end

    $display("build LANES=%0d CONTEXTS=%0d MAX_BITS=%0d seed %0d", LANES, CONTEXTS, MAX_BITS, seed);
    foreach (names[i]) run_test(names[i]);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
