// 64-bit AXI4 master for the converters and key setup.
// Each client request of up to 128 words is cut into INCR bursts of at most
// 16 beats that stop at every 4 KB boundary. Bursts go out in request order
// with a single ID, so responses return in order, and small FIFOs remember
// which client and which request each outstanding burst belongs to. At most
// four read bursts and four write bursts are outstanding.
module sjp_axi_master (
    clk,
    rst_n,
    rd_req_valid,
    rd_req_ready,
    rd_req_addr,
    rd_req_words,
    rd_data_valid,
    rd_data_ready,
    rd_data,
    rd_data_last,
    rd_data_error,
    wr_req_valid,
    wr_req_ready,
    wr_req_addr,
    wr_req_words,
    wr_data_valid,
    wr_data_ready,
    wr_data,
    wr_data_strobe_off,
    wr_done,
    wr_error,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  `include "sjp_params.vh"
  `include "sjp_defs.vh"

  localparam REQ_W = WORDS_W + 1;

  input clk;
  input rst_n;

  // read clients: 0 forward converter, 1 key setup
  input [1:0] rd_req_valid;
  output reg [1:0] rd_req_ready;
  input [2*ADDR_W-1:0] rd_req_addr;
  input [2*REQ_W-1:0] rd_req_words;
  // read data is shared, and rd_data_valid names the client it belongs to
  output [1:0] rd_data_valid;
  input [1:0] rd_data_ready;
  output [63:0] rd_data;
  output rd_data_last;
  output rd_data_error;

  // write client: reverse converter
  input wr_req_valid;
  output wr_req_ready;
  input [ADDR_W-1:0] wr_req_addr;
  input [REQ_W-1:0] wr_req_words;
  input wr_data_valid;
  output wr_data_ready;
  input [63:0] wr_data;
  input wr_data_strobe_off;
  output reg wr_done;
  output reg wr_error;

  // AXI4 master
  output reg [31:0] m_axi_awaddr;
  output reg [7:0] m_axi_awlen;
  output [2:0] m_axi_awsize;
  output [1:0] m_axi_awburst;
  output [3:0] m_axi_awcache;
  output [2:0] m_axi_awprot;
  output reg m_axi_awvalid;
  input m_axi_awready;
  output [63:0] m_axi_wdata;
  output [7:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;
  input [1:0] m_axi_bresp;
  input m_axi_bvalid;
  output m_axi_bready;
  output reg [31:0] m_axi_araddr;
  output reg [7:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output [3:0] m_axi_arcache;
  output [2:0] m_axi_arprot;
  output reg m_axi_arvalid;
  input m_axi_arready;
  input [63:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;

  localparam BURST_MAX = 16;
  localparam LEN_W = 5;
  localparam PAGE_BEATS = 512;
  localparam OUTSTANDING = 4;
  localparam TRACK_COUNT_W = 3;
  localparam [2:0] AXI_SIZE_8 = 3'd3;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [3:0] AXI_CACHE = 4'b0011;
  localparam [2:0] AXI_PROT = 3'b000;

  assign m_axi_arsize  = AXI_SIZE_8;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = AXI_PROT;
  assign m_axi_awsize  = AXI_SIZE_8;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = AXI_PROT;

  // Beats of the next burst: the words left, 16, or up to the 4 KB boundary
  function [LEN_W-1:0] burst_beats;
    input [8:0] page_beat;
    input [REQ_W-1:0] words;
    reg [9:0] page_left;
    reg [REQ_W-1:0] limit;
    begin
      page_left = PAGE_BEATS[9:0] - {1'b0, page_beat};
      limit = (words > BURST_MAX[REQ_W-1:0]) ? BURST_MAX[REQ_W-1:0] : words;
      if ({2'b00, limit} > page_left) begin
        burst_beats = page_left[LEN_W-1:0];
      end else begin
        burst_beats = limit[LEN_W-1:0];
      end
    end
  endfunction

  // Read requests
  reg axm_rd_active;
  reg axm_rd_client;
  reg axm_rd_last_client;
  reg [ADDR_W-1:0] axm_rd_addr;
  reg [REQ_W-1:0] axm_rd_left;
  reg axm_rd_pick;

  always @(*) begin
    axm_rd_pick  = axm_rd_last_client ? !rd_req_valid[0] : rd_req_valid[1];
    rd_req_ready = 2'b00;
    if (!axm_rd_active && (rd_req_valid != 2'b00)) begin
      rd_req_ready[axm_rd_pick] = 1'b1;
    end
  end

  // Read bursts in flight: client and last-of-request flag
  wire axm_rd_track_ready;
  wire axm_rd_track_valid;
  wire [1:0] axm_rd_track_head;
  wire [TRACK_COUNT_W-1:0] axm_rd_track_count;
  wire [LEN_W-1:0] axm_rd_beats = burst_beats(axm_rd_addr[11:3], axm_rd_left);
  wire axm_rd_issue = axm_rd_active && !m_axi_arvalid && axm_rd_track_ready;
  wire axm_rd_final = ({{(REQ_W - LEN_W) {1'b0}}, axm_rd_beats} == axm_rd_left);
  wire axm_rd_beat = m_axi_rvalid && m_axi_rready;

  sjp_fifo #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .WIDTH(2),
      .DEPTH(OUTSTANDING),
      .COUNT_W(TRACK_COUNT_W)
  ) u_rd_track (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(axm_rd_issue),
      .push_ready(axm_rd_track_ready),
      .push_data({axm_rd_final, axm_rd_client}),
      .pop_valid(axm_rd_track_valid),
      .pop_ready(axm_rd_beat && m_axi_rlast),
      .pop_data(axm_rd_track_head),
      .count(axm_rd_track_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axm_rd_active      <= 1'b0;
      axm_rd_client      <= 1'b0;
      axm_rd_last_client <= 1'b1;
      axm_rd_addr        <= {ADDR_W{1'b0}};
      axm_rd_left        <= {REQ_W{1'b0}};
      m_axi_arvalid      <= 1'b0;
      m_axi_araddr       <= 32'd0;
      m_axi_arlen        <= 8'd0;
    end else begin
      if (rd_req_ready != 2'b00) begin
        axm_rd_active      <= 1'b1;
        axm_rd_client      <= axm_rd_pick;
        axm_rd_last_client <= axm_rd_pick;
        axm_rd_addr        <= rd_req_addr[axm_rd_pick*ADDR_W+:ADDR_W];
        axm_rd_left        <= rd_req_words[axm_rd_pick*REQ_W+:REQ_W];
      end
      if (m_axi_arvalid && m_axi_arready) begin
        m_axi_arvalid <= 1'b0;
      end
      if (axm_rd_issue) begin
        m_axi_arvalid <= 1'b1;
        m_axi_araddr  <= axm_rd_addr;
        m_axi_arlen   <= {{(8 - LEN_W) {1'b0}}, axm_rd_beats - 1'b1};
        axm_rd_addr   <= axm_rd_addr + {{(ADDR_W - LEN_W - 3) {1'b0}}, axm_rd_beats, 3'b000};
        axm_rd_left   <= axm_rd_left - {{(REQ_W - LEN_W) {1'b0}}, axm_rd_beats};
        if (axm_rd_final) begin
          axm_rd_active <= 1'b0;
        end
      end
    end
  end

  // Read data routing
  assign rd_data_valid[0] = m_axi_rvalid && axm_rd_track_valid && !axm_rd_track_head[0];
  assign rd_data_valid[1] = m_axi_rvalid && axm_rd_track_valid && axm_rd_track_head[0];
  assign m_axi_rready = axm_rd_track_valid && rd_data_ready[axm_rd_track_head[0]];
  assign rd_data = m_axi_rdata;
  assign rd_data_last = m_axi_rlast && axm_rd_track_head[1];
  assign rd_data_error = m_axi_rresp[1];

  // Write requests
  reg axm_wr_active;
  reg [ADDR_W-1:0] axm_wr_addr;
  reg [REQ_W-1:0] axm_wr_left;

  assign wr_req_ready = !axm_wr_active;

  wire axm_wr_len_ready;
  wire axm_wr_len_valid;
  wire [LEN_W-1:0] axm_wr_len_head;
  wire [TRACK_COUNT_W-1:0] axm_wr_len_count;
  wire axm_wr_b_ready;
  wire axm_wr_b_valid;
  wire axm_wr_b_head;
  wire [TRACK_COUNT_W-1:0] axm_wr_b_count;
  wire [LEN_W-1:0] axm_wr_beats = burst_beats(axm_wr_addr[11:3], axm_wr_left);
  wire axm_wr_issue = axm_wr_active && !m_axi_awvalid && axm_wr_b_ready;
  wire axm_wr_final = ({{(REQ_W - LEN_W) {1'b0}}, axm_wr_beats} == axm_wr_left);
  reg [LEN_W-1:0] axm_wr_beat;
  wire axm_wr_beat_fire = m_axi_wvalid && m_axi_wready;
  wire axm_wr_response = m_axi_bvalid && m_axi_bready;

  // Beats per burst for the W channel
  sjp_fifo #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .WIDTH(LEN_W),
      .DEPTH(OUTSTANDING),
      .COUNT_W(TRACK_COUNT_W)
  ) u_wr_len (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(axm_wr_issue),
      .push_ready(axm_wr_len_ready),
      .push_data(axm_wr_beats),
      .pop_valid(axm_wr_len_valid),
      .pop_ready(axm_wr_beat_fire && m_axi_wlast),
      .pop_data(axm_wr_len_head),
      .count(axm_wr_len_count)
  );

  // Last-of-request flag per burst for the B channel
  sjp_fifo #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .WIDTH(1),
      .DEPTH(OUTSTANDING),
      .COUNT_W(TRACK_COUNT_W)
  ) u_wr_b (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(axm_wr_issue),
      .push_ready(axm_wr_b_ready),
      .push_data(axm_wr_final),
      .pop_valid(axm_wr_b_valid),
      .pop_ready(axm_wr_response),
      .pop_data(axm_wr_b_head),
      .count(axm_wr_b_count)
  );

  reg axm_wr_error_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axm_wr_active     <= 1'b0;
      axm_wr_addr       <= {ADDR_W{1'b0}};
      axm_wr_left       <= {REQ_W{1'b0}};
      axm_wr_beat       <= {LEN_W{1'b0}};
      axm_wr_error_seen <= 1'b0;
      m_axi_awvalid     <= 1'b0;
      m_axi_awaddr      <= 32'd0;
      m_axi_awlen       <= 8'd0;
      wr_done           <= 1'b0;
      wr_error          <= 1'b0;
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        axm_wr_active <= 1'b1;
        axm_wr_addr   <= wr_req_addr;
        axm_wr_left   <= wr_req_words;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        m_axi_awvalid <= 1'b0;
      end
      if (axm_wr_issue) begin
        m_axi_awvalid <= 1'b1;
        m_axi_awaddr  <= axm_wr_addr;
        m_axi_awlen   <= {{(8 - LEN_W) {1'b0}}, axm_wr_beats - 1'b1};
        axm_wr_addr   <= axm_wr_addr + {{(ADDR_W - LEN_W - 3) {1'b0}}, axm_wr_beats, 3'b000};
        axm_wr_left   <= axm_wr_left - {{(REQ_W - LEN_W) {1'b0}}, axm_wr_beats};
        if (axm_wr_final) begin
          axm_wr_active <= 1'b0;
        end
      end

      // beat count within the burst
      if (axm_wr_beat_fire) begin
        axm_wr_beat <= m_axi_wlast ? {LEN_W{1'b0}} : axm_wr_beat + 1'b1;
      end

      // responses
      wr_done <= 1'b0;
      if (axm_wr_response) begin
        if (axm_wr_b_head) begin
          wr_done <= 1'b1;
          wr_error <= axm_wr_error_seen || m_axi_bresp[1];
          axm_wr_error_seen <= 1'b0;
        end else begin
          axm_wr_error_seen <= axm_wr_error_seen || m_axi_bresp[1];
        end
      end
    end
  end

  assign m_axi_wvalid  = wr_data_valid && axm_wr_len_valid;
  assign wr_data_ready = m_axi_wready && axm_wr_len_valid;
  assign m_axi_wdata   = wr_data;
  assign m_axi_wstrb   = wr_data_strobe_off ? 8'h00 : 8'hff;
  assign m_axi_wlast   = (axm_wr_beat == axm_wr_len_head - 1'b1);
  assign m_axi_bready  = axm_wr_b_valid;

  wire axm_unused = &{1'b0, axm_rd_track_count, axm_wr_len_ready, axm_wr_len_count, axm_wr_b_count,
                      m_axi_rresp[0], m_axi_bresp[0]};

endmodule
