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
  logic rc_req_sink_ks = 1'b0;
  logic rc_req_exact = 1'b0;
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
      .rc_req_sink_ks(rc_req_sink_ks),
      .rc_req_exact(rc_req_exact),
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
  // A read takes its word when it is accepted and a write lands then, which
  // keeps the order of the single-port store.
  logic [63:0] key_store[KS_DEPTH];
  logic [KS_LATENCY:1] ks_pipe_valid;
  logic [63:0] ks_pipe_data[KS_LATENCY:1];
  logic ks_ready_q;
  int ks_reads;
  int ks_writes;

  always @(posedge clk) ks_ready_q <= ($urandom_range(99) >= ks_stall);
  assign rc_ks_req_ready = ks_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ks_pipe_valid <= '0;
    else begin
      ks_pipe_valid[1] <= rc_ks_req_valid && rc_ks_req_ready && !rc_ks_req_write;
      ks_pipe_data[1]  <= key_store[rc_ks_req_addr];
      if (rc_ks_req_valid && rc_ks_req_ready) begin
        if (rc_ks_req_write) begin
          key_store[rc_ks_req_addr] <= rc_ks_req_wdata;
          ks_writes <= ks_writes + 1;
        end else ks_reads <= ks_reads + 1;
      end
      for (int stage = 2; stage <= KS_LATENCY; stage++) begin
        ks_pipe_valid[stage] <= ks_pipe_valid[stage-1];
        ks_pipe_data[stage]  <= ks_pipe_data[stage-1];
      end
    end
  end

  assign rc_ks_rsp_valid = ks_pipe_valid[KS_LATENCY];
  assign rc_ks_rsp_data  = ks_pipe_data[KS_LATENCY];

  // write client
  logic wr_req_ready_q;
  logic wr_data_ready_q;
  int write_requests;
  int write_words;
  int beats_seen;
  int responses_sent;
  logic [63:0] beat_data[$];
  bit beat_strobe_off[$];
  longint cycle = 0;
  longint abort_cycle = -1;
  longint fault_cycle = -1;
  longint beat_offer_cycle = -1;
  int late_strobed_beats;
  int late_fault_beats;
  int writes_at_fault;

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
      write_words <= write_words + int'(rc_wr_req_words);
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
      // A fault takes the strobes off from the second cycle after it.
      if (!rc_wr_data_strobe_off && fault_cycle >= 0) begin
        if ((beat_offer_cycle < 0 ? cycle : beat_offer_cycle) > fault_cycle + 1)
          late_fault_beats <= late_fault_beats + 1;
      end
    end
  end

  // B response after the last beat of each request
  initial begin
    forever begin
      @(negedge clk);
      if (responses_sent < write_requests && beats_seen == write_words && !rc_wr_done) begin
        // a fixed delay without stalls, so that the measured cycles repeat
        repeat ((wr_stall == 0) ? 1 : $urandom_range(6, 1)) @(posedge clk);
        rc_wr_error <= inject_error;
        rc_wr_done  <= 1'b1;
        @(posedge clk);
        rc_wr_done  <= 1'b0;
        rc_wr_error <= 1'b0;
        responses_sent = responses_sent + 1;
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

  // internal RAMs
  // After every conversion each word of them and of the output FIFO must be
  // zero, or as it was when reset last ended, because a reset in mid-conversion
  // leaves them as they are and their power-up contents are random.
  localparam int ValueDepth = (K_MAX + 1) / 2;
  logic [31:0] digit_base[K_MAX];
  logic [63:0] state_base[K_MAX];
  logic [63:0] value_base[ValueDepth];
  logic [127:0] result_base[OPERAND_WORDS];
  logic [63:0] fifo_base[4];
  int dirty_conversions = 0;

  always @(posedge rst_n) begin
    for (int entry = 0; entry < K_MAX; entry++) begin
      digit_base[entry] = dut.u_mrc.u_digit_ram.g_model.ram_array[entry];
      state_base[entry] = dut.u_mrc.u_state_ram.g_model.ram_array[entry];
    end
    for (int entry = 0; entry < ValueDepth; entry++)
      value_base[entry] = dut.u_recon.u_value_ram.g_model.ram_array[entry];
    for (int entry = 0; entry < OPERAND_WORDS; entry++)
      result_base[entry] = dut.u_recon.u_final.u_result_ram.g_model.ram_array[entry];
    for (int entry = 0; entry < 4; entry++) fifo_base[entry] = dut.u_recon.u_final.out_fifo[entry];
  end

  function automatic string ram_residue();
    logic [127:0] word;
    for (int entry = 0; entry < K_MAX; entry++) begin
      word = 128'(dut.u_mrc.u_digit_ram.g_model.ram_array[entry]);
      if (word != 0 && word != 128'(digit_base[entry]))
        return $sformatf("digit RAM entry %0d left %h", entry, word);
      word = 128'(dut.u_mrc.u_state_ram.g_model.ram_array[entry]);
      if (word != 0 && word != 128'(state_base[entry]))
        return $sformatf("state RAM entry %0d left %h", entry, word);
    end
    for (int entry = 0; entry < ValueDepth; entry++) begin
      word = 128'(dut.u_recon.u_value_ram.g_model.ram_array[entry]);
      if (word != 0 && word != 128'(value_base[entry]))
        return $sformatf("value RAM entry %0d left %h", entry, word);
    end
    for (int entry = 0; entry < OPERAND_WORDS; entry++) begin
      word = dut.u_recon.u_final.u_result_ram.g_model.ram_array[entry];
      if (word != 0 && word != result_base[entry])
        return $sformatf("result RAM entry %0d left %h", entry, word);
    end
    for (int entry = 0; entry < 4; entry++) begin
      word = 128'(dut.u_recon.u_final.out_fifo[entry]);
      if (word != 0 && word != 128'(fifo_base[entry]))
        return $sformatf("output FIFO entry %0d left %h", entry, word);
    end
    return "";
  endfunction

  // every done, back-to-back ones included
  always @(negedge clk) begin
    if (rst_n && rc_done) begin
      automatic string residue = ram_residue();
      if (residue != "") begin
        dirty_conversions++;
        $display("%0d: %s", cycle, residue);
      end
    end
  end

  int request_accepts = 0;
  int done_count = 0;
  always @(posedge clk) begin
    if (rc_req_valid && rc_req_ready) request_accepts <= request_accepts + 1;
    if (rc_done) done_count <= done_count + 1;
  end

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

  // N of exactly the given length, odd
  function automatic wide_t random_modulus(int length);
    wide_t value = random_wide(length);
    value[length-1] = 1'b1;
    value[0] = 1'b1;
    return value;
  endfunction

  // X as pseudo-residues of the k channels of vector vec
  task automatic place_vector(input int vec, input int k, input wide_t x_value);
    for (int channel = 0; channel < k; channel++) begin
      wide_t modulus = modulus_of(channel);
      wide_t residue = wide_t'(mod_word(x_value, longint'(modulus[32:0])));
      int lane = channel % LANES;
      int row = channel / LANES;
      if (residue < (wide_t'(1) << 32) - modulus && $urandom_range(1)) residue += modulus;
      wram[lane][vec*VEC_WORDS+row] = residue[31:0];
    end
  endtask

  task automatic clear_write_counts();
    beat_data.delete();
    beat_strobe_off.delete();
    beats_seen = 0;
    write_requests = 0;
    write_words = 0;
    responses_sent = 0;
    ks_reads = 0;
    ks_writes = 0;
  endtask

  // A sink request's result must be in the key store at dst, and every other
  // word as it was.
  function automatic string check_key_store(logic [63:0] snapshot[KS_DEPTH], int dst, int words,
                                            wide_t expected);
    for (int address = 0; address < KS_DEPTH; address++) begin
      if (address >= dst && address < dst + words) begin
        if (key_store[address] !== expected[(address-dst)*64+:64])
          return $sformatf(
              "key store word %0d: got %h expected %h",
              address - dst,
              key_store[address],
              expected[(address-dst)*64+:64]
          );
      end else if (key_store[address] !== snapshot[address])
        return $sformatf("key store word %0d changed outside the result", address);
    end
    return "";
  endfunction

  // One conversion of X from a random vector of the given class. The modulus
  // goes into field n_field of a random bank (nothing for an exact request),
  // and a sink request writes at key store address dst_ks.
  // aborts: 1 in the digit phase, 2 in mid-write, 5 in the key store writes;
  // resets: 3 early, 4 in mid-write; faults: 6 in mid-write, 7 at the write
  // request, 8 in the key store writes, 9 in the reconstruction
  task automatic run_conversion(input string name, input int classes, input int words,
                                input wide_t n_value, input int n_field, input wide_t x_value,
                                input int abort_mode, input bit sink, input bit exact,
                                input int dst_ks);
    int k = LANES * classes + 1;
    int vec = $urandom_range(NVEC - 1);
    int bank = $urandom_range(BANKS - 1);
    int n_addr = bank * KS_BANK_WORDS + n_field;
    wide_t expected = exact ? x_value : mod_wide(x_value, n_value);
    logic [63:0] snapshot[KS_DEPTH];
    int errors = 0;
    longint start_cycle;
    string reason = "";
    bit reset_seen = 1'b0;
    bit fault_point = 1'b0;
    int accepts_before;
    longint offered;
    int limit = ChannelLimit * k * k;
    string residue;

    for (int lane = 0; lane < LANES; lane++)
      for (int address = 0; address < WRAM_DEPTH; address++) wram[lane][address] = $urandom;
    place_vector(vec, k, x_value);
    for (int address = 0; address < KS_DEPTH; address++) key_store[address] = {$urandom, $urandom};
    if (!exact)
      for (int word = 0; word < words; word++) key_store[n_addr+word] = n_value[word*64+:64];
    snapshot = key_store;

    // request
    clear_write_counts();
    abort_cycle = -1;
    fault_cycle = -1;
    late_strobed_beats = 0;
    late_fault_beats = 0;
    if (!request_now) @(posedge clk);
    request_now = 1'b0;
    rc_req_vec <= VEC_W'(vec);
    rc_req_class <= CLASS_W'(classes);
    rc_req_words <= WORDS_W'(words);
    rc_req_n_addr <= KS_ADDR_W'(n_addr);
    rc_req_dst <= sink ? ADDR_W'(dst_ks) : ADDR_W'($urandom & 32'hffff_fff8);
    rc_req_sink_ks <= sink;
    rc_req_exact <= exact;
    accepts_before = request_accepts;
    offered = cycle;
    rc_req_valid <= 1'b1;
    wait (request_accepts != accepts_before || cycle > offered + RequestLimit);
    if (request_accepts == accepts_before)
      $fatal(1, "%s: %0d words, request not accepted", name, words);
    start_cycle = cycle;
    rc_req_valid   <= 1'b0;
    // the mode is taken at the accept
    rc_req_sink_ks <= 1'($urandom);
    rc_req_exact   <= 1'($urandom);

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
        end else if (abort_mode == 5) begin
          do @(negedge clk); while (ks_writes < words / 2);
          rc_abort <= 1'b1;
          abort_cycle = cycle;
        end else if (abort_mode >= 6) begin
          // the reconstruction in its unused state for one cycle, while a beat
          // or a key store write waits where the sink stalls
          do begin
            @(negedge clk);
            if (cycle > start_cycle + limit) $fatal(1, "%s: fault point not reached", name);
            case (abort_mode)
              6:
              fault_point = beats_seen >= words / 2 &&
                  (wr_stall == 0 || (rc_wr_data_valid && !rc_wr_data_ready));
              7: fault_point = rc_wr_req_valid;
              8:
              fault_point = ks_writes >= words / 2 &&
                  (ks_stall == 0 || (rc_ks_req_valid && rc_ks_req_write && !rc_ks_req_ready));
              default:
              fault_point = dut.u_recon.rec_state == 3'd1 && dut.u_recon.horner_channel < k / 2;
            endcase
          end while (!fault_point);
          writes_at_fault = ks_writes;
          fault_cycle = cycle;
          force dut.u_recon.rec_state = 3'd7;
          @(negedge clk);
          release dut.u_recon.rec_state;
        end else if (abort_mode == 3 || abort_mode == 4) begin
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
            $fatal(1, "%s: %0d words, not done after %0d cycles", name, words, limit);
          end
        join_any
        disable fork;
      end
    join
    measured_cycles = cycle - start_cycle;
    rc_abort <= 1'b0;
    residue = reset_seen ? "" : ram_residue();

    // after a reset the next request goes out in the first cycle
    if (abort_mode == 3 || abort_mode == 4) begin
      if (reason == "") passed++;
      else failed++;
      clear_write_counts();
      request_now = 1'b1;
      return;
    end

    // checks
    if (reason != "") errors++;
    else if (exact && ks_reads != 0) begin
      errors++;
      reason = $sformatf("%0d key store reads in an exact conversion", ks_reads);
    end else if (abort_mode >= 6) begin
      reason = fault_ending(abort_mode, sink, dst_ks, words, expected, snapshot);
      if (reason != "") errors++;
    end else if (sink) begin
      // an abort never stops a conversion into the key store
      if (write_requests != 0 || beat_data.size() != 0) begin
        errors++;
        reason = "AXI write in a key store conversion";
      end else if (ks_writes != words) begin
        errors++;
        reason = $sformatf("%0d key store writes for %0d words", ks_writes, words);
      end else if (rc_bus_error) begin
        errors++;
        reason = "bus error flag";
      end else begin
        reason = check_key_store(snapshot, dst_ks, words, expected);
        if (reason != "") errors++;
      end
    end else if (ks_writes != 0) begin
      errors++;
      reason = "key store written";
    end else if (abort_mode == 1) begin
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
    if (errors == 0 && residue != "") begin
      errors++;
      reason = residue;
    end
    if (errors == 0) passed++;
    else begin
      failed++;
      $display("FAIL %s: class %0d, %0d words: %s", name, classes, words, reason);
    end
    clear_write_counts();
    repeat ($urandom_range(5)) @(posedge clk);
  endtask

  // A faulted conversion ends with its error bit. The burst it requested
  // still gets every beat and its response, and a key store result stops
  // within the writes already under way, each of them correct.
  function automatic string fault_ending(int mode, bit sink, int dst, int words, wide_t expected,
                                         logic [63:0] snapshot[KS_DEPTH]);
    if (!rc_bus_error) return "no error bit after the fault";
    if (mode == 9) begin
      if (write_requests != 0 || beat_data.size() != 0 || ks_writes != 0)
        return "result written after a fault in the reconstruction";
      return "";
    end
    if (sink) begin
      if (write_requests != 0 || beat_data.size() != 0)
        return "AXI write in a key store conversion";
      if (ks_writes >= words || ks_writes > writes_at_fault + 3)
        return $sformatf("%0d key store writes, %0d at the fault", ks_writes, writes_at_fault);
      return check_key_store(snapshot, dst, ks_writes, expected);
    end
    if (ks_writes != 0) return "key store written";
    if (write_requests != 1 || responses_sent != 1) return "write request or response";
    if (beat_data.size() != words)
      return $sformatf("%0d beats for %0d words", beat_data.size(), words);
    for (int beat = 0; beat < words; beat++) begin
      if (!beat_strobe_off[beat] && beat_data[beat] != expected[beat*64+:64])
        return $sformatf("strobed beat %0d wrong", beat);
      if (beat_strobe_off[beat] && beat_data[beat] != 64'd0)
        return $sformatf("beat %0d without strobes carries data", beat);
    end
    if (late_fault_beats != 0) return "strobed beat offered after the fault";
    if (!beat_strobe_off[words-1]) return "last beat strobed after the fault";
    return "";
  endfunction

  function automatic int class_of(int bits);
    return (bits + 32 * LANES - 1) / (32 * LANES);
  endfunction

  // the public case: N of S bits in its own class, result written over AXI
  task automatic run_case(input string name, input int bits, input wide_t n_value,
                          input wide_t x_value, input int abort_mode);
    run_conversion(name, class_of(bits), bits / 64, n_value, KS_N, x_value, abort_mode, 1'b0, 1'b0,
                   0);
  endtask

  // a random context's scratch area, h or a_q
  function automatic int scratch_address(bit exact);
    return KS_SCRATCH_BASE + $urandom_range(CONTEXTS - 1) * KS_SCRATCH_WORDS +
        (exact ? KS_SCRATCH_A : KS_SCRATCH_H);
  endfunction

  // h modulo a prime of S/2 bits, in the class of S/2 bits
  task automatic run_prime(input string name, input int bits, input wide_t p_value,
                           input wide_t h_value, input int abort_mode, input bit sink);
    run_conversion(name, class_of(bits / 2), bits / 128, p_value, KS_P, h_value, abort_mode, sink,
                   1'b0, scratch_address(1'b0));
  endtask

  // a_q exactly, S/128 + 1 words from a vector of the given class
  task automatic run_exact(input string name, input int bits, input int classes, input wide_t value,
                           input int abort_mode, input bit sink);
    run_conversion(name, classes, bits / 128 + 1, '0, KS_N, value, abort_mode, sink, 1'b1,
                   scratch_address(1'b1));
  endtask

  // Requests of every kind, each presented in the cycle after the previous
  // accept, so every one waits for the converter and starts as it goes idle.
  task automatic run_stream(input string name, input int count);
    int kinds[] = new[count];
    int vecs[] = new[count];
    int classes[] = new[count];
    int words[] = new[count];
    int n_addrs[] = new[count];
    int dsts[] = new[count];
    wide_t expected[] = new[count];
    logic [63:0] snapshot[KS_DEPTH];
    string reason = "";
    int beat = 0;
    int axi_requests = 0;
    int store_words = 0;
    int accepts_before;
    int done_before;
    int dirty_before = dirty_conversions;
    longint start_cycle = cycle;

    for (int lane = 0; lane < LANES; lane++)
      for (int address = 0; address < WRAM_DEPTH; address++) wram[lane][address] = $urandom;
    for (int address = 0; address < KS_DEPTH; address++) key_store[address] = {$urandom, $urandom};
    for (int item = 0; item < count; item++) begin
      // 0 public, 1 prime into the key store, 2 exact into the key store,
      // 3 exact over AXI, 4 prime over AXI
      int bits = 1024 + 512 * $urandom_range((MAX_BITS - 1024) / 512);
      wide_t n_value;
      wide_t x_value;
      int k;
      kinds[item] = (item < 5) ? item : $urandom_range(4);
      vecs[item] = item;
      n_addrs[item] = 2 * item * KS_BANK_WORDS + ((kinds[item] == 0) ? KS_N : KS_P);
      dsts[item] = KS_SCRATCH_BASE + item * KS_SCRATCH_WORDS +
          ((kinds[item] == 2) ? KS_SCRATCH_A : KS_SCRATCH_H);
      case (kinds[item])
        0: begin
          classes[item] = class_of(bits);
          words[item] = bits / 64;
          n_value = random_modulus(bits);
        end
        default: begin
          classes[item] = class_of(bits / 2);
          words[item] = (kinds[item] == 2 || kinds[item] == 3) ? bits / 128 + 1 : bits / 128;
          n_value = random_modulus(bits / 2);
        end
      endcase
      k = LANES * classes[item] + 1;
      if (kinds[item] == 2 || kinds[item] == 3) begin
        x_value = mod_wide(random_wide(bits / 2 + 8), times_small(n_value, k + 1));
        expected[item] = x_value;
      end else begin
        x_value = mod_wide(random_wide(bits / 2 * ((kinds[item] == 0) ? 2 : 1) + 8),
                           times_small(n_value, k + 2));
        expected[item] = mod_wide(x_value, n_value);
        for (int word = 0; word < words[item]; word++)
        key_store[n_addrs[item]+word] = n_value[word*64+:64];
      end
      place_vector(vecs[item], k, x_value);
    end
    snapshot = key_store;
    clear_write_counts();

    @(posedge clk);
    done_before = done_count;
    for (int item = 0; item < count; item++) begin
      rc_req_vec <= VEC_W'(vecs[item]);
      rc_req_class <= CLASS_W'(classes[item]);
      rc_req_words <= WORDS_W'(words[item]);
      rc_req_n_addr <= KS_ADDR_W'(n_addrs[item]);
      rc_req_sink_ks <= (kinds[item] == 1 || kinds[item] == 2);
      rc_req_exact <= (kinds[item] == 2 || kinds[item] == 3);
      rc_req_dst <= (kinds[item] == 1 || kinds[item] == 2) ? ADDR_W'(dsts[item]) :
          ADDR_W'(32'h10000 * (item + 1));
      accepts_before = request_accepts;
      rc_req_valid <= 1'b1;
      wait (request_accepts != accepts_before);
    end
    rc_req_valid <= 1'b0;
    fork
      begin
        do @(negedge clk); while (done_count != done_before + count);
      end
      begin
        repeat (count * 40000) @(posedge clk);
        reason = "timeout";
      end
    join_any
    disable fork;
    measured_cycles = cycle - start_cycle;
    repeat (8) @(posedge clk);

    // results in order, AXI beats and key store words
    if (reason == "") begin
      for (int item = 0; item < count; item++) begin
        if (kinds[item] == 1 || kinds[item] == 2) begin
          store_words += words[item];
          for (int word = 0; word < words[item]; word++) begin
            if (key_store[dsts[item]+word] !== expected[item][word*64+:64])
              reason = $sformatf("item %0d word %0d in the key store", item, word);
            snapshot[dsts[item]+word] = expected[item][word*64+:64];
          end
        end else begin
          axi_requests++;
          for (int word = 0; word < words[item]; word++) begin
            if (beat >= beat_data.size() || beat_data[beat] != expected[item][word*64+:64])
              reason = $sformatf("item %0d beat %0d", item, word);
            beat++;
          end
        end
      end
      if (beat != beat_data.size()) reason = "extra beats";
      if (write_requests != axi_requests) reason = "write request count";
      if (ks_writes != store_words) reason = "key store write count";
      for (int address = 0; address < KS_DEPTH; address++)
      if (key_store[address] !== snapshot[address])
        reason = "key store written outside the results";
      if (dirty_conversions != dirty_before)
        reason = $sformatf("%0d conversions left words in the RAMs", dirty_conversions - dirty_before);
    end
    if (reason == "") passed++;
    else begin
      failed++;
      $display("FAIL %s: %s", name, reason);
    end
    clear_write_counts();
  endtask

  // Faults in every phase of the write and in the reconstruction, each
  // followed by conversions that must come out right, first with the stalls
  // and then without them.
  task automatic run_faults();
    for (int trial = 0; trial < 2; trial++) begin
      automatic wide_t n_value = random_modulus(MAX_BITS);
      automatic wide_t small_n = random_modulus(1024);
      automatic wide_t p_value = random_modulus(MAX_BITS / 2);
      automatic int classes = class_of(MAX_BITS / 2);
      automatic wide_t bound = times_small(p_value, LANES * classes + 3);

      lane_stall = trial ? 0 : 30;
      ks_stall   = trial ? 0 : 30;
      wr_stall   = trial ? 0 : 30;
      run_case("fault in the reconstruction", MAX_BITS, n_value, mod_wide(
               random_wide(MAX_BITS), n_value), 9);
      run_case("after a fault", 1024, small_n, random_wide(1000), 0);
      run_case("fault at the write request", MAX_BITS, n_value, mod_wide(
               random_wide(MAX_BITS), n_value), 7);
      run_prime("after a fault, key store", MAX_BITS, p_value, bound - 1, 0, 1'b1);
      run_case("fault in mid-write", MAX_BITS, n_value, mod_wide(random_wide(MAX_BITS), n_value),
               6);
      run_exact("after a fault, exact", MAX_BITS, classes, bound - 1 - p_value, 0, 1'b0);
      run_prime("fault in mid-store", MAX_BITS, p_value, bound - 1, 8, 1'b1);
      run_case("after a fault", MAX_BITS, n_value, mod_wide(random_wide(MAX_BITS), n_value), 0);
      run_exact("fault in mid-store, exact", MAX_BITS, classes, bound - 1 - p_value, 8, 1'b1);
      run_exact("after a fault, exact", MAX_BITS, classes, bound - 1 - p_value, 0, 1'b1);
    end
    run_stream("back to back after the faults", CONTEXTS);
  endtask

  // every case of the normal run
  task automatic run_all();
    for (int bits = 1024; bits <= MAX_BITS; bits += 512) begin
      automatic int classes = class_of(bits);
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

    // h modulo p of S/2 bits, in the primes' class, whose range is far wider than p
    for (int bits = 1024; bits <= MAX_BITS; bits += 512) begin
      automatic int classes = class_of(bits / 2);
      automatic int k = LANES * classes + 1;
      automatic wide_t p_value = random_modulus(bits / 2);
      automatic wide_t bound = times_small(p_value, k + 2);
      automatic wide_t top_p = (wide_t'(1) << (bits / 2)) - 1;

      $display("S=%0d: primes in class %0d, k=%0d", bits, classes, k);
      run_prime("h = 0", bits, p_value, '0, 0, 1'b1);
      run_prime("h = p - 1", bits, p_value, p_value - 1, 0, 1'b1);
      run_prime("h = p", bits, p_value, p_value, 0, 1'b0);
      run_prime("h = (k+2)p - 1", bits, p_value, bound - 1, 0, 1'b1);
      run_prime("h = (k+2)p - 1 over AXI", bits, p_value, bound - 1, 0, 1'b0);
      for (int trial = 0; trial < 4; trial++)
      run_prime("random h", bits, p_value, mod_wide(random_wide(bits / 2 + 8), bound), 0, trial[0]);
      run_prime("p at the top of its size", bits, top_p, times_small(top_p, k + 2) - 1, 0, 1'b1);
    end

    // a_q exactly, below (k+1)q for q of S/2 bits
    for (int bits = 1024; bits <= MAX_BITS; bits += 512) begin
      automatic int classes = class_of(bits / 2);
      automatic int k = LANES * classes + 1;
      automatic wide_t q_value = random_modulus(bits / 2);
      automatic wide_t bound = times_small(q_value, k + 1);
      automatic wide_t top_q = (wide_t'(1) << (bits / 2)) - 1;

      run_exact("a = 0", bits, classes, '0, 0, 1'b1);
      run_exact("a = (k+1)q - 1", bits, classes, bound - 1, 0, 1'b1);
      run_exact("a = (k+1)q - 1 over AXI", bits, classes, bound - 1, 0, 1'b0);
      run_exact("a = q", bits, classes, q_value, 0, 1'b0);
      for (int trial = 0; trial < 3; trial++)
      run_exact("random a", bits, classes, mod_wide(random_wide(bits / 2 + 8), bound), 0, trial[0]);
      run_exact("q at the top of its size", bits, classes, times_small(top_q, k + 1) - 1, 0, 1'b1);
    end

    // exact conversions from every class, with q as wide as a key allows
    for (int classes = 1; classes <= CLASSES; classes++) begin
      automatic int k = LANES * classes + 1;
      automatic
      int
      bits = 2 * ((32 * LANES * classes < MAX_BITS / 2) ? 32 * LANES * classes : MAX_BITS / 2);
      automatic wide_t q_value = random_modulus(bits / 2);
      automatic wide_t bound = times_small(q_value, k + 1);
      run_exact("exact in every class", bits, classes, bound - 1, 0, 1'b1);
      run_exact("exact in every class", bits, classes, mod_wide(random_wide(bits / 2 + 8), bound),
                0, 1'b0);
    end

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

    // an abort never stops a conversion into the key store
    for (int trial = 0; trial < 2; trial++) begin
      automatic wide_t p_value = random_modulus(MAX_BITS / 2);
      automatic int classes = class_of(MAX_BITS / 2);
      automatic wide_t bound = times_small(p_value, LANES * classes + 3);
      run_prime("abort in digits, key store", MAX_BITS, p_value, bound - 1, 1, 1'b1);
      run_prime("abort in store, key store", MAX_BITS, p_value, bound - 1, 5, 1'b1);
      run_exact("abort in digits, exact", MAX_BITS, classes, bound - 1 - p_value, 1, 1'b1);
      run_exact("abort in store, exact", MAX_BITS, classes, bound - 1 - p_value, 5, 1'b1);
    end

    // resets in mid-traffic, each followed by a request in the first cycle
    for (int trial = 0; trial < 2; trial++) begin
      automatic wide_t n_value = random_modulus(MAX_BITS);
      automatic wide_t small_n = random_modulus(1024);
      run_case("reset early", MAX_BITS, n_value, mod_wide(random_wide(MAX_BITS), n_value), 3);
      run_case("first cycle after reset", 1024, small_n, random_wide(1000), 0);
      run_case("reset mid-write", MAX_BITS, n_value, mod_wide(random_wide(MAX_BITS), n_value), 4);
      run_case("first cycle after reset", 1024, small_n, random_wide(1000), 0);
      run_prime("reset in a key store conversion", MAX_BITS, small_n, small_n, 3, 1'b1);
      run_prime("first cycle after reset", 1024, small_n >> 512 | 1, random_wide(500), 0, 1'b1);
    end

    // next job after the aborts
    begin
      automatic wide_t n_value = random_modulus(1536);
      run_case("after abort", 1536, n_value, random_wide(1530), 0);
    end

    // back to back, every kind of request
    run_stream("back to back", CONTEXTS);
    lane_stall = 0;
    ks_stall   = 0;
    wr_stall   = 0;
    run_stream("back to back without stalls", CONTEXTS);

    // cycles of 2,048-bit conversions without stalls
    begin
      automatic wide_t n_value = random_modulus(2048);
      automatic wide_t p_value = random_modulus(1024);
      run_case("2048 timing", 2048, n_value, random_wide(2040), 0);
      $display("reverse conversion, 2048 bits, LANES=%0d: %0d cycles", LANES, measured_cycles);
      run_prime("2048 timing, h mod p", 2048, p_value, random_wide(1030), 0, 1'b1);
      $display("reverse conversion of h into the key store, 2048-bit key, LANES=%0d: %0d cycles",
               LANES, measured_cycles);
      run_exact("2048 timing, exact", 2048, class_of(1024), random_wide(1030), 0, 1'b1);
      $display("exact reverse conversion into the key store, 2048-bit key, LANES=%0d: %0d cycles",
               LANES, measured_cycles);
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    if ($test$plusargs("FAULT_INJECT")) run_faults();
    else run_all();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
