// Host port: the AXI4-Lite register window, command push and completion queue.
// A register write is taken once both its address and data have arrived, and
// the slave takes no further write until the response has been accepted, so
// pushes and aborts reach the context manager in register write order. A push
// is refused with SLVERR while 16 commands are outstanding, counted from the
// push until the completion enters the completion FIFO.
module sjp_host (
    clk,
    rst_n,
    irq,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    cmd_valid,
    cmd_ready,
    cmd_tag,
    cmd_ctx,
    cmd_op,
    cmd_src,
    cmd_dst,
    cpl_valid,
    cpl_ready,
    cpl_tag,
    cpl_ctx,
    cpl_op,
    cpl_status,
    abort_valid,
    abort_ctx,
    bank_state,
    ready
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  `include "sjp_params.vh"
  `include "sjp_defs.vh"

  input clk;
  input rst_n;

  output reg irq;

  // register window
  input [11:0] s_axil_awaddr;
  input [2:0] s_axil_awprot;
  input s_axil_awvalid;
  output s_axil_awready;
  input [31:0] s_axil_wdata;
  input [3:0] s_axil_wstrb;
  input s_axil_wvalid;
  output s_axil_wready;
  output reg [1:0] s_axil_bresp;
  output reg s_axil_bvalid;
  input s_axil_bready;
  input [11:0] s_axil_araddr;
  input [2:0] s_axil_arprot;
  input s_axil_arvalid;
  output s_axil_arready;
  output reg [31:0] s_axil_rdata;
  output [1:0] s_axil_rresp;
  output reg s_axil_rvalid;
  input s_axil_rready;

  // commands to the context manager
  output reg cmd_valid;
  input cmd_ready;
  output [TAG_W-1:0] cmd_tag;
  output [CTX_W-1:0] cmd_ctx;
  output [3:0] cmd_op;
  output [ADDR_W-1:0] cmd_src;
  output [ADDR_W-1:0] cmd_dst;

  // completions from the context manager
  input cpl_valid;
  output cpl_ready;
  input [TAG_W-1:0] cpl_tag;
  input [CTX_W-1:0] cpl_ctx;
  input [3:0] cpl_op;
  input [2:0] cpl_status;

  // abort of one context (pulse)
  output reg abort_valid;
  output reg [CTX_W-1:0] abort_ctx;

  // per context c at [c*8 +: 8]: [2:0] slot 0, [6:4] slot 1, [7] shadow pointer
  input [8*CONTEXTS-1:0] bank_state;

  // initialization finished
  input ready;

  localparam QUEUE_DEPTH = 16;
  localparam COUNT_W = 5;
  localparam CPL_W = TAG_W + 4 + 4 + 3;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam IRQ_BITS = 3;
  localparam IRQ_CPL = 0;
  localparam IRQ_OVERFLOW = 1;
  localparam IRQ_READY = 2;

  // Slave enable, low through reset and its first cycle
  reg host_enable;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_enable <= 1'b0;
    end else begin
      host_enable <= 1'b1;
    end
  end

  // Registers
  reg [3:0] host_cmd_op;
  reg [3:0] host_cmd_ctx;
  reg [TAG_W-1:0] host_cmd_tag;
  reg [ADDR_W-1:0] host_cmd_src;
  reg [ADDR_W-1:0] host_cmd_dst;
  reg host_overflow;
  reg host_ready_event;
  reg host_ready_seen;
  reg [IRQ_BITS-1:0] host_irq_enable;
  reg [COUNT_W-1:0] host_outstanding;

  assign cmd_op  = host_cmd_op;
  assign cmd_ctx = host_cmd_ctx[CTX_W-1:0];
  assign cmd_tag = host_cmd_tag;
  assign cmd_src = host_cmd_src;
  assign cmd_dst = host_cmd_dst;

  // Completion FIFO
  wire host_cpl_valid;
  wire host_cpl_pop;
  wire [CPL_W-1:0] host_cpl_head;
  wire [COUNT_W-1:0] host_cpl_count;
  wire [3:0] cpl_ctx_wide = {{(4 - CTX_W) {1'b0}}, cpl_ctx};
  wire cpl_ready_raw;

  sjp_fifo #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .WIDTH(CPL_W),
      .DEPTH(QUEUE_DEPTH),
      .COUNT_W(COUNT_W)
  ) u_cpl_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(cpl_valid && host_enable),
      .push_ready(cpl_ready_raw),
      .push_data({cpl_status, cpl_op, cpl_ctx_wide, cpl_tag}),
      .pop_valid(host_cpl_valid),
      .pop_ready(host_cpl_pop),
      .pop_data(host_cpl_head),
      .count(host_cpl_count)
  );

  assign cpl_ready = cpl_ready_raw && host_enable;

  // Write channel
  reg host_aw_held;
  reg host_w_held;
  reg [11:0] host_aw_addr;
  reg [31:0] host_w_data;
  reg host_write_busy;

  assign s_axil_awready = host_enable && !host_aw_held;
  assign s_axil_wready  = host_enable && !host_w_held;

  wire host_write_go = host_aw_held && host_w_held && !host_write_busy;
  wire [11:0] host_write_addr = {host_aw_addr[11:2], 2'b00};
  wire host_push_full = (host_outstanding == QUEUE_DEPTH[COUNT_W-1:0]);

  assign host_cpl_pop = host_write_go && (host_write_addr == REG_CPL_POP) && host_cpl_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_aw_held     <= 1'b0;
      host_w_held      <= 1'b0;
      host_aw_addr     <= 12'd0;
      host_w_data      <= 32'd0;
      host_write_busy  <= 1'b0;
      s_axil_bvalid    <= 1'b0;
      s_axil_bresp     <= RESP_OKAY;
      cmd_valid        <= 1'b0;
      abort_valid      <= 1'b0;
      abort_ctx        <= {CTX_W{1'b0}};
      host_cmd_op      <= 4'd0;
      host_cmd_ctx     <= 4'd0;
      host_cmd_tag     <= {TAG_W{1'b0}};
      host_cmd_src     <= {ADDR_W{1'b0}};
      host_cmd_dst     <= {ADDR_W{1'b0}};
      host_overflow    <= 1'b0;
      host_ready_event <= 1'b0;
      host_ready_seen  <= 1'b0;
      host_irq_enable  <= {IRQ_BITS{1'b0}};
    end else begin
      abort_valid <= 1'b0;

      // address and data
      if (s_axil_awvalid && s_axil_awready) begin
        host_aw_held <= 1'b1;
        host_aw_addr <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        host_w_held <= 1'b1;
        host_w_data <= s_axil_wdata;
      end

      // register write
      if (host_write_go) begin
        host_write_busy <= 1'b1;
        case (host_write_addr)
          REG_ERROR: begin
            if (host_w_data[0]) begin
              host_overflow <= 1'b0;
            end
          end
          REG_CMD_OP: begin
            host_cmd_op  <= host_w_data[3:0];
            host_cmd_ctx <= host_w_data[11:8];
            host_cmd_tag <= host_w_data[23:16];
          end
          REG_CMD_SRC: host_cmd_src <= host_w_data;
          REG_CMD_DST: host_cmd_dst <= host_w_data;
          REG_IRQ_STATUS: begin
            if (host_w_data[IRQ_OVERFLOW]) begin
              host_overflow <= 1'b0;
            end
            if (host_w_data[IRQ_READY]) begin
              host_ready_event <= 1'b0;
            end
          end
          REG_IRQ_ENABLE: host_irq_enable <= host_w_data[IRQ_BITS-1:0];
          REG_ABORT: begin
            abort_valid <= 1'b1;
            abort_ctx   <= host_w_data[CTX_W-1:0];
          end
          default: begin
          end
        endcase
        if (host_write_addr == REG_CMD_PUSH) begin
          if (host_push_full) begin
            host_overflow <= 1'b1;
            s_axil_bvalid <= 1'b1;
            s_axil_bresp  <= RESP_SLVERR;
          end else begin
            cmd_valid <= 1'b1;
          end
        end else begin
          s_axil_bvalid <= 1'b1;
          s_axil_bresp  <= RESP_OKAY;
        end
      end

      // push handshake
      if (cmd_valid && cmd_ready) begin
        cmd_valid     <= 1'b0;
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= RESP_OKAY;
      end

      // response
      if (s_axil_bvalid && s_axil_bready) begin
        s_axil_bvalid   <= 1'b0;
        host_aw_held    <= 1'b0;
        host_w_held     <= 1'b0;
        host_write_busy <= 1'b0;
      end

      // READY rising edge
      host_ready_seen <= ready;
      if (ready && !host_ready_seen) begin
        host_ready_event <= 1'b1;
      end
    end
  end

  // Outstanding commands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_outstanding <= {COUNT_W{1'b0}};
    end else begin
      if ((cmd_valid && cmd_ready) && !(cpl_valid && cpl_ready)) begin
        host_outstanding <= host_outstanding + 1'b1;
      end else if (!(cmd_valid && cmd_ready) && (cpl_valid && cpl_ready)) begin
        host_outstanding <= host_outstanding - 1'b1;
      end
    end
  end

  // Interrupt
  wire [IRQ_BITS-1:0] host_irq_status;
  assign host_irq_status[IRQ_CPL] = host_cpl_valid;
  assign host_irq_status[IRQ_OVERFLOW] = host_overflow;
  assign host_irq_status[IRQ_READY] = host_ready_event;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(host_irq_status & host_irq_enable);
    end
  end

  // Read channel
  wire [11:0] host_read_addr = {s_axil_araddr[11:2], 2'b00};
  wire [CTX_W-1:0] host_read_bank = host_read_addr[CTX_W+1:2];
  wire [7:0] host_bank_entry = bank_state[host_read_bank*8+:8];
  reg [31:0] host_read_data;

  assign s_axil_arready = host_enable && !s_axil_rvalid;
  assign s_axil_rresp   = RESP_OKAY;

  always @(*) begin
    host_read_data = 32'd0;
    case (host_read_addr)
      REG_ID: host_read_data = SJP_ID_VALUE;
      REG_VERSION: host_read_data = SJP_VERSION_VALUE;
      REG_CONFIG: host_read_data = {8'd0, OPERAND_WORDS[7:0], CONTEXTS[7:0], LANES[7:0]};
      REG_STATUS: host_read_data = {11'd0, host_cpl_count, 3'd0, host_outstanding, 7'd0, ready};
      REG_ERROR: host_read_data = {31'd0, host_overflow};
      REG_CMD_OP: host_read_data = {8'd0, host_cmd_tag, 4'd0, host_cmd_ctx, 4'd0, host_cmd_op};
      REG_CMD_SRC: host_read_data = host_cmd_src;
      REG_CMD_DST: host_read_data = host_cmd_dst;
      REG_CPL_DATA: begin
        if (host_cpl_valid) begin
          host_read_data = {1'b1, 12'd0, host_cpl_head[CPL_W-1:TAG_W], host_cpl_head[TAG_W-1:0]};
        end
      end
      REG_IRQ_STATUS: host_read_data = {{(32 - IRQ_BITS) {1'b0}}, host_irq_status};
      REG_IRQ_ENABLE: host_read_data = {{(32 - IRQ_BITS) {1'b0}}, host_irq_enable};
      default: begin
        if (host_read_addr[11:8] == REG_BANK_STATE[11:8] &&
            {26'd0, host_read_addr[7:2]} < CONTEXTS) begin
          host_read_data = {
            23'd0, host_bank_entry[7], 1'b0, host_bank_entry[6:4], 1'b0, host_bank_entry[2:0]
          };
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= 32'd0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rdata  <= host_read_data;
      end else if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  // Protection bits and byte strobes carry no meaning here
  wire host_unused = &{1'b0, s_axil_awprot, s_axil_arprot, s_axil_wstrb, s_axil_araddr[1:0],
                       host_aw_addr[1:0], host_bank_entry[3]};

endmodule
