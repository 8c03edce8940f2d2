// Fermat inversion on the service slot. We run a set of independent chains
// r = x^e in lockstep, left to right over the 32 exponent bits, one square
// phase and one conditional-multiply phase per bit. Each phase issues one op
// per chain and fences the last one, so the chains hide the lane latency.
// The client maps (group, row) to the chain's operands combinationally.
module sjp_keysetup_fermat #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    clk,
    rst_n,
    fm_start,
    fm_groups,
    fm_rows,
    fm_abort,
    fm_busy,
    fm_done,
    fm_fault,
    fm_chain,
    fm_group,
    fm_row,
    fm_base,
    fm_mod_bcast,
    fm_mod_c,
    fm_cond_bcast,
    fm_exponent,
    fm_x_addr,
    fm_r_addr,
    fm_op_valid,
    fm_op,
    fm_op_ready,
    fm_fence
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire fm_start;
  input wire [4:0] fm_groups;
  input wire [3:0] fm_rows;
  input wire fm_abort;
  output wire fm_busy;
  output reg fm_done;
  output reg fm_fault;

  output reg [7:0] fm_chain;
  output reg [4:0] fm_group;
  output reg [3:0] fm_row;
  input wire fm_base;
  input wire fm_mod_bcast;
  input wire [11:0] fm_mod_c;
  input wire fm_cond_bcast;
  input wire [31:0] fm_exponent;
  input wire [WADDR_W-1:0] fm_x_addr;
  input wire [WADDR_W-1:0] fm_r_addr;

  output wire fm_op_valid;
  output reg [LOP_W-1:0] fm_op;
  input wire fm_op_ready;
  input wire fm_fence;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ISSUE = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_FAULT = 2'd3;

  localparam [1:0] PH_FIRST = 2'd0;
  localparam [1:0] PH_SQUARE = 2'd1;
  localparam [1:0] PH_MULTIPLY = 2'd2;

  reg  [1:0] state;
  reg  [1:0] phase;
  reg  [4:0] bit_index;
  reg        aborted;
  reg        fence_open;
  reg        offer_open;

  wire       last_row = (fm_row == fm_rows - 4'd1);
  wire       last_group = (fm_group == fm_groups - 5'd1);
  wire       last_chain = last_row && last_group;
  wire       accept = fm_op_valid && fm_op_ready;

  assign fm_busy = (state != ST_IDLE);
  assign fm_op_valid = (state == ST_ISSUE) || (state == ST_FAULT && offer_open);

  // An op offered stays offered until it is taken, and a fenced op is
  // followed by its fence, whatever the state.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_open <= 1'b0;
      offer_open <= 1'b0;
    end else begin
      offer_open <= fm_op_valid && !fm_op_ready;
      if (accept && fm_op[LOP_FENCE]) fence_open <= 1'b1;
      else if (fm_fence) fence_open <= 1'b0;
    end
  end

  // sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      phase <= PH_FIRST;
      bit_index <= 5'd31;
      fm_chain <= 8'd0;
      fm_group <= 5'd0;
      fm_row <= 4'd0;
      fm_done <= 1'b0;
      fm_fault <= 1'b0;
      aborted <= 1'b0;
    end else begin
      fm_done  <= 1'b0;
      fm_fault <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (fm_start) begin
            state <= ST_ISSUE;
            phase <= PH_FIRST;
            bit_index <= 5'd31;
            fm_chain <= 8'd0;
            fm_group <= 5'd0;
            fm_row <= 4'd0;
            aborted <= 1'b0;
          end
        end
        ST_ISSUE: begin
          if (accept) begin
            if (last_chain) begin
              state <= ST_WAIT;
              fm_chain <= 8'd0;
              fm_group <= 5'd0;
              fm_row <= 4'd0;
            end else if (fm_abort) begin
              // Unfenced ops in flight only touch the scratch words of the
              // chains, so we may stop here.
              state   <= ST_IDLE;
              fm_done <= 1'b1;
            end else begin
              fm_chain <= fm_chain + 8'd1;
              if (last_row) begin
                fm_row   <= 4'd0;
                fm_group <= fm_group + 5'd1;
              end else begin
                fm_row <= fm_row + 4'd1;
              end
            end
          end
        end
        ST_WAIT: begin
          if (fm_fence) begin
            if (fm_abort || aborted || (phase == PH_MULTIPLY && bit_index == 5'd0)) begin
              state   <= ST_IDLE;
              fm_done <= 1'b1;
            end else begin
              state <= ST_ISSUE;
              case (phase)
                PH_FIRST: begin
                  phase <= PH_SQUARE;
                  bit_index <= 5'd30;
                end
                PH_SQUARE: phase <= PH_MULTIPLY;
                default: begin
                  phase <= PH_SQUARE;
                  bit_index <= bit_index - 5'd1;
                end
              endcase
            end
          end else if (fm_abort) begin
            aborted <= 1'b1;
          end
        end
        // The fourth encoding can only come from a fault. We end the run with
        // done and a fault, so the client does not wait forever, but only
        // once the op on offer is taken and the fence in flight is back.
        default: begin
          if (!offer_open && (!fence_open || fm_fence)) begin
            state <= ST_IDLE;
            fm_done <= 1'b1;
            fm_fault <= 1'b1;
          end
        end
      endcase
    end
  end

  // op word
  always @* begin
    fm_op = {LOP_W{1'b0}};
    fm_op[LOP_SLOT+:2] = SERVICE_SLOT[1:0];
    fm_op[LOP_KIND+:2] = LOP_KIND_MAC;
    fm_op[LOP_CLEAR] = 1'b1;
    fm_op[LOP_LAST] = 1'b1;
    fm_op[LOP_FENCE] = last_chain;
    fm_op[LOP_ALL_LANES] = 1'b1;
    fm_op[LOP_COND_BCAST] = fm_cond_bcast;
    fm_op[LOP_COND_BIT] = fm_exponent[bit_index];
    fm_op[LOP_MOD_BCAST] = fm_mod_bcast;
    fm_op[LOP_MOD_C+:12] = fm_mod_c;
    fm_op[LOP_BASE] = fm_base;
    fm_op[LOP_ROW+:ROW_W] = fm_row;
    fm_op[LOP_EXP_INDEX+:5] = bit_index;
    fm_op[LOP_DST_WRAM] = 1'b1;
    fm_op[LOP_WD+:WADDR_W] = fm_r_addr;
    case (phase)
      PH_FIRST: begin
        fm_op[LOP_SEL_A+:2] = SEL_A_BUS;
        fm_op[LOP_BUS+:32] = 32'd1;
        fm_op[LOP_SEL_B+:2] = SEL_B_COND;
        fm_op[LOP_WA1+:WADDR_W] = fm_x_addr;
      end
      PH_SQUARE: begin
        fm_op[LOP_SEL_A+:2] = SEL_A_WRAM;
        fm_op[LOP_WA0+:WADDR_W] = fm_r_addr;
        fm_op[LOP_SEL_B+:2] = SEL_B_WRAM;
        fm_op[LOP_WA1+:WADDR_W] = fm_r_addr;
      end
      default: begin
        fm_op[LOP_SEL_A+:2] = SEL_A_WRAM;
        fm_op[LOP_WA0+:WADDR_W] = fm_r_addr;
        fm_op[LOP_SEL_B+:2] = SEL_B_COND;
        fm_op[LOP_WA1+:WADDR_W] = fm_x_addr;
      end
    endcase
  end

endmodule
