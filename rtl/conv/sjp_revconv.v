// Reverse converter: turns a vector's k left residues into the binary value
// reduced into [0, N) and writes it through the AXI write client. We read the
// residues one channel per lane read, while the modulus is scanned from the
// key store, then run the mixed-radix digits and the reconstruction. An abort
// before the write request stops every step and waits for the pipelines to
// drain, and an abort after it sends the remaining beats without strobes.
// A fault of the reconstruction while we write ends the same way, with the
// error bit set, and a result for the key store stops at the fault. Every
// internal RAM word is zeroed after its last read, and the drain zeroes the
// RAMs of an aborted or faulted conversion, so no private value stays behind.
// For the private operation a request can instead write its words into the
// key store, which no abort stops, and can skip the reduction.
module sjp_revconv #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    clk,
    rst_n,
    rc_req_valid,
    rc_req_vec,
    rc_req_class,
    rc_req_words,
    rc_req_n_addr,
    rc_req_dst,
    rc_req_sink_ks,
    rc_req_exact,
    rc_req_ready,
    rc_done,
    rc_bus_error,
    rc_abort,
    rc_rd_valid,
    rc_rd_addr,
    rc_rd_ready,
    rc_rd_data_valid,
    rc_rd_data,
    rc_ks_req_valid,
    rc_ks_req_write,
    rc_ks_req_addr,
    rc_ks_req_wdata,
    rc_ks_req_ready,
    rc_ks_rsp_valid,
    rc_ks_rsp_data,
    rc_wr_req_valid,
    rc_wr_req_addr,
    rc_wr_req_words,
    rc_wr_req_ready,
    rc_wr_data_valid,
    rc_wr_data,
    rc_wr_data_strobe_off,
    rc_wr_data_ready,
    rc_wr_done,
    rc_wr_error
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CH_W = 8;
  localparam CA_W = $clog2(K_MAX);
  localparam WORD = 32;
  localparam DWORD = 64;
  localparam LANE_BITS = $clog2(LANES);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOAD = 3'd1;
  localparam [2:0] ST_DIGITS = 3'd2;
  localparam [2:0] ST_BUILD = 3'd3;
  localparam [2:0] ST_WRITE = 3'd4;
  localparam [2:0] ST_RESPONSE = 3'd5;
  localparam [2:0] ST_DRAIN = 3'd6;
  localparam [2:0] ST_DONE = 3'd7;

  input clk;
  input rst_n;
  input rc_req_valid;
  input [VEC_W-1:0] rc_req_vec;
  input [CLASS_W-1:0] rc_req_class;
  input [WORDS_W-1:0] rc_req_words;
  input [KS_ADDR_W-1:0] rc_req_n_addr;
  input [ADDR_W-1:0] rc_req_dst;
  input rc_req_sink_ks;
  input rc_req_exact;
  output rc_req_ready;
  output reg rc_done;
  output reg rc_bus_error;
  input rc_abort;
  output rc_rd_valid;
  output [WADDR_W-1:0] rc_rd_addr;
  input rc_rd_ready;
  input rc_rd_data_valid;
  input [LANES*WORD-1:0] rc_rd_data;
  output rc_ks_req_valid;
  output rc_ks_req_write;
  output [KS_ADDR_W-1:0] rc_ks_req_addr;
  output [DWORD-1:0] rc_ks_req_wdata;
  input rc_ks_req_ready;
  input rc_ks_rsp_valid;
  input [DWORD-1:0] rc_ks_rsp_data;
  output rc_wr_req_valid;
  output [ADDR_W-1:0] rc_wr_req_addr;
  output [WORDS_W:0] rc_wr_req_words;
  input rc_wr_req_ready;
  output rc_wr_data_valid;
  output [DWORD-1:0] rc_wr_data;
  output rc_wr_data_strobe_off;
  input rc_wr_data_ready;
  input rc_wr_done;
  input rc_wr_error;

  reg [2:0] rc_state;
  reg rc_idle;
  reg rc_scan_start;
  reg [WADDR_W-1:0] rc_vec_base;
  reg [CH_W-1:0] rc_k;
  reg [WORDS_W-1:0] rc_words;
  reg [KS_ADDR_W-1:0] rc_n_addr;
  reg [ADDR_W-1:0] rc_dst;
  reg rc_sink_ks;
  reg rc_exact;
  reg [KS_ADDR_W-1:0] rc_store_addr;
  reg [CH_W-1:0] rc_read_issued;
  reg [CH_W-1:0] rc_read_received;
  reg rc_write_requested;
  reg [WORDS_W:0] rc_beats;
  reg rc_strobe_off;
  reg rc_faulted;

  reg rc_load_valid;
  reg [CH_W-1:0] rc_load_channel;
  reg [WORD-1:0] rc_load_data;

  wire rc_mrc_busy;
  wire rc_mrc_done;
  wire rc_digit_rd_en;
  wire [CA_W-1:0] rc_digit_rd_addr;
  wire [WORD-1:0] rc_digit_rd_data;
  wire rc_rec_busy;
  wire rc_rec_result_ready;
  wire rc_rec_fault;
  wire rc_rec_out_valid;
  wire [DWORD-1:0] rc_rec_out_data;
  wire rc_rec_ks_req_valid;
  wire [KS_ADDR_W-1:0] rc_rec_ks_req_addr;

  wire rc_accept = rc_req_valid && rc_req_ready;
  wire rc_halt = rc_abort && !rc_sink_ks;
  wire rc_stopping = rc_halt && ((rc_state == ST_LOAD) || (rc_state == ST_DIGITS) ||
      (rc_state == ST_BUILD));
  wire rc_write_phase = (rc_state == ST_WRITE);
  wire rc_storing = rc_write_phase && rc_sink_ks;
  wire rc_store_valid = rc_storing && rc_rec_out_valid;
  wire rc_store_accept = rc_store_valid && rc_ks_req_ready;
  wire rc_write_fault = rc_rec_fault || rc_faulted;

  // drain sweep
  // An aborted or faulted conversion may leave private words anywhere in the
  // internal RAMs, so once the pipelines are empty the drain zeroes the first
  // k entries of each before it ends.
  reg [CH_W-1:0] rc_sweep;
  wire rc_drained = !rc_mrc_busy && !rc_rec_busy && !rc_rd_valid &&
      (rc_read_issued == rc_read_received);
  wire rc_sweep_en = (rc_state == ST_DRAIN) && rc_drained && (rc_sweep != rc_k);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rc_sweep <= {CH_W{1'b0}};
    else if (rc_state != ST_DRAIN) rc_sweep <= {CH_W{1'b0}};
    else if (rc_sweep_en) rc_sweep <= rc_sweep + 1'b1;
  end

  // channel count of the class
  wire [CH_W-1:0] rc_req_channels = ({{(CH_W - CLASS_W) {1'b0}}, rc_req_class} << LANE_BITS) + 1'b1;
  wire [WADDR_W-1:0] rc_req_vec_base = {{(WADDR_W - VEC_W) {1'b0}}, rc_req_vec} *
      VEC_WORDS[WADDR_W-1:0];

  // rc_idle is the state ST_IDLE as a register of its own, because it loads
  // every field of the next request.
  assign rc_req_ready = rc_idle;

  // lane reads, one channel each
  // A read already offered stays offered through an abort until it is taken.
  reg rc_read_held;
  assign rc_rd_valid = ((rc_state == ST_LOAD) && !rc_halt && (rc_read_issued < rc_k)) ||
      rc_read_held;
  assign rc_rd_addr = rc_vec_base + {{(WADDR_W - CH_W + LANE_BITS) {1'b0}},
                                     rc_read_issued[CH_W-1:LANE_BITS]};
  wire rc_read_accept = rc_rd_valid && rc_rd_ready;

  // The lane of the next response is kept one-hot, so each select bit steers
  // one word of the read data instead of fanning out to the whole mux.
  reg [LANES-1:0] rc_read_lane;
  reg [WORD-1:0] rc_lane_word;
  integer lane;
  always @(*) begin
    rc_lane_word = {WORD{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      rc_lane_word = rc_lane_word | (rc_rd_data[lane*WORD+:WORD] & {WORD{rc_read_lane[lane]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_load_valid <= 1'b0;
      rc_load_channel <= {CH_W{1'b0}};
      rc_read_held <= 1'b0;
    end else begin
      rc_read_held <= rc_rd_valid && !rc_rd_ready;
      rc_load_valid <= rc_rd_data_valid && (rc_state == ST_LOAD) && !rc_halt;
      rc_load_channel <= rc_read_received;
    end
  end

  always @(posedge clk) rc_load_data <= rc_lane_word;

  // The two mode bits load from a decode of rc_state rather than from rc_idle,
  // which keeps them off the request fan-out net.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_sink_ks <= 1'b0;
      rc_exact   <= 1'b0;
    end else if (rc_state == ST_IDLE) begin
      rc_sink_ks <= rc_req_sink_ks;
      rc_exact   <= rc_req_exact;
    end
  end

  // control
  // While idle, the request fields are loaded every cycle and the counters
  // cleared, so the accept itself only moves the state. A request fans out to
  // some hundred register bits, which would otherwise hang on the handshake.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_state <= ST_IDLE;
      rc_idle <= 1'b1;
      rc_scan_start <= 1'b0;
      rc_vec_base <= {WADDR_W{1'b0}};
      rc_k <= {CH_W{1'b0}};
      rc_words <= {WORDS_W{1'b0}};
      rc_n_addr <= {KS_ADDR_W{1'b0}};
      rc_dst <= {ADDR_W{1'b0}};
      rc_read_issued <= {CH_W{1'b0}};
      rc_read_received <= {CH_W{1'b0}};
      rc_read_lane <= {{(LANES - 1) {1'b0}}, 1'b1};
      rc_write_requested <= 1'b0;
      rc_beats <= {(WORDS_W + 1) {1'b0}};
      rc_done <= 1'b0;
      rc_bus_error <= 1'b0;
    end else begin
      rc_done <= 1'b0;
      rc_scan_start <= rc_accept;
      if (rc_read_accept) rc_read_issued <= rc_read_issued + 1'b1;
      if (rc_rd_data_valid) begin
        rc_read_received <= rc_read_received + 1'b1;
        rc_read_lane <= {rc_read_lane[LANES-2:0], rc_read_lane[LANES-1]};
      end
      if (rc_idle) begin
        rc_vec_base <= rc_req_vec_base;
        rc_k <= rc_req_channels;
        rc_words <= rc_req_words;
        rc_n_addr <= rc_req_n_addr;
        rc_dst <= rc_req_dst;
        rc_read_issued <= {CH_W{1'b0}};
        rc_read_received <= {CH_W{1'b0}};
        rc_read_lane <= {{(LANES - 1) {1'b0}}, 1'b1};
        rc_write_requested <= 1'b0;
        rc_beats <= {(WORDS_W + 1) {1'b0}};
      end

      case (rc_state)
        ST_IDLE: begin
          rc_bus_error <= 1'b0;
          if (rc_accept) begin
            rc_state <= ST_LOAD;
            rc_idle  <= 1'b0;
          end
        end
        ST_LOAD: begin
          if (rc_stopping) rc_state <= ST_DRAIN;
          else if (rc_load_valid && (rc_load_channel == rc_k - 1'b1)) rc_state <= ST_DIGITS;
        end
        ST_DIGITS: begin
          if (rc_stopping) rc_state <= ST_DRAIN;
          else if (rc_mrc_done) rc_state <= ST_BUILD;
        end
        // A fault of the reconstruction ends the conversion through the
        // drain with an error and nothing written.
        ST_BUILD: begin
          if (rc_stopping) begin
            rc_state <= ST_DRAIN;
          end else if (rc_rec_fault) begin
            rc_bus_error <= 1'b1;
            rc_state <= ST_DRAIN;
          end else if (rc_rec_result_ready) begin
            rc_state <= ST_WRITE;
          end
        end
        ST_WRITE: begin
          if (rc_wr_req_valid && rc_wr_req_ready) rc_write_requested <= 1'b1;
          if ((rc_wr_data_valid && rc_wr_data_ready) || rc_store_accept)
            rc_beats <= rc_beats + 1'b1;
          if (rc_write_requested && (rc_beats == {1'b0, rc_words})) rc_state <= ST_RESPONSE;
          if (rc_sink_ks && (rc_beats == {1'b0, rc_words})) rc_state <= ST_DONE;
          // A key store write already offered is let through first.
          if (rc_sink_ks && rc_faulted && (!rc_store_valid || rc_store_accept)) begin
            rc_bus_error <= 1'b1;
            rc_state <= ST_DRAIN;
          end
        end
        ST_RESPONSE: begin
          if (rc_wr_done) begin
            rc_bus_error <= rc_wr_error || rc_faulted;
            rc_state <= rc_faulted ? ST_DRAIN : ST_DONE;
          end
        end
        // Words of a faulted result left in the output FIFO are dropped here.
        ST_DRAIN: begin
          if (rc_drained && (rc_sweep == rc_k)) rc_state <= ST_DONE;
        end
        default: begin
          rc_done  <= 1'b1;
          rc_state <= ST_IDLE;
          rc_idle  <= 1'b1;
        end
      endcase
    end
  end

  // write client
  assign rc_wr_req_valid = rc_write_phase && !rc_sink_ks && !rc_write_requested;
  assign rc_wr_req_addr  = rc_dst;
  assign rc_wr_req_words = {1'b0, rc_words};
  wire rc_filler_valid = rc_faulted && rc_strobe_off && (rc_beats != {1'b0, rc_words});
  assign rc_wr_data_valid = rc_write_phase && rc_write_requested &&
      (rc_rec_out_valid || rc_filler_valid);
  assign rc_wr_data = rc_strobe_off ? {DWORD{1'b0}} : rc_rec_out_data;
  assign rc_wr_data_strobe_off = rc_strobe_off;

  // A beat already offered keeps its strobes, so the abort takes effect from
  // the next beat on and the payload stays stable while it waits.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rc_strobe_off <= 1'b0;
    else if (rc_state == ST_IDLE) rc_strobe_off <= 1'b0;
    else if ((rc_abort || rc_write_fault) && (!rc_wr_data_valid || rc_wr_data_ready))
      rc_strobe_off <= 1'b1;
  end

  // reconstruction fault
  // The flag rises a cycle after the fault, when the reads in flight have
  // reached the output FIFO. From then on a beat the FIFO cannot give goes
  // out as zeros without strobes, so the burst still gets all its beats.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rc_faulted <= 1'b0;
    else if (rc_state == ST_IDLE) rc_faulted <= 1'b0;
    else if (rc_rec_fault) rc_faulted <= 1'b1;
  end

  // key store client
  // The reconstruction reads the modulus, and a result for the key store goes
  // out on the same client once every read has returned.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rc_store_addr <= {KS_ADDR_W{1'b0}};
    else if (!rc_write_phase) rc_store_addr <= rc_dst[KS_ADDR_W-1:0];
    else if (rc_store_accept) rc_store_addr <= rc_store_addr + 1'b1;
  end

  assign rc_ks_req_valid = rc_rec_ks_req_valid || rc_store_valid;
  assign rc_ks_req_write = rc_storing;
  assign rc_ks_req_addr  = rc_storing ? rc_store_addr : rc_rec_ks_req_addr;
  assign rc_ks_req_wdata = rc_rec_out_data;

  sjp_revconv_mrc #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_mrc (
      .clk(clk),
      .rst_n(rst_n),
      .mrc_load_valid(rc_load_valid),
      .mrc_load_channel(rc_load_channel),
      .mrc_load_data(rc_load_data),
      .mrc_start((rc_state == ST_LOAD) && !rc_stopping && rc_load_valid &&
                 (rc_load_channel == rc_k - 1'b1)),
      .mrc_channels(rc_k),
      .mrc_abort(rc_stopping || (rc_state == ST_DRAIN)),
      .mrc_sweep_en(rc_sweep_en),
      .mrc_sweep_addr(rc_sweep[CA_W-1:0]),
      .mrc_busy(rc_mrc_busy),
      .mrc_done(rc_mrc_done),
      .mrc_digit_rd_en(rc_digit_rd_en),
      .mrc_digit_rd_addr(rc_digit_rd_addr),
      .mrc_digit_rd_data(rc_digit_rd_data)
  );

  sjp_revconv_recon #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_recon (
      .clk(clk),
      .rst_n(rst_n),
      .rec_scan_start(rc_scan_start),
      .rec_n_addr(rc_n_addr),
      .rec_words(rc_words),
      .rec_exact(rc_exact),
      .rec_build_start((rc_state == ST_DIGITS) && !rc_stopping && rc_mrc_done),
      .rec_channels(rc_k),
      .rec_abort(rc_stopping || (rc_state == ST_DRAIN)),
      .rec_sweep_en(rc_sweep_en),
      .rec_sweep_addr(rc_sweep),
      .rec_busy(rc_rec_busy),
      .rec_result_ready(rc_rec_result_ready),
      .rec_fault(rc_rec_fault),
      .rec_digit_rd_en(rc_digit_rd_en),
      .rec_digit_rd_addr(rc_digit_rd_addr),
      .rec_digit_rd_data(rc_digit_rd_data),
      .rec_ks_req_valid(rc_rec_ks_req_valid),
      .rec_ks_req_addr(rc_rec_ks_req_addr),
      .rec_ks_req_ready(rc_ks_req_ready),
      .rec_ks_rsp_valid(rc_ks_rsp_valid),
      .rec_ks_rsp_data(rc_ks_rsp_data),
      .rec_out_valid(rc_rec_out_valid),
      .rec_out_data(rc_rec_out_data),
      .rec_out_ready((rc_write_phase && rc_write_requested && rc_wr_data_ready) || rc_store_accept ||
                     (rc_state == ST_DRAIN))
  );

endmodule
