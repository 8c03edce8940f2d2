// AXI4-Lite slave and command handshake rules of the host port.
module sjp_host_checker #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    input wire clk,
    input wire rst_n,
    input wire irq,
    input wire s_axil_awvalid,
    input wire s_axil_awready,
    input wire s_axil_wvalid,
    input wire s_axil_wready,
    input wire [1:0] s_axil_bresp,
    input wire s_axil_bvalid,
    input wire s_axil_bready,
    input wire s_axil_arvalid,
    input wire s_axil_arready,
    input wire [31:0] s_axil_rdata,
    input wire s_axil_rvalid,
    input wire s_axil_rready,
    input wire cmd_valid,
    input wire cmd_ready,
    input wire [7:0] cmd_tag,
    input wire [3:0] cmd_op,
    input wire [31:0] cmd_src,
    input wire [31:0] cmd_dst,
    input wire cpl_valid,
    input wire cpl_ready,
    input wire abort_valid,
    input wire [4:0] host_outstanding,
    input wire [4:0] host_cpl_count,
    input wire [11:0] read_addr,
    input wire [31:0] host_read_data,
    input wire write_go,
    input wire [11:0] write_addr,
    input wire [31:0] write_data,
    input wire host_cpl_pop,
    input wire [7:0] host_cpl_head_tag,
    input wire host_overflow,
    input wire ready,
    input wire host_ready_seen,
    input wire host_ready_event
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam QUEUE_DEPTH = 16;

  // nothing is offered or accepted in the first cycle after reset
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> !(s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid ||
          cmd_valid || cpl_ready || irq || abort_valid))
  else $error("host port active in the first cycle after reset");

  // responses hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response dropped or changed");
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ))
  else $error("read response dropped or changed");

  // command push holds until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      {cmd_tag, cmd_op, cmd_src, cmd_dst}
  ))
  else $error("command push dropped or changed");

  // A push is refused only when 16 commands are outstanding. The count is the
  // one of the decision cycle, so a completion posted in that same cycle does
  // not turn the refusal into an error.
  assert property (@(posedge clk) disable iff (!rst_n)
      host_outstanding <= QUEUE_DEPTH && host_cpl_count <= QUEUE_DEPTH)
  else $error("outstanding or completion count above 16");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> host_outstanding < QUEUE_DEPTH)
  else $error("push offered with 16 outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      s_axil_bvalid
  ) && s_axil_bresp == 2'b10 |-> $past(
      host_outstanding
  ) == QUEUE_DEPTH)
  else $error("SLVERR with fewer than 16 outstanding");

  // abort is a single-cycle pulse
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid |=> !abort_valid)
  else $error("abort longer than one cycle");

  // Requests in the same cycle. A read returns the values from before the
  // edge of its address handshake, whatever write takes effect there.
  a_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && s_axil_arready |=> s_axil_rdata == $past(
      host_read_data
  ));

  a_cpl_data_read_with_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && s_axil_arready && read_addr == REG_CPL_DATA && host_cpl_pop |=>
      s_axil_rdata[31] && s_axil_rdata[7:0] == $past(
      host_cpl_head_tag
  ));

  // one write at a time, so no two register writes take effect at one edge
  a_one_write_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid || cmd_valid |-> !s_axil_awready && !s_axil_wready);

  // a pop and a completion entering at one edge keep the completion count
  a_pop_with_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_cpl_pop && cpl_valid && cpl_ready |=> host_cpl_count == $past(
      host_cpl_count
  ));

  // a pop of an empty queue is ignored, and a completion entering becomes the head
  a_pop_of_empty_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_go && write_addr == REG_CPL_POP && host_cpl_count == 0 |-> !host_cpl_pop ##1
      host_cpl_count == 5'($past(
      cpl_valid && cpl_ready
  )));

  a_full_queue_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_cpl_count == QUEUE_DEPTH |-> !cpl_ready);

  // A push decided with 16 outstanding is refused, even if a completion
  // frees an entry at that edge. A push taken beside a completion keeps the count.
  a_push_refused_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_go && write_addr == REG_CMD_PUSH && host_outstanding == QUEUE_DEPTH |=>
      s_axil_bvalid && s_axil_bresp == 2'b10 && !cmd_valid);

  a_push_with_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready && cpl_valid && cpl_ready |=>
      host_outstanding == $past(
      host_outstanding
  ));

  // OVERFLOW is set by a refused push and cleared by a later write of one
  a_overflow_set :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      s_axil_bvalid
  ) && s_axil_bresp == 2'b10 |-> host_overflow);

  a_overflow_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_go && ((write_addr == REG_ERROR && write_data[0]) ||
      (write_addr == REG_IRQ_STATUS && write_data[1])) |=> !host_overflow);

  // READY_EVENT set by a rise of READY wins over a clear at the same edge
  a_ready_event_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready && !host_ready_seen |=> host_ready_event);

  // Cover points
  c_queue_full_push :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && s_axil_bresp == 2'b10);
  c_cpl_queue_full_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready && host_cpl_count == QUEUE_DEPTH);
  c_reset_mid_traffic :
  cover property (@(posedge clk) rst_n && host_outstanding != 0 ##1 !rst_n);
  c_access_after_reset :
  cover property (@(posedge clk) $rose(rst_n) && (s_axil_awvalid || s_axil_arvalid));
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

endmodule

bind sjp_host sjp_host_checker #(
    .LANES(LANES),
    .CONTEXTS(CONTEXTS),
    .MAX_BITS(MAX_BITS)
) u_host_checker (
    .clk(clk),
    .rst_n(rst_n),
    .irq(irq),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_tag(cmd_tag),
    .cmd_op(cmd_op),
    .cmd_src(cmd_src),
    .cmd_dst(cmd_dst),
    .cpl_valid(cpl_valid),
    .cpl_ready(cpl_ready),
    .abort_valid(abort_valid),
    .host_outstanding(host_outstanding),
    .host_cpl_count(host_cpl_count),
    .read_addr(host_read_addr),
    .host_read_data(host_read_data),
    .write_go(host_write_go),
    .write_addr(host_write_addr),
    .write_data(host_w_data),
    .host_cpl_pop(host_cpl_pop),
    .host_cpl_head_tag(host_cpl_head[7:0]),
    .host_overflow(host_overflow),
    .ready(ready),
    .host_ready_seen(host_ready_seen),
    .host_ready_event(host_ready_event)
);
