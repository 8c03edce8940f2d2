// AXI4 master rules: handshakes, burst shape, wlast and outstanding limits.
module sjp_axi_master_checker #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    input wire clk,
    input wire rst_n,
    input wire [31:0] m_axi_awaddr,
    input wire [7:0] m_axi_awlen,
    input wire [2:0] m_axi_awsize,
    input wire [1:0] m_axi_awburst,
    input wire [3:0] m_axi_awcache,
    input wire [2:0] m_axi_awprot,
    input wire m_axi_awvalid,
    input wire m_axi_awready,
    input wire [63:0] m_axi_wdata,
    input wire [7:0] m_axi_wstrb,
    input wire m_axi_wlast,
    input wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire m_axi_bvalid,
    input wire m_axi_bready,
    input wire [31:0] m_axi_araddr,
    input wire [7:0] m_axi_arlen,
    input wire [2:0] m_axi_arsize,
    input wire [1:0] m_axi_arburst,
    input wire [3:0] m_axi_arcache,
    input wire [2:0] m_axi_arprot,
    input wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    input wire m_axi_rready
);

  localparam OUTSTANDING = 4;
  localparam BURST_MAX = 16;

  // quiet in the first cycle after reset
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> !(m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_rready || m_axi_bready))
  else $error("AXI master active in the first cycle after reset");

  // address channels hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arlen}
  ))
  else $error("read address dropped or changed");
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen}
  ))
  else $error("write address dropped or changed");
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("write data dropped or changed");

  // burst shape
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen < BURST_MAX && m_axi_arsize == 3'd3 &&
      m_axi_arburst == 2'b01 && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000 &&
      {1'b0, m_axi_araddr[11:0]} + {m_axi_arlen, 3'b000} + 13'd8 <= 13'h1000)
  else $error("bad read burst at %h len %0d", m_axi_araddr, m_axi_arlen);
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen < BURST_MAX && m_axi_awsize == 3'd3 &&
      m_axi_awburst == 2'b01 && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 &&
      {1'b0, m_axi_awaddr[11:0]} + {m_axi_awlen, 3'b000} + 13'd8 <= 13'h1000)
  else $error("bad write burst at %h len %0d", m_axi_awaddr, m_axi_awlen);

  // wlast on the last beat, outstanding limits
  int write_lengths [$];
  int write_beat;
  bit write_offered;
  int reads_open;
  int writes_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_lengths.delete();
      write_offered <= 0;
      write_beat <= 0;
      reads_open <= 0;
      writes_open <= 0;
    end else begin
      // data may lead its address, so bursts are counted from the first cycle offered
      if (m_axi_awvalid && !write_offered) write_lengths.push_back(int'(m_axi_awlen) + 1);
      write_offered <= m_axi_awvalid && !m_axi_awready;
      if (m_axi_wvalid && m_axi_wready) begin
        assert (write_lengths.size() > 0)
        else $error("write beat without a burst");
        if (write_lengths.size() > 0) begin
          assert (m_axi_wlast == (write_beat + 1 == write_lengths[0]))
          else $error("wlast wrong on beat %0d of %0d", write_beat + 1, write_lengths[0]);
          if (write_beat + 1 == write_lengths[0]) begin
            void'(write_lengths.pop_front());
            write_beat <= 0;
          end else begin
            write_beat <= write_beat + 1;
          end
        end
      end
      reads_open <= reads_open + int'(m_axi_arvalid && m_axi_arready) -
          int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_open <= writes_open + int'(m_axi_awvalid && m_axi_awready) -
          int'(m_axi_bvalid && m_axi_bready);
      assert (reads_open <= OUTSTANDING)
      else $error("%0d read bursts outstanding", reads_open);
      assert (writes_open <= OUTSTANDING)
      else $error("%0d write bursts outstanding", writes_open);
    end
  end

  // Cover points
  c_write_beat_masked :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && m_axi_wready && m_axi_wstrb == 8'd0);
  c_reads_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) reads_open == OUTSTANDING);

endmodule

bind sjp_axi_master sjp_axi_master_checker #(
    .LANES(LANES),
    .CONTEXTS(CONTEXTS),
    .MAX_BITS(MAX_BITS)
) u_axi_master_checker (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot(m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready)
);
