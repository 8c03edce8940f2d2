// Netlist of sjp_top from unknown state through reset
`timescale 1ns / 1ps

module tb_sjp_netlist_reset;

  localparam RESET_CYCLES = 16;
  localparam WATCH_CYCLES = 200;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle;
  integer unknown = 0;

  wire irq;
  wire s_axil_awready;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  wire [31:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  wire [63:0] m_axi_wdata;
  wire [7:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [31:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  wire m_axi_rready;

  always #5 clk = ~clk;

  // every input idle, no transfer offered or accepted
  sjp_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .irq(irq),
      .s_axil_awaddr(12'd0),
      .s_axil_awprot(3'd0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(32'd0),
      .s_axil_wstrb(4'd0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b0),
      .s_axil_araddr(12'd0),
      .s_axil_arprot(3'd0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b0),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(1'b0),
      .m_axi_bresp(2'd0),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(m_axi_bready),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_rdata(64'd0),
      .m_axi_rresp(2'd0),
      .m_axi_rlast(1'b0),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready)
  );

  wire [10:0] control = {
    irq,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready
  };

  // sample in the middle of each cycle after the release
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #2 rst_n = 1'b1;
    for (cycle = 0; cycle < WATCH_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= 10)
          $display("FAIL cycle %0d after reset: control outputs %b", cycle, control);
      end
    end
    if (unknown == 0)
      $display("PASS netlist_reset: control outputs known for %0d cycles", WATCH_CYCLES);
    else
      $display(
          "FAIL netlist_reset: unknown control outputs in %0d of %0d cycles", unknown, WATCH_CYCLES
      );
    $finish;
  end

endmodule
