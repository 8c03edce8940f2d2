// Working memory wipe of key setup. A request names a range of working RAM
// words, a range of redundant-store entries, a range of key store words and a
// set of job slots whose temporaries are cleared too. We write zeros over the
// three ranges on three ports at once, then clear the temporaries of each
// named slot once the lane arbiter has reserved it for us, and end with a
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
    wp_slots,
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
    wp_ks_ready,
    slot_hold,
    slot_grant,
    slot_scrub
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
  input [SLOTS-1:0] wp_slots;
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

  output reg [SLOTS-1:0] slot_hold;
  input [SLOTS-1:0] slot_grant;
  output [SLOTS-1:0] slot_scrub;

  localparam SLOT_W = 2;
  localparam SLOT_WORDS = SLOT_VECS * VEC_WORDS;
  localparam [31:0] SLOT_BASE_FULL = VEC_SLOT_BASE * VEC_WORDS;
  localparam [31:0] SLOT_WORDS_FULL = SLOT_WORDS;
  localparam [WADDR_W-1:0] SLOT_BASE = SLOT_BASE_FULL[WADDR_W-1:0];
  localparam [WADDR_W-1:0] SLOT_STRIDE = SLOT_WORDS_FULL[WADDR_W-1:0];

  // The zero words land in the accumulator that no raw engine of key setup
  // uses, so an open two-term sum of a load survives an op of ours between
  // its terms.
  localparam [31:0] WIPE_ACC_FULL = ACCS - 1;
  localparam [ACC_W-1:0] WIPE_ACC = WIPE_ACC_FULL[ACC_W-1:0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RANGE = 3'd1;
  localparam [2:0] ST_SLOT_NEXT = 3'd2;
  localparam [2:0] ST_SLOT_HOLD = 3'd3;
  localparam [2:0] ST_SLOT = 3'd4;
  localparam [2:0] ST_FENCE_OP = 3'd5;
  localparam [2:0] ST_FENCE_WAIT = 3'd6;

  reg [2:0] state;
  reg [WADDR_W-1:0] wram_address;
  reg [WADDR_W-1:0] wram_last;
  reg [SLOTS-1:0] slots_left;
  reg [SLOT_W-1:0] slot;
  reg fence_seen;
  reg rs_busy;
  reg [RS_W-1:0] rs_address;
  reg [RS_W-1:0] rs_last;
  reg ks_busy;
  reg [KS_ADDR_W-1:0] ks_address;
  reg [KS_ADDR_W-1:0] ks_last;

  wire op_accept = wp_op_valid && wp_op_ready;
  wire wram_end = (wram_address == wram_last);
  wire [SLOT_W-1:0] slot_first = (slots_left[0]) ? 2'd0 : (slots_left[1]) ? 2'd1 :
      (slots_left[2]) ? 2'd2 : 2'd3;
  wire [WADDR_W-1:0] slot_base = SLOT_BASE + {{(WADDR_W - SLOT_W) {1'b0}}, slot} * SLOT_STRIDE;

  assign wp_busy = (state != ST_IDLE) || rs_busy || ks_busy;
  assign slot_scrub = (state == ST_SLOT) ? slot_hold : {SLOTS{1'b0}};
  assign wp_op_valid = (state == ST_RANGE) || (state == ST_SLOT) || (state == ST_FENCE_OP);
  assign wp_rs_valid = rs_busy;
  assign wp_rs_addr = rs_address;
  assign wp_ks_valid = ks_busy;
  assign wp_ks_addr = ks_address;

  // Zero write, or the closing fence. Any other state shows a no-op, so that
  // an offer dropped by a fault can only ever pass a no-op.
  always @(*) begin
    wp_op = {LOP_W{1'b0}};
    wp_op[LOP_SLOT+:2] = SERVICE_SLOT[1:0];
    wp_op[LOP_ALL_LANES] = 1'b1;
    wp_op[LOP_KIND+:2] = LOP_KIND_NOP;
    if (state == ST_FENCE_OP) begin
      wp_op[LOP_FENCE] = 1'b1;
    end else if (state == ST_RANGE || state == ST_SLOT) begin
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

  // working RAM and slot temporaries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      wram_address <= {WADDR_W{1'b0}};
      wram_last <= {WADDR_W{1'b0}};
      slots_left <= {SLOTS{1'b0}};
      slot <= {SLOT_W{1'b0}};
      slot_hold <= {SLOTS{1'b0}};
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
            slots_left <= wp_slots;
          end
        end

        ST_RANGE: begin
          if (op_accept) begin
            wram_address <= wram_address + 1'b1;
            if (wram_end) state <= ST_SLOT_NEXT;
          end
        end

        // A reserved slot is free in the lane arbiter, so no program still
        // reads its temporaries and none is offered to it.
        ST_SLOT_NEXT: begin
          if (slots_left == {SLOTS{1'b0}}) begin
            state <= ST_FENCE_OP;
          end else begin
            state <= ST_SLOT_HOLD;
            slot <= slot_first;
            slot_hold[slot_first] <= 1'b1;
            slots_left[slot_first] <= 1'b0;
          end
        end
        ST_SLOT_HOLD: begin
          if (slot_grant[slot]) begin
            state <= ST_SLOT;
            wram_address <= slot_base;
            wram_last <= slot_base + SLOT_STRIDE - 1'b1;
          end
        end

        // A later program of the slot issues after our last op and writes a
        // temporary before it reads it, so the hold ends without a fence.
        ST_SLOT: begin
          if (op_accept) begin
            wram_address <= wram_address + 1'b1;
            if (wram_end) begin
              state <= ST_SLOT_NEXT;
              slot_hold <= {SLOTS{1'b0}};
            end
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

        // The eighth encoding can only come from a fault. We drop the slot
        // hold and run the whole request again, so done still means every
        // word of it is zero. A fence still in flight returns before the
        // closing one and is not taken for it.
        default: begin
          state <= ST_RANGE;
          wram_address <= wp_wram_first;
          wram_last <= wp_wram_last;
          slots_left <= wp_slots;
          slot_hold <= {SLOTS{1'b0}};
        end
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
