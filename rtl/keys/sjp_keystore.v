// Key store: one single-port RAM of 64-bit words holding the binary key
// material of every bank, shared round-robin by key setup (client 0, read and
// write), the forward converter (client 1), the reverse converter (client 2)
// and the exponentiation controller (client 3, read only). One request is
// accepted per cycle, and read data returns exactly three cycles after the
// accept cycle.
module sjp_keystore (
    clk,
    rst_n,
    ks_req_valid,
    ks_req_write,
    ks_req_addr,
    ks_req_wdata,
    ks_req_ready,
    ks_rsp_valid,
    ks_rsp_data
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CLIENTS = 4;
  localparam CLIENT_W = 2;
  localparam WORD = 64;

  input clk;
  input rst_n;
  input [CLIENTS-1:0] ks_req_valid;
  input [CLIENTS-1:0] ks_req_write;
  input [CLIENTS*KS_ADDR_W-1:0] ks_req_addr;
  input [CLIENTS*WORD-1:0] ks_req_wdata;
  output [CLIENTS-1:0] ks_req_ready;
  output [CLIENTS-1:0] ks_rsp_valid;
  output [CLIENTS*WORD-1:0] ks_rsp_data;

  // round-robin grant, the client after the last one granted goes first
  reg [CLIENT_W-1:0] ks_last_grant;
  reg [CLIENTS-1:0] ks_grant;
  reg [CLIENT_W-1:0] ks_candidate;
  integer offset;

  always @(*) begin
    ks_grant = {CLIENTS{1'b0}};
    for (offset = CLIENTS; offset >= 1; offset = offset - 1) begin
      ks_candidate = ks_last_grant + offset[CLIENT_W-1:0];
      if (ks_req_valid[ks_candidate]) begin
        ks_grant = {CLIENTS{1'b0}};
        ks_grant[ks_candidate] = 1'b1;
      end
    end
  end

  assign ks_req_ready = ks_grant;

  reg [CLIENT_W-1:0] ks_grant_index;
  integer index_i;

  always @(*) begin
    ks_grant_index = {CLIENT_W{1'b0}};
    for (index_i = 0; index_i < CLIENTS; index_i = index_i + 1) begin
      if (ks_grant[index_i]) ks_grant_index = index_i[CLIENT_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ks_last_grant <= {CLIENT_W{1'b1}};
    else if (|ks_grant) ks_last_grant <= ks_grant_index;
  end

  // request stage
  reg ks_en_s1;
  reg ks_write_s1;
  reg [KS_ADDR_W-1:0] ks_addr_s1;
  reg [WORD-1:0] ks_wdata_s1;
  reg [CLIENTS-1:0] ks_read_s1;
  reg [CLIENTS-1:0] ks_read_s2;
  reg [CLIENTS-1:0] ks_read_s3;

  reg [KS_ADDR_W-1:0] ks_addr_sel;
  reg [WORD-1:0] ks_wdata_sel;
  reg ks_write_sel;
  integer client;

  always @(*) begin
    ks_addr_sel  = {KS_ADDR_W{1'b0}};
    ks_wdata_sel = {WORD{1'b0}};
    ks_write_sel = 1'b0;
    for (client = 0; client < CLIENTS; client = client + 1) begin
      if (ks_grant[client]) begin
        ks_addr_sel  = ks_req_addr[client*KS_ADDR_W+:KS_ADDR_W];
        ks_wdata_sel = ks_req_wdata[client*WORD+:WORD];
        ks_write_sel = ks_req_write[client];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ks_en_s1 <= 1'b0;
      ks_write_s1 <= 1'b0;
      ks_read_s1 <= {CLIENTS{1'b0}};
      ks_read_s2 <= {CLIENTS{1'b0}};
      ks_read_s3 <= {CLIENTS{1'b0}};
    end else begin
      ks_en_s1 <= |ks_grant;
      ks_write_s1 <= ks_write_sel;
      ks_read_s1 <= ks_grant & ~ks_req_write;
      ks_read_s2 <= ks_read_s1;
      ks_read_s3 <= ks_read_s2;
    end
  end

  always @(posedge clk) begin
    ks_addr_s1  <= ks_addr_sel;
    ks_wdata_s1 <= ks_wdata_sel;
  end

  // storage
  wire [WORD-1:0] ks_rdata_s3;

  sjp_ram_sp #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .DEPTH(KS_DEPTH),
      .WIDTH(WORD),
      .ADDRESS_BITS(KS_ADDR_W)
  ) u_ram (
      .clk(clk),
      .en(ks_en_s1),
      .we(ks_write_s1),
      .addr(ks_addr_s1),
      .wdata(ks_wdata_s1),
      .rdata(ks_rdata_s3)
  );

  assign ks_rsp_valid = ks_read_s3;
  assign ks_rsp_data  = {CLIENTS{ks_rdata_s3}};

endmodule
