// Reverse converter assertions
module sjp_revconv_checker #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    clk,
    rst_n,
    rc_req_valid,
    rc_req_ready,
    rc_req_words,
    rc_req_dst,
    rc_req_sink_ks,
    rc_req_exact,
    rc_done,
    rc_bus_error,
    rc_rd_valid,
    rc_rd_ready,
    rc_rd_addr,
    rc_ks_req_valid,
    rc_ks_req_ready,
    rc_ks_req_write,
    rc_ks_req_addr,
    rc_ks_req_wdata,
    rc_wr_req_valid,
    rc_wr_req_ready,
    rc_wr_req_addr,
    rc_wr_req_words,
    rc_wr_data_valid,
    rc_wr_data_ready,
    rc_wr_data,
    rc_wr_data_strobe_off,
    rc_wr_done,
    digit_valid,
    digit_value,
    digit_c,
    reduce_valid,
    reduce_negative,
    rec_out_valid,
    rec_fault,
    ram_clearing,
    ram_clear_collision
);

  `include "sjp_params.vh"

  input logic clk;
  input logic rst_n;
  input logic rc_req_valid;
  input logic rc_req_ready;
  input logic [WORDS_W-1:0] rc_req_words;
  input logic [ADDR_W-1:0] rc_req_dst;
  input logic rc_req_sink_ks;
  input logic rc_req_exact;
  input logic rc_done;
  input logic rc_bus_error;
  input logic rc_rd_valid;
  input logic rc_rd_ready;
  input logic [WADDR_W-1:0] rc_rd_addr;
  input logic rc_ks_req_valid;
  input logic rc_ks_req_ready;
  input logic rc_ks_req_write;
  input logic [KS_ADDR_W-1:0] rc_ks_req_addr;
  input logic [63:0] rc_ks_req_wdata;
  input logic rc_wr_req_valid;
  input logic rc_wr_req_ready;
  input logic [ADDR_W-1:0] rc_wr_req_addr;
  input logic [WORDS_W:0] rc_wr_req_words;
  input logic rc_wr_data_valid;
  input logic rc_wr_data_ready;
  input logic [63:0] rc_wr_data;
  input logic rc_wr_data_strobe_off;
  input logic rc_wr_done;
  input logic digit_valid;
  input logic [31:0] digit_value;
  input logic [11:0] digit_c;
  input logic reduce_valid;
  input logic reduce_negative;
  input logic rec_out_valid;
  input logic rec_fault;
  input logic ram_clearing;
  input logic ram_clear_collision;

  // request handshakes hold their payload
  assert property (@(posedge clk) disable iff (!rst_n)
      rc_rd_valid && !rc_rd_ready |=> rc_rd_valid && $stable(
      rc_rd_addr
  ))
  else $error("lane read request dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      rc_ks_req_valid && !rc_ks_req_ready |=> rc_ks_req_valid && $stable(
      rc_ks_req_addr
  ) && $stable(
      rc_ks_req_write
  ) && (!rc_ks_req_write || $stable(
      rc_ks_req_wdata
  )))
  else $error("key store request dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      rc_wr_req_valid && !rc_wr_req_ready |=>
      rc_wr_req_valid && $stable(
      rc_wr_req_addr
  ) && $stable(
      rc_wr_req_words
  ))
  else $error("write request dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      rc_wr_data_valid && !rc_wr_data_ready |=>
      rc_wr_data_valid && $stable(
      rc_wr_data
  ) && $stable(
      rc_wr_data_strobe_off
  ))
  else $error("write beat dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) rc_done |=> !rc_done)
  else $error("done longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) rc_req_valid && rc_req_ready |=> !rc_req_ready)
  else $error("second request accepted while busy");

  // every mixed-radix digit is canonical
  assert property (@(posedge clk) disable iff (!rst_n)
      digit_valid |-> ({1'b0, digit_value} < (33'h1_0000_0000 - {21'd0, digit_c})))
  else $error("mixed-radix digit not below its modulus");

  // the quotient estimate never exceeds floor(X / N)
  assert property (@(posedge clk) disable iff (!rst_n) reduce_valid |-> !reduce_negative)
  else $error("quotient estimate too large");

  // exactly the requested beats go out, and the write ends before done
  int beats_owed;
  int words_requested;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_owed <= 0;
      words_requested <= 0;
    end else begin
      if (rc_req_valid && rc_req_ready) words_requested <= int'(rc_req_words);
      beats_owed <= beats_owed + ((rc_wr_req_valid && rc_wr_req_ready) ? int'(rc_wr_req_words) : 0)
          - ((rc_wr_data_valid && rc_wr_data_ready) ? 1 : 0);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rc_wr_req_valid |-> int'(rc_wr_req_words) == words_requested)
  else $error("write request length differs from the request");

  assert property (@(posedge clk) disable iff (!rst_n) beats_owed >= 0)
  else $error("more beats than requested");

  assert property (@(posedge clk) disable iff (!rst_n) rc_done |-> beats_owed == 0)
  else $error("done with beats outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) rc_wr_done |-> beats_owed == 0)
  else $error("write response before the last beat");

  assert property (@(posedge clk) disable iff (!rst_n) rc_done |-> !rec_out_valid)
  else $error("result words left in the output FIFO at done");

  // RAM clears
  // The zeroing of the internal RAMs ends before done, and never takes the
  // write port of a RAM in a cycle when it carries data.
  assert property (@(posedge clk) disable iff (!rst_n) rc_done |-> !ram_clearing)
  else $error("done while an internal RAM is still being cleared");

  assert property (@(posedge clk) disable iff (!rst_n) !ram_clear_collision)
  else $error("RAM clear in the same cycle as a data write");

  // key store results
  // A sink request writes its words in order from its address, each exactly
  // once, and touches no AXI channel. An exact request reads no modulus.
  logic active;
  logic active_sink;
  logic active_exact;
  logic [KS_ADDR_W-1:0] store_next;
  int stores;
  wire store_write = rc_ks_req_valid && rc_ks_req_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      active_sink <= 1'b0;
      active_exact <= 1'b0;
      store_next <= '0;
      stores <= 0;
    end else if (rc_req_valid && rc_req_ready) begin
      active <= 1'b1;
      active_sink <= rc_req_sink_ks;
      active_exact <= rc_req_exact;
      store_next <= rc_req_dst[KS_ADDR_W-1:0];
      stores <= 0;
    end else begin
      if (rc_done) active <= 1'b0;
      if (store_write && rc_ks_req_ready) begin
        store_next <= store_next + 1'b1;
        stores <= stores + 1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      active && active_sink |-> !rc_wr_req_valid && !rc_wr_data_valid)
  else $error("AXI write during a key store conversion");

  assert property (@(posedge clk) disable iff (!rst_n)
      store_write |-> active && active_sink && rc_ks_req_addr == store_next &&
      stores < words_requested)
  else $error("key store write outside the result, or a word written twice");

  assert property (@(posedge clk) disable iff (!rst_n)
      rc_done && active_sink && !rc_bus_error |-> stores == words_requested)
  else $error("key store conversion done with words unwritten");

  assert property (@(posedge clk) disable iff (!rst_n)
      active && active_exact |-> !rc_ks_req_valid || rc_ks_req_write)
  else $error("modulus read in an exact conversion");

  // The unused encoding of the reconstruction, which ends the conversion with
  // an error, is never reached in normal operation, nor is the write's
  // fault ending. A fault-injection run forces it, so it turns this off.
  bit fault_inject;
  initial fault_inject = $test$plusargs("FAULT_INJECT");

  assert property (@(posedge clk) disable iff (!rst_n || fault_inject) !rec_fault)
  else $error("reconstruction in its unused state encoding");

endmodule

bind sjp_revconv sjp_revconv_checker #(
    .LANES(LANES),
    .CONTEXTS(CONTEXTS),
    .MAX_BITS(MAX_BITS)
) u_conv_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rc_req_valid(rc_req_valid),
    .rc_req_ready(rc_req_ready),
    .rc_req_words(rc_req_words),
    .rc_req_dst(rc_req_dst),
    .rc_req_sink_ks(rc_req_sink_ks),
    .rc_req_exact(rc_req_exact),
    .rc_done(rc_done),
    .rc_bus_error(rc_bus_error),
    .rc_rd_valid(rc_rd_valid),
    .rc_rd_ready(rc_rd_ready),
    .rc_rd_addr(rc_rd_addr),
    .rc_ks_req_valid(rc_ks_req_valid),
    .rc_ks_req_ready(rc_ks_req_ready),
    .rc_ks_req_write(rc_ks_req_write),
    .rc_ks_req_addr(rc_ks_req_addr),
    .rc_ks_req_wdata(rc_ks_req_wdata),
    .rc_wr_req_valid(rc_wr_req_valid),
    .rc_wr_req_ready(rc_wr_req_ready),
    .rc_wr_req_addr(rc_wr_req_addr),
    .rc_wr_req_words(rc_wr_req_words),
    .rc_wr_data_valid(rc_wr_data_valid),
    .rc_wr_data_ready(rc_wr_data_ready),
    .rc_wr_data(rc_wr_data),
    .rc_wr_data_strobe_off(rc_wr_data_strobe_off),
    .rc_wr_done(rc_wr_done),
    .digit_valid(u_mrc.mrc_valid_s16 && u_mrc.mrc_is_digit_s16),
    .digit_value(u_mrc.mrc_result_s16),
    .digit_c(u_mrc.mrc_c_s16),
    .reduce_valid(u_recon.u_final.final_valid_g7 && u_recon.u_final.final_tail_g7),
    .reduce_negative(u_recon.u_final.final_low_borrow[9]),
    .rec_out_valid(rc_rec_out_valid),
    .rec_fault(u_recon.rec_fault || u_recon.rec_state == 3'd7 || rc_faulted),
    .ram_clearing(u_mrc.mrc_state_clearing || u_recon.value_clearing),
    .ram_clear_collision((u_mrc.mrc_digit_write && u_mrc.mrc_digit_zero) ||
                         ((u_mrc.mrc_load_valid || u_mrc.mrc_state_update) &&
                          u_mrc.mrc_state_clear) || (u_recon.r_wr_en && u_recon.value_zero) ||
                         (u_recon.u_final.b_wr_en &&
                          (u_recon.u_final.out_clear || u_recon.u_final.b_sweep)))
);
