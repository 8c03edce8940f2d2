// Working memory wipe of key setup. A request names a range of working RAM
// words, a range of redundant-store entries and a range of key store words.
// We write zeros over the three ranges on three ports at once and end with a
// fenced no-op, so done means every zero has landed.
module sjp_keysetup_wipe (
    clk,
    rst_n,
    wp_start,
    wp_wram_first,
    wp_wram_last,
    wp_rs_enable,
    wp_rs_first,
    wp_rs_last,
    wp_ks_enable,
    wp_ks_first,
    wp_ks_last,
    wp_busy,
    wp_done,
    wp_op_valid,
    wp_op,
    wp_op_ready,
    wp_fence,
    wp_rs_valid,
    wp_rs_addr,
    wp_rs_ready,
    wp_ks_valid,
    wp_ks_addr,
    wp_ks_ready
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  input wp_start;
  input [WADDR_W-1:0] wp_wram_first;
  input [WADDR_W-1:0] wp_wram_last;
  input wp_rs_enable;
  input [RS_W-1:0] wp_rs_first;
  input [RS_W-1:0] wp_rs_last;
  input wp_ks_enable;
  input [KS_ADDR_W-1:0] wp_ks_first;
  input [KS_ADDR_W-1:0] wp_ks_last;
  output wp_busy;
  output reg wp_done;

  output wp_op_valid;
  output reg [LOP_W-1:0] wp_op;
  input wp_op_ready;
  input wp_fence;

  output wp_rs_valid;
  output [RS_W-1:0] wp_rs_addr;
  input wp_rs_ready;

  output wp_ks_valid;
  output [KS_ADDR_W-1:0] wp_ks_addr;
  input wp_ks_ready;


  // The zero words land in the accumulator that no raw engine of key setup
  // uses, so an open two-term sum of a load survives an op of ours between
  // its terms.
  localparam [31:0] WIPE_ACC_FULL = ACCS - 1;
  localparam [ACC_W-1:0] WIPE_ACC = WIPE_ACC_FULL[ACC_W-1:0];

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RANGE = 2'd1;
  localparam [1:0] ST_FENCE_OP = 2'd2;
  localparam [1:0] ST_FENCE_WAIT = 2'd3;

  reg [1:0] state;
  reg [WADDR_W-1:0] wram_address;
  reg [WADDR_W-1:0] wram_last;
  reg fence_seen;
  reg rs_busy;
  reg [RS_W-1:0] rs_address;
  reg [RS_W-1:0] rs_last;
  reg ks_busy;
  reg [KS_ADDR_W-1:0] ks_address;
  reg [KS_ADDR_W-1:0] ks_last;

  wire op_accept = wp_op_valid && wp_op_ready;
  wire wram_end = (wram_address == wram_last);

  assign wp_busy = (state != ST_IDLE) || rs_busy || ks_busy;
  assign wp_op_valid = (state == ST_RANGE) || (state == ST_FENCE_OP);
  assign wp_rs_valid = rs_busy;
  assign wp_rs_addr = rs_address;
  assign wp_ks_valid = ks_busy;
  assign wp_ks_addr = ks_address;

  // zero write, or the closing fence
  always @(*) begin
    wp_op = {LOP_W{1'b0}};
    wp_op[LOP_SLOT+:2] = SERVICE_SLOT[1:0];
    wp_op[LOP_ALL_LANES] = 1'b1;
    if (state == ST_FENCE_OP) begin
      wp_op[LOP_KIND+:2] = LOP_KIND_NOP;
      wp_op[LOP_FENCE]   = 1'b1;
    end else begin
      wp_op[LOP_KIND+:2] = LOP_KIND_MAC;
      wp_op[LOP_CLEAR] = 1'b1;
      wp_op[LOP_LAST] = 1'b1;
      wp_op[LOP_ACC+:ACC_W] = WIPE_ACC;
      wp_op[LOP_SEL_A+:2] = SEL_A_BUS;
      wp_op[LOP_SEL_B+:2] = SEL_B_ONE;
      wp_op[LOP_DST_WRAM] = 1'b1;
      wp_op[LOP_WD+:WADDR_W] = wram_address;
    end
  end

  // working RAM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      wram_address <= {WADDR_W{1'b0}};
      wram_last <= {WADDR_W{1'b0}};
      fence_seen <= 1'b0;
      wp_done <= 1'b0;
    end else begin
      wp_done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (wp_start) begin
            state <= ST_RANGE;
            wram_address <= wp_wram_first;
            wram_last <= wp_wram_last;
          end
        end

        ST_RANGE: begin
          if (op_accept) begin
            wram_address <= wram_address + 1'b1;
            if (wram_end) state <= ST_FENCE_OP;
          end
        end

        ST_FENCE_OP: begin
          if (op_accept) begin
            state <= ST_FENCE_WAIT;
            fence_seen <= 1'b0;
          end
        end
        ST_FENCE_WAIT: begin
          if (wp_fence) fence_seen <= 1'b1;
          if ((wp_fence || fence_seen) && !rs_busy && !ks_busy) begin
            state   <= ST_IDLE;
            wp_done <= 1'b1;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // redundant store and key store, beside the lane ops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_busy <= 1'b0;
      rs_address <= {RS_W{1'b0}};
      rs_last <= {RS_W{1'b0}};
      ks_busy <= 1'b0;
      ks_address <= {KS_ADDR_W{1'b0}};
      ks_last <= {KS_ADDR_W{1'b0}};
    end else begin
      if (wp_start && state == ST_IDLE) begin
        rs_busy <= wp_rs_enable;
        rs_address <= wp_rs_first;
        rs_last <= wp_rs_last;
        ks_busy <= wp_ks_enable;
        ks_address <= wp_ks_first;
        ks_last <= wp_ks_last;
      end else begin
        if (rs_busy && wp_rs_ready) begin
          rs_address <= rs_address + 1'b1;
          if (rs_address == rs_last) rs_busy <= 1'b0;
        end
        if (ks_busy && wp_ks_ready) begin
          ks_address <= ks_address + 1'b1;
          if (ks_address == ks_last) ks_busy <= 1'b0;
        end
      end
    end
  end

endmodule
