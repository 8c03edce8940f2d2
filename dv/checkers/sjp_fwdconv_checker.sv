// Forward converter assertions
module sjp_fwdconv_checker #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    clk,
    rst_n,
    fc_req_valid,
    fc_req_ready,
    fc_done,
    fc_rd_req_valid,
    fc_rd_req_ready,
    fc_rd_req_addr,
    fc_rd_req_words,
    fc_rd_data_valid,
    fc_rd_data_ready,
    fc_rd_data_last,
    fc_ks_req_valid,
    fc_ks_req_ready,
    fc_ks_req_write,
    fc_ks_req_addr,
    fc_ks_req_wdata,
    fill_ks,
    fill_clear,
    fill_base,
    fill_words,
    fc_wr_valid,
    fc_wr_ready,
    fc_wr_addr,
    fc_wr_data,
    fc_rs_valid,
    fc_rs_ready,
    fc_rs_addr,
    fc_rs_data,
    state_unused
);

  `include "sjp_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [1:0] fc_req_valid;
  input logic [1:0] fc_req_ready;
  input logic [1:0] fc_done;
  input logic fc_rd_req_valid;
  input logic fc_rd_req_ready;
  input logic [ADDR_W-1:0] fc_rd_req_addr;
  input logic [WORDS_W:0] fc_rd_req_words;
  input logic fc_rd_data_valid;
  input logic fc_rd_data_ready;
  input logic fc_rd_data_last;
  input logic fc_ks_req_valid;
  input logic fc_ks_req_ready;
  input logic fc_ks_req_write;
  input logic [KS_ADDR_W-1:0] fc_ks_req_addr;
  input logic [63:0] fc_ks_req_wdata;
  input logic fill_ks;
  input logic fill_clear;
  input logic [KS_ADDR_W-1:0] fill_base;
  input logic [WORDS_W-1:0] fill_words;
  input logic [LANES-1:0] fc_wr_valid;
  input logic [LANES-1:0] fc_wr_ready;
  input logic [LANES*WADDR_W-1:0] fc_wr_addr;
  input logic [LANES*32-1:0] fc_wr_data;
  input logic fc_rs_valid;
  input logic fc_rs_ready;
  input logic [RS_W-1:0] fc_rs_addr;
  input logic [31:0] fc_rs_data;
  input logic state_unused;

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fc_req_ready))
  else $error("both request ports granted");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fc_done))
  else $error("both ports done at once");

  assert property (@(posedge clk) disable iff (!rst_n) fc_done[0] |=> !fc_done[0])
  else $error("done longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) fc_done[1] |=> !fc_done[1])
  else $error("done longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      (fc_req_valid & fc_req_ready) != 2'b00 |=> fc_req_ready == 2'b00)
  else $error("second request accepted while busy");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_rd_req_valid && !fc_rd_req_ready |=>
      fc_rd_req_valid && $stable(
      fc_rd_req_addr
  ) && $stable(
      fc_rd_req_words
  ))
  else $error("read request dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_ks_req_valid && !fc_ks_req_ready |=> fc_ks_req_valid && $stable(
      fc_ks_req_addr
  ) && $stable(
      fc_ks_req_write
  ))
  else $error("key store request dropped or changed while stalled");

  // clear after read
  // The operand's reads go out in order from its base, and write k of a clear
  // request zeroes the word of read k after that read, so every word is
  // cleared exactly once.
  int  fill_reads;
  int  clear_writes;
  wire read_accept = fc_ks_req_valid && fc_ks_req_ready && !fc_ks_req_write && fill_ks;
  wire write_accept = fc_ks_req_valid && fc_ks_req_ready && fc_ks_req_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_reads   <= 0;
      clear_writes <= 0;
    end else if ((fc_req_valid & fc_req_ready) != 2'b00) begin
      fill_reads   <= 0;
      clear_writes <= 0;
    end else begin
      if (read_accept) fill_reads <= fill_reads + 1;
      if (write_accept) clear_writes <= clear_writes + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_ks_req_valid && fc_ks_req_write |-> fill_clear && fc_ks_req_wdata == 64'd0 &&
      clear_writes < fill_reads &&
      fc_ks_req_addr == fill_base + KS_ADDR_W'(clear_writes))
  else $error("key store write that is not the clear of a word already read");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_ks_req_valid && !fc_ks_req_write && fill_ks |->
      fc_ks_req_addr == fill_base + KS_ADDR_W'(fill_reads))
  else $error("operand read out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_done != 2'b00 |-> clear_writes == (fill_clear ? int'(fill_words) : 0))
  else $error("conversion done with operand words not cleared");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_rs_valid && !fc_rs_ready |=> fc_rs_valid && $stable(
      fc_rs_addr
  ) && $stable(
      fc_rs_data
  ))
  else $error("redundant write dropped or changed while stalled");

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane++) begin : gen_lane
      assert property (@(posedge clk) disable iff (!rst_n)
          fc_wr_valid[lane] && !fc_wr_ready[lane] |=> fc_wr_valid[lane] &&
          $stable(
          fc_wr_addr[lane*WADDR_W+:WADDR_W]
      ) && $stable(
          fc_wr_data[lane*32+:32]
      ))
      else $error("lane write dropped or changed while stalled");
    end
  endgenerate

  // last marks the final beat of the read
  int beats_left;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beats_left <= 0;
    else if (fc_rd_req_valid && fc_rd_req_ready) beats_left <= int'(fc_rd_req_words);
    else if (fc_rd_data_valid && fc_rd_data_ready) beats_left <= beats_left - 1;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_rd_data_valid && fc_rd_data_ready |-> beats_left > 0 && (fc_rd_data_last == (beats_left == 1)))
  else $error("read beat outside a request, or last on the wrong beat");

  assert property (@(posedge clk) disable iff (!rst_n) fc_rd_data_valid |-> fc_rd_data_ready)
  else $error("read data refused during the fill");

  // The unused state encodings, which end the conversion with an error, are
  // never reached in normal operation. A fault-injection run forces them, so
  // it turns this off.
  bit fault_inject;
  initial fault_inject = $test$plusargs("FAULT_INJECT");

  assert property (@(posedge clk) disable iff (!rst_n || fault_inject) !state_unused)
  else $error("forward converter in an unused state encoding");

endmodule

bind sjp_fwdconv sjp_fwdconv_checker #(
    .LANES(LANES),
    .CONTEXTS(CONTEXTS),
    .MAX_BITS(MAX_BITS)
) u_conv_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fc_req_valid(fc_req_valid),
    .fc_req_ready(fc_req_ready),
    .fc_done(fc_done),
    .fc_rd_req_valid(fc_rd_req_valid),
    .fc_rd_req_ready(fc_rd_req_ready),
    .fc_rd_req_addr(fc_rd_req_addr),
    .fc_rd_req_words(fc_rd_req_words),
    .fc_rd_data_valid(fc_rd_data_valid),
    .fc_rd_data_ready(fc_rd_data_ready),
    .fc_rd_data_last(fc_rd_data_last),
    .fc_ks_req_valid(fc_ks_req_valid),
    .fc_ks_req_ready(fc_ks_req_ready),
    .fc_ks_req_write(fc_ks_req_write),
    .fc_ks_req_addr(fc_ks_req_addr),
    .fc_ks_req_wdata(fc_ks_req_wdata),
    .fill_ks(fc_state == ST_FILL && fc_src_ks),
    .fill_clear(fc_clear),
    .fill_base(fc_src[KS_ADDR_W-1:0]),
    .fill_words(fc_words),
    .fc_wr_valid(fc_wr_valid),
    .fc_wr_ready(fc_wr_ready),
    .fc_wr_addr(fc_wr_addr),
    .fc_wr_data(fc_wr_data),
    .fc_rs_valid(fc_rs_valid),
    .fc_rs_ready(fc_rs_ready),
    .fc_rs_addr(fc_rs_addr),
    .fc_rs_data(fc_rs_data),
    .state_unused(fc_state > ST_DONE)
);
