// Lane array: LANES residue lanes driven by one operation per cycle, with the
// operation fan-out registers, the broadcast bus, the adder tree, the check
// units of the four slots and the fences. Every lane runs the same fixed
// pipeline, so each effect of an operation appears a fixed number of cycles
// after its issue cycle. Those numbers are the latency localparams below.
module sjp_lane_array #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    clk,
    rst_n,
    op_valid,
    op,
    fence_valid,
    fence_slot,
    fence_long_valid,
    fence_long_slot,
    tree_valid,
    tree_slot,
    tree_tag,
    tree_value,
    check_fail,
    fc_wr_valid,
    fc_wr_addr,
    fc_wr_data,
    fc_wr_ready,
    rc_rd_valid,
    rc_rd_addr,
    rc_rd_ready,
    rc_rd_data_valid,
    rc_rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD = 32;
  localparam C_BITS = LOP_BUS - LOP_MOD_C;
  localparam BUS_BITS = LOP_ACC - LOP_BUS;

  // Latencies in cycles after the issue cycle. A result is written into the
  // working RAM in cycle WRITE_LATENCY, and an operation issued in that cycle
  // or later reads it. The sequencer needs one cycle to clear its fence count
  // and one to register the next operation, so a short fence pulses two cycles
  // ahead of the write. A long fence pulses one cycle after the last tree result.
  localparam WRITE_LATENCY = 11;
  localparam CHECK_LATENCY = 14;
  localparam TREE_LATENCY = WRITE_LATENCY + $clog2(LANES) + 3;
  localparam FENCE_LATENCY = WRITE_LATENCY - 2;
  localparam FENCE_LONG_LATENCY = TREE_LATENCY + 1;
  localparam RC_READ_LATENCY = 4;

  input clk;
  input rst_n;
  input op_valid;
  input [LOP_W-1:0] op;
  output fence_valid;
  output [1:0] fence_slot;
  output fence_long_valid;
  output [1:0] fence_long_slot;
  output tree_valid;
  output [1:0] tree_slot;
  output tree_tag;
  output [WORD-1:0] tree_value;
  output [SLOTS-1:0] check_fail;
  input [LANES-1:0] fc_wr_valid;
  input [LANES*WADDR_W-1:0] fc_wr_addr;
  input [LANES*WORD-1:0] fc_wr_data;
  output [LANES-1:0] fc_wr_ready;
  input rc_rd_valid;
  input [WADDR_W-1:0] rc_rd_addr;
  output rc_rd_ready;
  output rc_rd_data_valid;
  output [LANES*WORD-1:0] rc_rd_data;

  // issue registers, fanned out to every lane
  reg array_running;
  reg array_op_valid_s1;
  reg [LOP_W-1:0] array_op_s1;
  reg array_rc_valid_s1;
  reg [WADDR_W-1:0] array_rc_addr_s1;

  wire [1:0] array_op_sel_b = op[LOP_SEL_B+:2];
  wire array_port1_busy = op_valid && (op[LOP_KIND+:2] == LOP_KIND_MAC) &&
      ((array_op_sel_b == SEL_B_WRAM) || (array_op_sel_b == SEL_B_COND));
  wire array_rc_accept = rc_rd_valid && rc_rd_ready;

  // A converter read takes port 1 in the stage-1 cycle of the operation issued
  // alongside it, so it is accepted only when that operation leaves port 1 free.
  assign rc_rd_ready = array_running && !array_port1_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      array_running <= 1'b0;
      array_op_valid_s1 <= 1'b0;
      array_op_s1 <= {LOP_W{1'b0}};
      array_rc_valid_s1 <= 1'b0;
      array_rc_addr_s1 <= {WADDR_W{1'b0}};
    end else begin
      array_running <= 1'b1;
      array_op_valid_s1 <= op_valid;
      array_op_s1 <= op;
      array_rc_valid_s1 <= array_rc_accept;
      array_rc_addr_s1 <= rc_rd_addr;
    end
  end

  // lanes
  wire [LANES*WORD-1:0] array_port0_s3;
  wire [LANES*WORD-1:0] array_port1_s4;
  wire [LANES*WORD-1:0] array_result_s11;
  wire [LANES*WORD-1:0] array_canonical_s12;
  wire [LANES-1:0] array_check_s12;
  /* verilator lint_off UNUSEDSIGNAL */
  // pipeline write strobes, watched by the bound checker
  wire [LANES-1:0] lane_pipe_write;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [WORD-1:0] array_bus_s4;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      sjp_lane #(
          .LANES(LANES),
          .CONTEXTS(CONTEXTS),
          .MAX_BITS(MAX_BITS),
          .LANE_INDEX(lane)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .op_valid_s1(array_op_valid_s1),
          .op_s1(array_op_s1),
          .rc_valid_s1(array_rc_valid_s1),
          .rc_addr_s1(array_rc_addr_s1),
          .bus_s4(array_bus_s4),
          .fc_wr_valid(fc_wr_valid[lane]),
          .fc_wr_addr(fc_wr_addr[lane*WADDR_W+:WADDR_W]),
          .fc_wr_data(fc_wr_data[lane*WORD+:WORD]),
          .fc_wr_ready(fc_wr_ready[lane]),
          .lane_port0_s3(array_port0_s3[lane*WORD+:WORD]),
          .lane_port1_s4(array_port1_s4[lane*WORD+:WORD]),
          .lane_result_s11(array_result_s11[lane*WORD+:WORD]),
          .lane_canonical_s12(array_canonical_s12[lane*WORD+:WORD]),
          .lane_check_s12(array_check_s12[lane]),
          .lane_pipe_write(lane_pipe_write[lane])
      );
    end
  endgenerate

  // broadcast bus
  localparam BUS_CONTROL_BITS = 1 + LANE_W + BUS_BITS;
  wire [BUS_CONTROL_BITS-1:0] array_bus_control_s1 = {
    array_op_s1[LOP_BUS_FROM_LANE],
    array_op_s1[LOP_BUS_LANE+:LANE_W],
    array_op_s1[LOP_BUS+:BUS_BITS]
  };
  wire [BUS_CONTROL_BITS-1:0] array_bus_control_s3;

  sjp_lane_delay #(
      .WIDTH(BUS_CONTROL_BITS),
      .DEPTH(2),
      .RESET(1)
  ) u_bus_delay (
      .clk(clk),
      .rst_n(rst_n),
      .delay_in(array_bus_control_s1),
      .delay_out(array_bus_control_s3)
  );

  wire array_bus_from_lane_s3 = array_bus_control_s3[BUS_CONTROL_BITS-1];
  wire [LANE_W-1:0] array_bus_lane_s3 = array_bus_control_s3[BUS_BITS+:LANE_W];
  wire [WORD-1:0] array_bus_field_s3 = array_bus_control_s3[BUS_BITS-1:0];
  wire [WORD-1:0] array_bus_lane_data_s3 = array_port0_s3[array_bus_lane_s3*WORD+:WORD];

  always @(posedge clk) begin
    array_bus_s4 <= array_bus_from_lane_s3 ? array_bus_lane_data_s3 : array_bus_field_s3;
  end

  // converter reads
  sjp_lane_delay #(
      .WIDTH(1),
      .DEPTH(RC_READ_LATENCY - 1),
      .RESET(1)
  ) u_rc_delay (
      .clk(clk),
      .rst_n(rst_n),
      .delay_in(array_rc_valid_s1),
      .delay_out(rc_rd_data_valid)
  );

  assign rc_rd_data = array_port1_s4;

  // adder tree
  localparam TREE_CONTROL_BITS = 4 + C_BITS;
  wire array_mac_s1 = array_op_valid_s1 && (array_op_s1[LOP_KIND+:2] == LOP_KIND_MAC);
  wire [TREE_CONTROL_BITS-1:0] array_tree_control_s1 = {
    array_mac_s1 && array_op_s1[LOP_LAST] && array_op_s1[LOP_DST_TREE],
    array_op_s1[LOP_TREE_TAG],
    array_op_s1[LOP_SLOT+:2],
    array_op_s1[LOP_MOD_C+:C_BITS]
  };
  wire [TREE_CONTROL_BITS-1:0] array_tree_control_s11;

  sjp_lane_delay #(
      .WIDTH(TREE_CONTROL_BITS),
      .DEPTH(WRITE_LATENCY - 1),
      .RESET(1)
  ) u_tree_delay (
      .clk(clk),
      .rst_n(rst_n),
      .delay_in(array_tree_control_s1),
      .delay_out(array_tree_control_s11)
  );

  // The tree always reduces modulo 2^32 - MOD_C, so an operation sending to
  // the tree sets MOD_BCAST to give its lanes the same modulus.
  sjp_lane_tree #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .tree_in_valid(array_tree_control_s11[C_BITS+3]),
      .tree_in_slot(array_tree_control_s11[C_BITS+:2]),
      .tree_in_tag(array_tree_control_s11[C_BITS+2]),
      .tree_in_c(array_tree_control_s11[C_BITS-1:0]),
      .tree_in_values(array_result_s11),
      .tree_valid(tree_valid),
      .tree_slot(tree_slot),
      .tree_tag(tree_tag),
      .tree_value(tree_value)
  );

  // check units
  localparam CHECK_STAGE = CHECK_LATENCY - 2;
  localparam CHECK_CONTROL_BITS = 5 + BUS_BITS;
  wire [CHECK_CONTROL_BITS-1:0] array_check_control_s1 = {
    array_op_valid_s1,
    array_op_s1[LOP_CHECK_CLEAR],
    array_op_s1[LOP_CHECK_SAME],
    array_op_s1[LOP_SLOT+:2],
    array_op_s1[LOP_BUS+:BUS_BITS]
  };
  wire [CHECK_CONTROL_BITS-1:0] array_check_control_s12;

  sjp_lane_delay #(
      .WIDTH(CHECK_CONTROL_BITS),
      .DEPTH(CHECK_STAGE - 1),
      .RESET(1)
  ) u_check_delay (
      .clk(clk),
      .rst_n(rst_n),
      .delay_in(array_check_control_s1),
      .delay_out(array_check_control_s12)
  );

  sjp_lane_check #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .check_valid_s12(array_check_control_s12[CHECK_CONTROL_BITS-1]),
      .check_clear_s12(array_check_control_s12[CHECK_CONTROL_BITS-2]),
      .check_same_s12(array_check_control_s12[CHECK_CONTROL_BITS-3]),
      .check_slot_s12(array_check_control_s12[BUS_BITS+:2]),
      .check_bus_s12(array_check_control_s12[BUS_BITS-1:0]),
      .check_deliver_s12(array_check_s12),
      .check_values_s12(array_canonical_s12),
      .check_fail(check_fail)
  );

  // fences, both kinds in one pipe that the long fence continues
  localparam FENCE_BITS = 4;
  wire [FENCE_BITS-1:0] array_fence_s1 = {
    array_op_valid_s1 && array_op_s1[LOP_FENCE],
    array_op_s1[LOP_FENCE_LONG],
    array_op_s1[LOP_SLOT+:2]
  };
  wire [FENCE_BITS-1:0] array_fence_short;
  wire [FENCE_BITS-1:0] array_fence_long;

  sjp_lane_delay #(
      .WIDTH(FENCE_BITS),
      .DEPTH(FENCE_LATENCY - 1),
      .RESET(1)
  ) u_fence_delay (
      .clk(clk),
      .rst_n(rst_n),
      .delay_in(array_fence_s1),
      .delay_out(array_fence_short)
  );

  sjp_lane_delay #(
      .WIDTH(FENCE_BITS),
      .DEPTH(FENCE_LONG_LATENCY - FENCE_LATENCY),
      .RESET(1)
  ) u_fence_long_delay (
      .clk(clk),
      .rst_n(rst_n),
      .delay_in(array_fence_short),
      .delay_out(array_fence_long)
  );

  assign fence_valid = array_fence_short[3] && !array_fence_short[2];
  assign fence_slot = array_fence_short[1:0];
  assign fence_long_valid = array_fence_long[3] && array_fence_long[2];
  assign fence_long_slot = array_fence_long[1:0];

endmodule
