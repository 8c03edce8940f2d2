// Unit testbench of the forward converter. Processes that wait on the clock
// sample the design at the falling edge, so no handshake depends on the order
// of the rising-edge processes.
module tb_sjp_fwdconv;
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  `include "sjp_tables.vh"

  localparam WORD = 32;
  localparam KS_LATENCY = 3;
  localparam PORTS = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [PORTS-1:0] fc_req_valid = '0;
  logic [PORTS-1:0] fc_req_src_ks;
  logic [PORTS*ADDR_W-1:0] fc_req_src;
  logic [PORTS*WORDS_W-1:0] fc_req_words;
  logic [PORTS*CLASS_W-1:0] fc_req_class;
  logic [PORTS*VEC_W-1:0] fc_req_vec;
  logic [PORTS*RS_W-1:0] fc_req_rs;
  logic [PORTS-1:0] fc_req_cmp;
  logic [PORTS*KS_ADDR_W-1:0] fc_req_cmp_addr;
  logic [PORTS-1:0] fc_req_clear;
  logic [PORTS-1:0] fc_req_ready;
  logic [PORTS-1:0] fc_done;
  logic [PORTS-1:0] fc_below;
  logic [PORTS-1:0] fc_bus_error;
  logic fc_rd_req_valid;
  logic [ADDR_W-1:0] fc_rd_req_addr;
  logic [WORDS_W:0] fc_rd_req_words;
  logic fc_rd_req_ready;
  logic fc_rd_data_valid = 1'b0;
  logic [63:0] fc_rd_data;
  logic fc_rd_data_last = 1'b0;
  logic fc_rd_data_error = 1'b0;
  logic fc_rd_data_ready;
  logic fc_ks_req_valid;
  logic fc_ks_req_write;
  logic [KS_ADDR_W-1:0] fc_ks_req_addr;
  logic [63:0] fc_ks_req_wdata;
  logic fc_ks_req_ready;
  logic fc_ks_rsp_valid;
  logic [63:0] fc_ks_rsp_data;
  logic [LANES-1:0] fc_wr_valid;
  logic [LANES*WADDR_W-1:0] fc_wr_addr;
  logic [LANES*WORD-1:0] fc_wr_data;
  logic [LANES-1:0] fc_wr_ready;
  logic fc_rs_valid;
  logic [RS_W-1:0] fc_rs_addr;
  logic [WORD-1:0] fc_rs_data;
  logic fc_rs_ready;

  sjp_fwdconv #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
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
      .fc_rd_req_valid(fc_rd_req_valid),
      .fc_rd_req_addr(fc_rd_req_addr),
      .fc_rd_req_words(fc_rd_req_words),
      .fc_rd_req_ready(fc_rd_req_ready),
      .fc_rd_data_valid(fc_rd_data_valid),
      .fc_rd_data(fc_rd_data),
      .fc_rd_data_last(fc_rd_data_last),
      .fc_rd_data_error(fc_rd_data_error),
      .fc_rd_data_ready(fc_rd_data_ready),
      .fc_ks_req_valid(fc_ks_req_valid),
      .fc_ks_req_write(fc_ks_req_write),
      .fc_ks_req_addr(fc_ks_req_addr),
      .fc_ks_req_wdata(fc_ks_req_wdata),
      .fc_ks_req_ready(fc_ks_req_ready),
      .fc_ks_rsp_valid(fc_ks_rsp_valid),
      .fc_ks_rsp_data(fc_ks_rsp_data),
      .fc_wr_valid(fc_wr_valid),
      .fc_wr_addr(fc_wr_addr),
      .fc_wr_data(fc_wr_data),
      .fc_wr_ready(fc_wr_ready),
      .fc_rs_valid(fc_rs_valid),
      .fc_rs_addr(fc_rs_addr),
      .fc_rs_data(fc_rs_data),
      .fc_rs_ready(fc_rs_ready)
  );

  int stall = 30;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // key store
  // A read takes its word when it is accepted and a write lands then, which
  // keeps the order of the single-port store.
  logic [63:0] key_store[KS_DEPTH];
  logic [KS_LATENCY:1] ks_pipe_valid;
  logic [63:0] ks_pipe_data[KS_LATENCY:1];
  logic ks_ready_q;
  int ks_writes = 0;

  always @(posedge clk) ks_ready_q <= ($urandom_range(99) >= stall);
  assign fc_ks_req_ready = ks_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ks_pipe_valid <= '0;
    else begin
      ks_pipe_valid[1] <= fc_ks_req_valid && fc_ks_req_ready && !fc_ks_req_write;
      ks_pipe_data[1]  <= key_store[fc_ks_req_addr];
      if (fc_ks_req_valid && fc_ks_req_ready && fc_ks_req_write) begin
        key_store[fc_ks_req_addr] <= fc_ks_req_wdata;
        ks_writes <= ks_writes + 1;
      end
      for (int stage = 2; stage <= KS_LATENCY; stage++) begin
        ks_pipe_valid[stage] <= ks_pipe_valid[stage-1];
        ks_pipe_data[stage]  <= ks_pipe_data[stage-1];
      end
    end
  end

  assign fc_ks_rsp_valid = ks_pipe_valid[KS_LATENCY];
  assign fc_ks_rsp_data  = ks_pipe_data[KS_LATENCY];

  // AXI read client: serves the operand of the current case
  logic [63:0] axi_words[$];
  int axi_error_beat = -1;
  int axi_requests = 0;
  logic [ADDR_W-1:0] axi_expected_addr;
  int axi_expected_words;
  int axi_bad_requests = 0;
  logic rd_req_ready_q;

  always @(posedge clk) rd_req_ready_q <= ($urandom_range(99) >= stall);
  assign fc_rd_req_ready = rd_req_ready_q;

  int axi_total = 0;
  int axi_next = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_total <= 0;
      axi_next <= 0;
      fc_rd_data_valid <= 1'b0;
    end else if (fc_rd_req_valid && fc_rd_req_ready) begin
      axi_requests <= axi_requests + 1;
      if (fc_rd_req_addr != axi_expected_addr || int'(fc_rd_req_words) != axi_expected_words)
        axi_bad_requests <= axi_bad_requests + 1;
      axi_total <= int'(fc_rd_req_words);
      axi_next  <= 0;
    end else if (!fc_rd_data_valid || fc_rd_data_ready) begin
      if (axi_next < axi_total && $urandom_range(99) >= stall) begin
        fc_rd_data_valid <= 1'b1;
        fc_rd_data <= axi_words[axi_next];
        fc_rd_data_last <= (axi_next == axi_total - 1);
        fc_rd_data_error <= (axi_next == axi_error_beat);
        axi_next <= axi_next + 1;
      end else begin
        fc_rd_data_valid <= 1'b0;
        if (axi_next == axi_total) axi_total <= 0;
      end
    end
  end

  // lane writes
  logic [WORD-1:0] lane_ram[LANES][WRAM_DEPTH];
  int lane_writes[LANES][WRAM_DEPTH];
  logic [LANES-1:0] wr_ready_q;
  always @(posedge clk)
    for (int lane = 0; lane < LANES; lane++)
      wr_ready_q[lane] <= ($urandom_range(99) >= stall);
  assign fc_wr_ready = wr_ready_q;

  always @(posedge clk)
    for (int lane = 0; lane < LANES; lane++)
      if (fc_wr_valid[lane] && fc_wr_ready[lane]) begin
        lane_ram[lane][fc_wr_addr[lane*WADDR_W+:WADDR_W]] <= fc_wr_data[lane*WORD+:WORD];
        lane_writes[lane][fc_wr_addr[lane*WADDR_W+:WADDR_W]]++;
      end

  // redundant store
  logic rs_ready_q;
  int rs_writes = 0;
  logic [RS_W-1:0] rs_last_addr;
  logic [WORD-1:0] rs_last_data;
  always @(posedge clk) rs_ready_q <= ($urandom_range(99) >= stall);
  assign fc_rs_ready = rs_ready_q;
  always @(posedge clk)
    if (fc_rs_valid && fc_rs_ready) begin
      rs_writes <= rs_writes + 1;
      rs_last_addr <= fc_rs_addr;
      rs_last_data <= fc_rs_data;
    end

  // reference
  typedef logic [63:0] operand_t[];

  function automatic longint unsigned residue_of(operand_t value, int words, int index);
    longint unsigned modulus = 64'h1_0000_0000 - longint'(sjp_modulus_c(9'(index)));
    longint unsigned remainder = 0;
    for (int word = words - 1; word >= 0; word--) begin
      remainder = ((remainder << 32) | value[word][63:32]) % modulus;
      remainder = ((remainder << 32) | value[word][31:0]) % modulus;
    end
    return remainder;
  endfunction

  function automatic bit is_below(operand_t value, operand_t limit, int words);
    for (int word = words - 1; word >= 0; word--)
    if (value[word] != limit[word]) return value[word] < limit[word];
    return 1'b0;
  endfunction

  // every channel of rows 0..a (row a in lane 0 only) of both bases, written once
  task automatic check_vector(input operand_t value, input int words, input int classes,
                              input int vec, inout int expected_writes, inout string reason);
    for (int lane = 0; lane < LANES; lane++)
      for (int row = 0; row <= classes; row++)
        for (int base = 0; base < 2; base++) begin
          int address = vec * VEC_WORDS + base * ROWS + row;
          if (row < classes || lane == 0) begin
            int index = 2 * (lane + LANES * row) + base;
            longint unsigned modulus = 64'h1_0000_0000 - longint'(sjp_modulus_c(9'(index)));
            longint unsigned got = longint'(lane_ram[lane][address]);
            expected_writes++;
            if (lane_writes[lane][address] != 1)
              reason = $sformatf(
                  "lane %0d row %0d base %0d written %0d times",
                  lane,
                  row,
                  base,
                  lane_writes[lane][address]
              );
            else if (got % modulus != residue_of(value, words, index))
              reason = $sformatf("lane %0d row %0d base %0d residue %h", lane, row, base, got);
          end
        end
  endtask

  int request_accepts[PORTS] = '{0, 0};
  int done_count = 0;
  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++)
    if (fc_req_valid[port] && fc_req_ready[port])
      request_accepts[port] <= request_accepts[port] + 1;
    if (fc_done != '0) done_count <= done_count + 1;
  end

  // Cycle watchdogs. The converter is idle when a case starts, so it takes the
  // request within a few cycles. A conversion needs 15 to 25 cycles per 64-bit
  // word with the stalls of this testbench, and we allow 100.
  localparam int RequestLimit = 100;
  localparam int WordLimit = 100;

  int seed = 1;
  bit request_now = 1'b0;
  int reset_after = -1;
  int fault_mode = 0;
  int passed = 0;
  int failed = 0;
  longint measured_cycles;

  // one conversion of words words into the given class; a clear request
  // must leave every operand word zero and the rest of the key store as it was
  task automatic run_conversion(input string name, input int port, input int classes,
                                input int words, input bit from_ks, input bit compare,
                                input bit clear, input operand_t value, input operand_t limit,
                                input int error_beat);
    int vec = $urandom_range(NVEC - 1);
    int rs = $urandom_range(RS_DEPTH - 1);
    int src_ks = $urandom_range(KS_DEPTH - words);
    int cmp_ks;
    logic [ADDR_W-1:0] src_axi = ADDR_W'($urandom & 32'hffff_fff8);
    string reason = "";
    longint start_cycle;
    int rs_before;
    bit got_below;
    bit got_error;
    int accepts_before;
    bit reset_seen = 1'b0;
    int waited = 0;
    logic [63:0] snapshot[KS_DEPTH];
    int writes_before = ks_writes;
    bit fault_point = 1'b0;

    do
      cmp_ks = $urandom_range(KS_DEPTH - words);
    while (from_ks && (cmp_ks + words > src_ks) && (cmp_ks < src_ks + words));
    for (int address = 0; address < KS_DEPTH; address++) key_store[address] = {$urandom, $urandom};
    for (int word = 0; word < words; word++) begin
      if (from_ks) key_store[src_ks+word] = value[word];
      key_store[cmp_ks+word] = limit[word];
    end
    snapshot = key_store;
    if (from_ks && clear) for (int word = 0; word < words; word++) snapshot[src_ks+word] = '0;
    axi_words.delete();
    for (int word = 0; word < words; word++) axi_words.push_back(value[word]);
    axi_error_beat = error_beat;
    axi_expected_addr = src_axi;
    axi_expected_words = words;
    axi_requests = 0;
    axi_bad_requests = 0;
    for (int lane = 0; lane < LANES; lane++)
      for (int address = 0; address < WRAM_DEPTH; address++) lane_writes[lane][address] = 0;
    rs_before = rs_writes;

    if (!request_now) @(posedge clk);
    request_now = 1'b0;
    fc_req_src_ks[port] <= from_ks;
    fc_req_src[port*ADDR_W+:ADDR_W] <= from_ks ? ADDR_W'(src_ks) : src_axi;
    fc_req_words[port*WORDS_W+:WORDS_W] <= WORDS_W'(words);
    fc_req_class[port*CLASS_W+:CLASS_W] <= CLASS_W'(classes);
    fc_req_vec[port*VEC_W+:VEC_W] <= VEC_W'(vec);
    fc_req_rs[port*RS_W+:RS_W] <= RS_W'(rs);
    fc_req_cmp[port] <= compare;
    fc_req_cmp_addr[port*KS_ADDR_W+:KS_ADDR_W] <= KS_ADDR_W'(cmp_ks);
    fc_req_clear[port] <= clear;
    accepts_before = request_accepts[port];
    fc_req_valid[port] <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
      if (waited > RequestLimit) $fatal(1, "%s: port %0d request not accepted", name, port);
    end while (request_accepts[port] == accepts_before);
    fc_req_valid[port] <= 1'b0;
    // the request is taken at the accept
    fc_req_clear[port] <= 1'($urandom);
    start_cycle = cycle;
    fork
      begin
        if (reset_after >= 0) begin
          repeat (reset_after) @(posedge clk);
          rst_n <= 1'b0;
          repeat (3) @(posedge clk);
          rst_n <= 1'b1;
          reset_seen  = 1'b1;
          reset_after = -1;
        end else if (fault_mode != 0) begin
          // An unused state for one cycle: in mid-fill over AXI, in the
          // compare, in mid-group and in the flush. The state drops a key
          // store read on offer, which the key store's grant allows but the
          // checker does not, so the fault comes where none is offered.
          do begin
            @(negedge clk);
            case (fault_mode)
              1: fault_point = dut.fc_state == 3'd1 && dut.fc_fill_count >= words / 2;
              2: fault_point = dut.fc_state == 3'd2 && dut.compare_done_count >= words / 2;
              3:
              fault_point = dut.fc_state == 3'd3 && dut.cv_group_open && dut.cv_word >= words / 2;
              default: fault_point = dut.fc_state == 3'd4;
            endcase
            fault_point &= !fc_rd_data_valid && !fc_ks_req_valid;
          end while (!fault_point);
          force dut.fc_state = fault_mode[0] ? 3'd7 : 3'd6;
          @(negedge clk);
          release dut.fc_state;
          forever @(posedge clk);
        end else begin
          forever @(posedge clk);
        end
      end
      begin
        do @(negedge clk); while (!fc_done[port] && !reset_seen);
      end
      begin
        repeat (WordLimit * words) @(posedge clk);
        $fatal(1, "%s: port %0d %0d words not done after %0d cycles", name, port, words,
               WordLimit * words);
      end
    join_any
    disable fork;
    measured_cycles = cycle - start_cycle;

    // after a reset the next request goes out in the first cycle
    if (reset_seen) begin
      if (reason == "") passed++;
      else failed++;
      request_now = 1'b1;
      return;
    end
    got_below = fc_below[port];
    got_error = fc_bus_error[port];
    @(posedge clk);

    // A faulted conversion ends with its error once every read it started
    // has been taken, and writes no lane word twice.
    if (fault_mode != 0) begin
      if (!got_error) reason = "no error after the fault";
      if (!from_ks && (axi_requests != 1 || axi_next != words)) reason = "read burst not finished";
      if (ks_writes - writes_before != ((from_ks && clear) ? words : 0))
        reason = $sformatf("%0d key store writes", ks_writes - writes_before);
      for (int address = 0; address < KS_DEPTH; address++)
      if (key_store[address] !== snapshot[address])
        reason = $sformatf("key store word %0d is %h", address, key_store[address]);
      for (int lane = 0; lane < LANES; lane++)
      for (int address = 0; address < WRAM_DEPTH; address++)
      if (lane_writes[lane][address] > 1) reason = "lane word written twice";
    end else if (reason == "") begin
      int expected_writes = 0;
      int seen_writes = 0;
      if (!from_ks && (axi_requests != 1 || axi_bad_requests != 0)) reason = "AXI request";
      if (from_ks && axi_requests != 0) reason = "AXI used for a key store source";
      if (ks_writes - writes_before != ((from_ks && clear) ? words : 0))
        reason = $sformatf("%0d key store writes", ks_writes - writes_before);
      for (int address = 0; address < KS_DEPTH; address++)
      if (key_store[address] !== snapshot[address])
        reason = $sformatf("key store word %0d is %h", address, key_store[address]);
      if (got_error != (error_beat >= 0 && !from_ks)) reason = "bus error flag";
      if (got_error) begin
        for (int lane = 0; lane < LANES; lane++)
        for (int address = 0; address < WRAM_DEPTH; address++)
        seen_writes += lane_writes[lane][address];
        if (seen_writes != 0) reason = "lane writes after a bus error";
        if (rs_writes != rs_before) reason = "redundant write after a bus error";
      end else begin
        if (compare && got_below != is_below(value, limit, words)) reason = "compare flag";
        if (rs_writes != rs_before + 1 || rs_last_addr != RS_W'(rs) ||
            rs_last_data != value[0][31:0])
          reason = "redundant word";
        check_vector(value, words, classes, vec, expected_writes, reason);
        for (int lane = 0; lane < LANES; lane++)
        for (int address = 0; address < WRAM_DEPTH; address++)
        seen_writes += lane_writes[lane][address];
        if (seen_writes != expected_writes)
          reason = $sformatf("%0d lane writes, %0d expected", seen_writes, expected_writes);
      end
    end
    if (reason == "") passed++;
    else begin
      failed++;
      $display("FAIL %s: port %0d, class %0d, %0d words: %s", name, port, classes, words, reason);
    end
  endtask

  function automatic int class_of(int bits);
    return (bits + 32 * LANES - 1) / (32 * LANES);
  endfunction

  // an operand of S bits in its own class
  task automatic run_case(input string name, input int port, input int bits, input bit from_ks,
                          input bit compare, input operand_t value, input operand_t limit,
                          input int error_beat);
    run_conversion(name, port, class_of(bits), bits / 64, from_ks, compare, 1'b0, value, limit,
                   error_beat);
  endtask

  localparam STREAM_MAX = 16;

  // The valid bits change in one assignment per request, and the offer stays
  // up after its accept until the next one replaces it. Verilator commits
  // nonblocking assignments from different lines in the order of the lines,
  // so a drop and a raise in the same time step would leave the bit low.
  task automatic offer_key_store_request(input int port, input int src, input int words,
                                         input int classes, input int vec, input bit compare,
                                         input int cmp_addr, input bit clear);
    int accepts_before = request_accepts[port];
    fc_req_src_ks[port] <= 1'b1;
    fc_req_src[port*ADDR_W+:ADDR_W] <= ADDR_W'(src);
    fc_req_words[port*WORDS_W+:WORDS_W] <= WORDS_W'(words);
    fc_req_class[port*CLASS_W+:CLASS_W] <= CLASS_W'(classes);
    fc_req_vec[port*VEC_W+:VEC_W] <= VEC_W'(vec);
    fc_req_rs[port*RS_W+:RS_W] <= RS_W'(vec);
    fc_req_cmp[port] <= compare;
    fc_req_cmp_addr[port*KS_ADDR_W+:KS_ADDR_W] <= KS_ADDR_W'(cmp_addr);
    fc_req_clear[port] <= clear;
    fc_req_valid <= PORTS'(1) << port;
    do @(posedge clk); while (request_accepts[port] == accepts_before);
  endtask

  // Key store requests from both ports, with and without clear, each
  // presented after the previous accept so that it waits for the converter.
  task automatic run_stream(input string name, input int count);
    int ports[STREAM_MAX];
    int classes[STREAM_MAX];
    int words[STREAM_MAX];
    int srcs[STREAM_MAX];
    bit clears[STREAM_MAX];
    operand_t values[STREAM_MAX];
    logic [63:0] snapshot[KS_DEPTH];
    int done_before;
    int expected_writes = 0;
    int seen_writes = 0;
    int clear_words = 0;
    int writes_before;
    string reason = "";

    for (int address = 0; address < KS_DEPTH; address++) key_store[address] = {$urandom, $urandom};
    for (int lane = 0; lane < LANES; lane++)
      for (int address = 0; address < WRAM_DEPTH; address++) lane_writes[lane][address] = 0;
    for (int item = 0; item < count; item++) begin
      int bits = 1024 + 512 * $urandom_range((MAX_BITS - 1024) / 512);
      ports[item] = $urandom_range(1);
      classes[item] = class_of(bits);
      // full operands, and the private scratch values h and a_q
      words[item] = (item % 3 == 0) ? bits / 64 : bits / 128 + item % 2;
      srcs[item] = item * OPERAND_WORDS;
      clears[item] = (item % 3 != 2);
      values[item] = random_operand(words[item]);
      for (int word = 0; word < words[item]; word++)
      key_store[srcs[item]+word] = values[item][word];
      clear_words += clears[item] ? words[item] : 0;
    end
    snapshot = key_store;
    for (int item = 0; item < count; item++)
      if (clears[item])
        for (int word = 0; word < words[item]; word++) snapshot[srcs[item]+word] = '0;
    writes_before = ks_writes;

    @(posedge clk);
    done_before = done_count;
    for (int item = 0; item < count; item++)
      offer_key_store_request(ports[item], srcs[item], words[item], classes[item], item,
                              item % 4 == 1, count * OPERAND_WORDS, clears[item]);
    fc_req_valid <= '0;
    for (int waited = 0; done_count != done_before + count; waited++) begin
      if (waited == count * 5000) begin
        reason = "timeout";
        break;
      end
      @(negedge clk);
    end
    @(posedge clk);

    if (reason == "") begin
      for (int item = 0; item < count; item++)
      check_vector(values[item], words[item], classes[item], item, expected_writes, reason);
      for (int lane = 0; lane < LANES; lane++)
      for (int address = 0; address < WRAM_DEPTH; address++)
      seen_writes += lane_writes[lane][address];
      if (seen_writes != expected_writes) reason = "lane write count";
      if (ks_writes - writes_before != clear_words) reason = "key store write count";
      for (int address = 0; address < KS_DEPTH; address++)
      if (key_store[address] !== snapshot[address])
        reason = $sformatf("key store word %0d is %h", address, key_store[address]);
    end
    if (reason == "") passed++;
    else begin
      failed++;
      $display("FAIL %s: %s", name, reason);
    end
  endtask

  function automatic operand_t random_operand(int words);
    operand_t value = new[words];
    foreach (value[word]) value[word] = {$urandom, $urandom};
    return value;
  endfunction

  function automatic operand_t filled_operand(int words, logic [63:0] fill);
    operand_t value = new[words];
    foreach (value[word]) value[word] = fill;
    return value;
  endfunction

  // Faults in each phase, from AXI and from the key store with its clear,
  // each followed by a conversion that must come out right.
  task automatic run_faults();
    for (int trial = 0; trial < 2; trial++) begin
      for (int mode = 1; mode <= 4; mode++) begin
        automatic int words = MAX_BITS / 64;
        automatic operand_t value = random_operand(words);
        automatic operand_t limit = random_operand(words);
        automatic bit from_ks = trial[0] && mode != 1;
        fault_mode = mode;
        run_conversion($sformatf("fault %0d", mode), mode % 2, class_of(MAX_BITS), words, from_ks,
                       1'b1, from_ks, value, limit, -1);
        fault_mode = 0;
        run_case("after a fault", 1 - mode % 2, 1024, mode[1], 1'b1, random_operand(16), limit, -1);
      end
    end
    run_stream("back to back after the faults", 12);
  endtask

  // every case of the normal run
  task automatic run_all();
    for (int bits = 1024; bits <= MAX_BITS; bits += 512) begin
      automatic int words = bits / 64;
      for (int trial = 0; trial < 3; trial++) begin
        automatic operand_t value = random_operand(words);
        automatic operand_t limit = random_operand(words);
        run_case("random axi", trial % 2, bits, 1'b0, 1'b1, value, limit, -1);
        run_case("random key store", trial % 2, bits, 1'b1, trial != 0, random_operand(words),
                 limit, -1);
      end
      begin
        automatic operand_t value = random_operand(words);
        automatic operand_t limit = new[words] (value);
        automatic int error_beat;
        run_case("equal to limit", 0, bits, 1'b0, 1'b1, value, limit, -1);
        limit[0] = limit[0] + 1;
        if (limit[0] != 0) run_case("one below limit", 1, bits, 1'b0, 1'b1, value, limit, -1);
        run_case("zero", 0, bits, 1'b0, 1'b1, filled_operand(words, 0), limit, -1);
        run_case("all ones", 1, bits, 1'b1, 1'b1, filled_operand(words, '1), limit, -1);
        error_beat = int'($urandom % words);
        run_case("bus error", error_beat % 2, bits, 1'b0, 1'b1, value, limit, error_beat);
      end
    end

    // private scratch values cleared as they are read: h (S/128 words), a_q
    // (S/128 + 1 words) and a whole operand, into N's class
    for (int bits = 1024; bits <= MAX_BITS; bits += 512) begin
      automatic int classes = class_of(bits);
      for (int trial = 0; trial < 2; trial++) begin
        automatic operand_t limit = random_operand(bits / 64);
        run_conversion("clear h", trial, classes, bits / 128, 1'b1, 1'b0, 1'b1, random_operand(
                       bits / 128), limit, -1);
        run_conversion("clear a_q", trial, classes, bits / 128 + 1, 1'b1, 1'b0, 1'b1,
                       random_operand(bits / 128 + 1), limit, -1);
        run_conversion("clear with compare", 1 - trial, classes, bits / 64, 1'b1, 1'b1, 1'b1,
                       random_operand(bits / 64), limit, -1);
      end
      // the halves of the input, S/128 words each, into the primes' class
      for (int port = 0; port < 2; port++)
      run_conversion("half into the primes' class", port, class_of(bits / 2), bits / 128, 1'b0,
                     1'b0, 1'b0, random_operand(bits / 128), random_operand(bits / 128), -1);
      // clear has no effect on an AXI operand
      run_conversion("clear over AXI", 0, classes, bits / 64, 1'b0, 1'b1, 1'b1, random_operand(
                     bits / 64), random_operand(bits / 64), -1);
    end

    // both ports at once: served one after the other
    for (int trial = 0; trial < 2; trial++) begin
      automatic int words = 16;
      automatic operand_t first = random_operand(words);
      automatic operand_t second = random_operand(words);
      automatic int first_vec = 0;
      automatic int second_vec = 1 + $urandom_range(NVEC - 2);
      automatic int src_ks = 100;
      automatic int expected_writes = 0;
      automatic int seen_writes = 0;
      automatic bit [1:0] done_seen = 2'b00;
      automatic string reason = "";
      automatic int waited = 0;
      axi_words.delete();
      for (int word = 0; word < words; word++) begin
        axi_words.push_back(first[word]);
        key_store[src_ks+word] = second[word];
      end
      axi_error_beat = -1;
      axi_expected_addr = 32'h1000;
      axi_expected_words = words;
      for (int lane = 0; lane < LANES; lane++)
      for (int address = 0; address < WRAM_DEPTH; address++) lane_writes[lane][address] = 0;
      @(posedge clk);
      fc_req_src_ks <= 2'b10;
      fc_req_src <= {ADDR_W'(src_ks), 32'h1000};
      fc_req_words <= {WORDS_W'(words), WORDS_W'(words)};
      fc_req_class <= {CLASS_W'(1024 / (32 * LANES)), CLASS_W'(1024 / (32 * LANES))};
      fc_req_vec <= {VEC_W'(second_vec), VEC_W'(first_vec)};
      fc_req_cmp <= 2'b00;
      fc_req_valid <= 2'b11;
      while (done_seen != 2'b11) begin
        @(negedge clk);
        waited++;
        if (waited > 2 * WordLimit * words)
          $fatal(1, "both ports: not done after %0d cycles", waited);
        done_seen |= fc_done;
        if ((fc_req_valid & fc_req_ready) != 2'b00) begin
          automatic logic [1:0] taken = fc_req_valid & fc_req_ready;
          @(posedge clk);
          fc_req_valid <= fc_req_valid & ~taken;
        end
      end
      @(posedge clk);
      check_vector(first, words, 1024 / (32 * LANES), first_vec, expected_writes, reason);
      check_vector(second, words, 1024 / (32 * LANES), second_vec, expected_writes, reason);
      for (int lane = 0; lane < LANES; lane++)
      for (int address = 0; address < WRAM_DEPTH; address++)
      seen_writes += lane_writes[lane][address];
      if (seen_writes != expected_writes) reason = "lane write count";
      if (reason == "") passed++;
      else begin
        failed++;
        $display("FAIL both ports: %s", reason);
      end
    end

    // back to back, with and without clear
    run_stream("back to back", 12);

    // resets in mid-traffic, each followed by a request in the first cycle
    for (int trial = 0; trial < 4; trial++) begin
      automatic operand_t value = random_operand(MAX_BITS / 64);
      automatic operand_t next = random_operand(16);
      reset_after = 20 + trial * (MAX_BITS / 32);
      run_case("reset", trial % 2, MAX_BITS, trial[1], 1'b1, value, value, -1);
      run_case("first cycle after reset", trial % 2, 1024, 1'b0, 1'b1, next, value, -1);
    end

    // cycles of a 2,048-bit conversion without stalls
    stall = 0;
    begin
      automatic operand_t value = random_operand(32);
      run_case("2048 timing", 0, 2048, 1'b0, 1'b0, value, value, -1);
      $display("forward conversion, 2048 bits, LANES=%0d: %0d cycles", LANES, measured_cycles);
      run_case("2048 timing compare", 0, 2048, 1'b0, 1'b1, value, value, -1);
      $display("forward conversion with compare, 2048 bits, LANES=%0d: %0d cycles", LANES,
               measured_cycles);
      run_case("2048 timing key store", 0, 2048, 1'b1, 1'b0, value, value, -1);
      $display("forward conversion from the key store, 2048 bits, LANES=%0d: %0d cycles", LANES,
               measured_cycles);
      run_conversion("2048 timing clear", 0, class_of(2048), 17, 1'b1, 1'b0, 1'b1, value, value,
                     -1);
      $display("forward conversion of a_q with clear, 2048-bit key, LANES=%0d: %0d cycles", LANES,
               measured_cycles);
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    fc_req_src_ks = '0;
    fc_req_src = '0;
    fc_req_words = '0;
    fc_req_class = '0;
    fc_req_vec = '0;
    fc_req_rs = '0;
    fc_req_cmp = '0;
    fc_req_cmp_addr = '0;
    fc_req_clear = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    if ($test$plusargs("FAULT_INJECT")) run_faults();
    else run_all();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
