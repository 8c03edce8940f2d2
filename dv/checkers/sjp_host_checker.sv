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
    input wire [4:0] host_cpl_count
);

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
    .host_cpl_count(host_cpl_count)
);
