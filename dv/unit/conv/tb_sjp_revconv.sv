// Unit testbench of the reverse converter. Processes that wait on the clock
// sample the design at the falling edge, so no handshake depends on the order
// of the rising-edge processes.
module tb_sjp_revconv;
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  `include "sjp_tables.vh"

  localparam WORD = 32;
  localparam WIDE = MAX_BITS + 128;
  localparam LANE_LATENCY = 4;
  localparam KS_LATENCY = 3;
  typedef bit [WIDE-1:0] wide_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // request port
  logic rc_req_valid = 1'b0;
  logic [VEC_W-1:0] rc_req_vec;
  logic [CLASS_W-1:0] rc_req_class;
  logic [WORDS_W-1:0] rc_req_words;
  logic [KS_ADDR_W-1:0] rc_req_n_addr;
  logic [ADDR_W-1:0] rc_req_dst;
  logic rc_req_ready;
  logic rc_done;
  logic rc_bus_error;
  logic rc_abort = 1'b0;

  // lane read port
  logic rc_rd_valid;
  logic [WADDR_W-1:0] rc_rd_addr;
  logic rc_rd_ready;
  logic rc_rd_data_valid;
  logic [LANES*WORD-1:0] rc_rd_data;

  // key store client
  logic rc_ks_req_valid;
  logic rc_ks_req_write;
  logic [KS_ADDR_W-1:0] rc_ks_req_addr;
  logic [63:0] rc_ks_req_wdata;
  logic rc_ks_req_ready;
  logic rc_ks_rsp_valid;
  logic [63:0] rc_ks_rsp_data;

  // write client
  logic rc_wr_req_valid;
  logic [ADDR_W-1:0] rc_wr_req_addr;
  logic [WORDS_W:0] rc_wr_req_words;
  logic rc_wr_req_ready;
  logic rc_wr_data_valid;
  logic [63:0] rc_wr_data;
  logic rc_wr_data_strobe_off;
  logic rc_wr_data_ready;
  logic rc_wr_done = 1'b0;
  logic rc_wr_error = 1'b0;

  sjp_revconv #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rc_req_valid(rc_req_valid),
      .rc_req_vec(rc_req_vec),
      .rc_req_class(rc_req_class),
      .rc_req_words(rc_req_words),
      .rc_req_n_addr(rc_req_n_addr),
      .rc_req_dst(rc_req_dst),
      .rc_req_ready(rc_req_ready),
      .rc_done(rc_done),
      .rc_bus_error(rc_bus_error),
      .rc_abort(rc_abort),
      .rc_rd_valid(rc_rd_valid),
      .rc_rd_addr(rc_rd_addr),
      .rc_rd_ready(rc_rd_ready),
      .rc_rd_data_valid(rc_rd_data_valid),
      .rc_rd_data(rc_rd_data),
      .rc_ks_req_valid(rc_ks_req_valid),
      .rc_ks_req_write(rc_ks_req_write),
      .rc_ks_req_addr(rc_ks_req_addr),
      .rc_ks_req_wdata(rc_ks_req_wdata),
      .rc_ks_req_ready(rc_ks_req_ready),
      .rc_ks_rsp_valid(rc_ks_rsp_valid),
      .rc_ks_rsp_data(rc_ks_rsp_data),
      .rc_wr_req_valid(rc_wr_req_valid),
      .rc_wr_req_addr(rc_wr_req_addr),
      .rc_wr_req_words(rc_wr_req_words),
      .rc_wr_req_ready(rc_wr_req_ready),
      .rc_wr_data_valid(rc_wr_data_valid),
      .rc_wr_data(rc_wr_data),
      .rc_wr_data_strobe_off(rc_wr_data_strobe_off),
      .rc_wr_data_ready(rc_wr_data_ready),
      .rc_wr_done(rc_wr_done),
      .rc_wr_error(rc_wr_error)
  );

  // stall settings, in percent of cycles that refuse
  int lane_stall = 30;
  int ks_stall = 30;
  int wr_stall = 30;
  bit inject_error = 1'b0;

  // lane array read port
  logic [WORD-1:0] wram[LANES][WRAM_DEPTH];
  logic [LANE_LATENCY:1] lane_pipe_valid;
  logic [WADDR_W-1:0] lane_pipe_addr[LANE_LATENCY:1];
  logic lane_ready_q;

  always @(posedge clk) lane_ready_q <= ($urandom_range(99) >= lane_stall);
  assign rc_rd_ready = lane_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lane_pipe_valid <= '0;
    else begin
      lane_pipe_valid[1] <= rc_rd_valid && rc_rd_ready;
      lane_pipe_addr[1]  <= rc_rd_addr;
      for (int stage = 2; stage <= LANE_LATENCY; stage++) begin
        lane_pipe_valid[stage] <= lane_pipe_valid[stage-1];
        lane_pipe_addr[stage]  <= lane_pipe_addr[stage-1];
      end
    end
  end

  assign rc_rd_data_valid = lane_pipe_valid[LANE_LATENCY];
  always_comb
    for (int lane = 0; lane < LANES; lane++)
      rc_rd_data[lane*WORD+:WORD] = wram[lane][lane_pipe_addr[LANE_LATENCY]];

  // key store client
  logic [63:0] key_store[KS_DEPTH];
  logic [KS_LATENCY:1] ks_pipe_valid;
  logic [KS_ADDR_W-1:0] ks_pipe_addr[KS_LATENCY:1];
  logic ks_ready_q;

  always @(posedge clk) ks_ready_q <= ($urandom_range(99) >= ks_stall);
  assign rc_ks_req_ready = ks_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ks_pipe_valid <= '0;
    else begin
      ks_pipe_valid[1] <= rc_ks_req_valid && rc_ks_req_ready;
      ks_pipe_addr[1]  <= rc_ks_req_addr;
      for (int stage = 2; stage <= KS_LATENCY; stage++) begin
        ks_pipe_valid[stage] <= ks_pipe_valid[stage-1];
        ks_pipe_addr[stage]  <= ks_pipe_addr[stage-1];
      end
    end
  end

  assign rc_ks_rsp_valid = ks_pipe_valid[KS_LATENCY];
  assign rc_ks_rsp_data  = key_store[ks_pipe_addr[KS_LATENCY]];

  // write client
  logic wr_req_ready_q;
  logic wr_data_ready_q;
  int write_requests;
  int write_words;
  int beats_seen;
  logic [63:0] beat_data[$];
  bit beat_strobe_off[$];
  longint cycle = 0;
  longint abort_cycle = -1;
  longint beat_offer_cycle = -1;
  int late_strobed_beats;

  always @(posedge clk) begin
    wr_req_ready_q  <= ($urandom_range(99) >= wr_stall);
    wr_data_ready_q <= ($urandom_range(99) >= wr_stall);
  end
  assign rc_wr_req_ready  = wr_req_ready_q;
  assign rc_wr_data_ready = wr_data_ready_q && (write_requests != 0);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rc_wr_req_valid && rc_wr_req_ready) begin
      write_requests <= write_requests + 1;
      write_words <= int'(rc_wr_req_words);
    end
    if (rc_wr_data_valid && beat_offer_cycle < 0) beat_offer_cycle <= cycle;
    if (rc_wr_data_valid && rc_wr_data_ready) begin
      beat_data.push_back(rc_wr_data);
      beat_strobe_off.push_back(rc_wr_data_strobe_off);
      beats_seen <= beats_seen + 1;
      beat_offer_cycle <= -1;
      // A strobed beat after an abort must have been offered before it.
      if (!rc_wr_data_strobe_off && abort_cycle >= 0) begin
        if ((beat_offer_cycle < 0 ? cycle : beat_offer_cycle) > abort_cycle)
          late_strobed_beats <= late_strobed_beats + 1;
      end
    end
  end

  // B response after the last beat
  initial begin
    forever begin
      @(negedge clk);
      if (write_requests != 0 && beats_seen == write_words && !rc_wr_done) begin
        repeat ($urandom_range(6, 1)) @(posedge clk);
        rc_wr_error <= inject_error;
        rc_wr_done  <= 1'b1;
        @(posedge clk);
        rc_wr_done  <= 1'b0;
        rc_wr_error <= 1'b0;
        wait (write_requests == 0);
      end
    end
  end

  // reference arithmetic
  function automatic wide_t random_wide(int bits);
    wide_t value = '0;
    for (int chunk = 0; chunk * 32 < bits; chunk++) value[chunk*32+:32] = $urandom;
    if (bits < WIDE) value &= (wide_t'(1) << bits) - 1;
    return value;
  endfunction

  function automatic wide_t modulus_of(int channel);
    return (wide_t'(1) << 32) - wide_t'(sjp_modulus_c(9'(2 * channel)));
  endfunction

  // The simulator limits wide division, so the model divides by shift and subtract.
  function automatic int bit_length(wide_t value);
    for (int position = WIDE - 1; position >= 0; position--)
    if (value[position]) return position + 1;
    return 0;
  endfunction

  function automatic wide_t mod_wide(wide_t value, wide_t divisor);
    int span = bit_length(value) - bit_length(divisor);
    for (int shift = span; shift >= 0; shift--)
    if (value >= (divisor << shift)) value -= divisor << shift;
    return value;
  endfunction

  function automatic wide_t times_small(wide_t value, int factor);
    wide_t product = '0;
    for (int position = 0; position < 32; position++)
    if (factor[position]) product += value << position;
    return product;
  endfunction

  function automatic longint unsigned mod_word(wide_t value, longint unsigned modulus);
    longint unsigned remainder = 0;
    for (int chunk = WIDE / 32 - 1; chunk >= 0; chunk--)
    remainder = ((remainder << 32) | longint'(value[chunk*32+:32])) % modulus;
    return remainder;
  endfunction

  int request_accepts = 0;
  always @(posedge clk) if (rc_req_valid && rc_req_ready) request_accepts <= request_accepts + 1;

  // Cycle watchdogs. The converter is idle when a case starts, so it takes the
  // request within a few cycles. A conversion of k channels needs about k^2
  // cycles with the stalls of this testbench, and we allow 8k^2.
  localparam int RequestLimit = 100;
  localparam int ChannelLimit = 8;

  int seed = 1;
  bit request_now = 1'b0;
  int passed = 0;
  int failed = 0;
  longint measured_cycles;

  // place X as pseudo-residues in vector vec, N in the key store, then convert
  task automatic run_case(input string name, input int bits, input wide_t n_value,
                          input wide_t x_value, input int abort_mode);
    int classes = (bits + 32 * LANES - 1) / (32 * LANES);
    int k = LANES * classes + 1;
    int words = bits / 64;
    int vec = $urandom_range(NVEC - 1);
    int bank = $urandom_range(BANKS - 1);
    int n_addr = bank * KS_BANK_WORDS + KS_N;
    wide_t expected = mod_wide(x_value, n_value);
    int errors = 0;
    longint start_cycle;
    string reason = "";
    bit reset_seen = 1'b0;
    int accepts_before;
    longint offered;
    int limit = ChannelLimit * k * k;

    // residues
    for (int lane = 0; lane < LANES; lane++)
      for (int address = 0; address < WRAM_DEPTH; address++) wram[lane][address] = $urandom;
    for (int channel = 0; channel < k; channel++) begin
      wide_t modulus = modulus_of(channel);
      wide_t residue = wide_t'(mod_word(x_value, longint'(modulus[32:0])));
      int lane = channel % LANES;
      int row = channel / LANES;
      if (residue < (wide_t'(1) << 32) - modulus && $urandom_range(1)) residue += modulus;
      wram[lane][vec*VEC_WORDS+row] = residue[31:0];
    end

    // modulus
    for (int address = 0; address < KS_DEPTH; address++) key_store[address] = {$urandom, $urandom};
    for (int word = 0; word < words; word++) key_store[n_addr+word] = n_value[word*64+:64];

    // request
    beat_data.delete();
    beat_strobe_off.delete();
    beats_seen = 0;
    write_requests = 0;
    abort_cycle = -1;
    late_strobed_beats = 0;
    if (!request_now) @(posedge clk);
    request_now = 1'b0;
    rc_req_vec <= VEC_W'(vec);
    rc_req_class <= CLASS_W'(classes);
    rc_req_words <= WORDS_W'(words);
    rc_req_n_addr <= KS_ADDR_W'(n_addr);
    rc_req_dst <= ADDR_W'($urandom & 32'hffff_fff8);
    accepts_before = request_accepts;
    offered = cycle;
    rc_req_valid <= 1'b1;
    wait (request_accepts != accepts_before || cycle > offered + RequestLimit);
    if (request_accepts == accepts_before) $fatal(1, "%s: S=%0d request not accepted", name, bits);
    start_cycle = cycle;
    rc_req_valid <= 1'b0;

    // aborts: 1 in the digit phase, 2 in mid-write; resets: 3 early, 4 in mid-write
    fork
      begin
        if (abort_mode == 1) begin
          repeat ($urandom_range(k * 4, 50)) @(negedge clk);
          rc_abort <= 1'b1;
          abort_cycle = cycle;
        end else if (abort_mode == 2) begin
          // abort while a beat waits, so its payload must stay as offered
          do begin
            @(negedge clk);
            if (cycle > start_cycle + limit) $fatal(1, "%s: no beat held in mid-write", name);
          end while (beats_seen < words / 2 || !rc_wr_data_valid || rc_wr_data_ready);
          rc_abort <= 1'b1;
          abort_cycle = cycle;
        end else if (abort_mode >= 3) begin
          if (abort_mode == 3) repeat ($urandom_range(k * 8, 20)) @(posedge clk);
          else
            do begin
              @(posedge clk);
              if (cycle > start_cycle + limit) $fatal(1, "%s: write not half done", name);
            end while (beats_seen < words / 2);
          rst_n <= 1'b0;
          repeat (3) @(posedge clk);
          rst_n <= 1'b1;
          reset_seen = 1'b1;
        end
      end
      begin
        fork
          begin
            do @(negedge clk); while (!rc_done && !reset_seen);
          end
          begin
            repeat (limit) @(posedge clk);
            $fatal(1, "%s: S=%0d not done after %0d cycles", name, bits, limit);
          end
        join_any
        disable fork;
      end
    join
    measured_cycles = cycle - start_cycle;
    rc_abort <= 1'b0;

    // after a reset the next request goes out in the first cycle
    if (abort_mode >= 3) begin
      if (reason == "") passed++;
      else failed++;
      write_requests = 0;
      request_now = 1'b1;
      return;
    end

    // checks
    if (reason != "") errors++;
    else if (abort_mode == 1) begin
      if (write_requests != 0 && beats_seen != words) begin
        errors++;
        reason = "write after abort incomplete";
      end
      for (int beat = 0; beat < beat_data.size(); beat++)
      if (!beat_strobe_off[beat] && beat_data[beat] != expected[beat*64+:64]) begin
        errors++;
        reason = "strobed beat wrong after early abort";
      end
    end else begin
      if (write_requests != 1 || rc_wr_req_addr[2:0] != 3'b000) begin
        errors++;
        reason = "write request";
      end
      if (beat_data.size() != words) begin
        errors++;
        reason = $sformatf("%0d beats for %0d words", beat_data.size(), words);
      end else
        for (int beat = 0; beat < words; beat++) begin
          if (abort_mode == 2) begin
            if (!beat_strobe_off[beat] && beat_data[beat] != expected[beat*64+:64]) begin
              errors++;
              reason = $sformatf("beat %0d wrong before abort", beat);
            end
          end else if (beat_strobe_off[beat] || beat_data[beat] != expected[beat*64+:64]) begin
            errors++;
            reason = $sformatf("beat %0d: got %h expected %h", beat, beat_data[beat],
                               expected[beat*64+:64]);
          end
        end
      if (abort_mode == 2 && late_strobed_beats != 0) begin
        errors++;
        reason = "strobed beat offered after abort";
      end
      if (abort_mode == 2 && !beat_strobe_off[words-1]) begin
        errors++;
        reason = "last beat strobed after abort";
      end
      if (rc_bus_error != inject_error) begin
        errors++;
        reason = "bus error flag";
      end
    end
    if (errors == 0) passed++;
    else begin
      failed++;
      $display("FAIL %s: S=%0d %s", name, bits, reason);
    end
    write_requests = 0;
    repeat ($urandom_range(5)) @(posedge clk);
  endtask

  // N of exactly the given length, odd
  function automatic wide_t random_modulus(int length);
    wide_t value = random_wide(length);
    value[length-1] = 1'b1;
    value[0] = 1'b1;
    return value;
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    for (int bits = 1024; bits <= MAX_BITS; bits += 512) begin
      automatic int classes = (bits + 32 * LANES - 1) / (32 * LANES);
      automatic int k = LANES * classes + 1;
      automatic wide_t n_value = random_modulus(bits);
      automatic wide_t bound = times_small(n_value, k + 2);

      $display("S=%0d: k=%0d, N of %0d bits, low word %h", bits, k, bit_length(n_value),
               n_value[63:0]);
      run_case("zero", bits, n_value, '0, 0);
      run_case("x = n", bits, n_value, n_value, 0);
      run_case("x = (k+2)n - 1", bits, n_value, bound - 1, 0);
      for (int trial = 0; trial < 4; trial++)
      run_case("random", bits, n_value, mod_wide(random_wide(bits + 8), bound), 0);
      for (int trial = 0; trial < 2; trial++) begin
        automatic wide_t short_n = random_modulus(bits - $urandom_range(70, 1));
        run_case("short n", bits, short_n, mod_wide(
                 random_wide(bits + 8), times_small(short_n, k + 2)), 0);
      end
      run_case("below n", bits, n_value, mod_wide(random_wide(bits), n_value), 0);
    end

    // small moduli take the exact division
    run_case("n = 3", 1024, wide_t'(3), wide_t'(3 * (LANES + 2) + 2), 0);
    run_case("n of 15 bits", 1024, wide_t'(32'h4001), wide_t'(32'h4001 * 20 + 5), 0);
    run_case("n of 17 bits", 1024, wide_t'(32'h1_0001), wide_t'(32'h1_0001 * (LANES + 2) - 1), 0);

    // bus error on the write
    inject_error = 1'b1;
    begin
      automatic wide_t n_value = random_modulus(1024);
      run_case("bus error", 1024, n_value, random_wide(1000), 0);
    end
    inject_error = 1'b0;

    // aborts
    for (int trial = 0; trial < 3; trial++) begin
      automatic wide_t n_value = random_modulus(MAX_BITS);
      run_case("abort in digits", MAX_BITS, n_value, mod_wide(random_wide(MAX_BITS), n_value), 1);
      run_case("abort mid-write", MAX_BITS, n_value, mod_wide(random_wide(MAX_BITS), n_value), 2);
    end

    // resets in mid-traffic, each followed by a request in the first cycle
    for (int trial = 0; trial < 2; trial++) begin
      automatic wide_t n_value = random_modulus(MAX_BITS);
      automatic wide_t small_n = random_modulus(1024);
      run_case("reset early", MAX_BITS, n_value, mod_wide(random_wide(MAX_BITS), n_value), 3);
      run_case("first cycle after reset", 1024, small_n, random_wide(1000), 0);
      run_case("reset mid-write", MAX_BITS, n_value, mod_wide(random_wide(MAX_BITS), n_value), 4);
      run_case("first cycle after reset", 1024, small_n, random_wide(1000), 0);
    end

    // next job after the aborts
    begin
      automatic wide_t n_value = random_modulus(1536);
      run_case("after abort", 1536, n_value, random_wide(1530), 0);
    end

    // cycles of a 2,048-bit conversion without stalls
    lane_stall = 0;
    ks_stall   = 0;
    wr_stall   = 0;
    begin
      automatic wide_t n_value = random_modulus(2048);
      run_case("2048 timing", 2048, n_value, random_wide(2040), 0);
      $display("reverse conversion, 2048 bits, LANES=%0d: %0d cycles", LANES, measured_cycles);
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
