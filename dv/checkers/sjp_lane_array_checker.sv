// Lane array assertions, bound into every sjp_lane_array
module sjp_lane_array_checker #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096,
    parameter WRITE_LATENCY = 11,
    parameter TREE_LATENCY = 19,
    parameter FENCE_LATENCY = 9,
    parameter FENCE_LONG_LATENCY = 20,
    parameter RC_READ_LATENCY = 4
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
    fc_wr_valid,
    fc_wr_addr,
    fc_wr_data,
    fc_wr_ready,
    rc_rd_valid,
    rc_rd_addr,
    rc_rd_ready,
    rc_rd_data_valid,
    lane_pipe_write
);

  `include "sjp_params.vh"
  `include "sjp_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic op_valid;
  input logic [LOP_W-1:0] op;
  input logic fence_valid;
  input logic [1:0] fence_slot;
  input logic fence_long_valid;
  input logic [1:0] fence_long_slot;
  input logic tree_valid;
  input logic [1:0] tree_slot;
  input logic [LANES-1:0] fc_wr_valid;
  input logic [LANES*WADDR_W-1:0] fc_wr_addr;
  input logic [LANES*32-1:0] fc_wr_data;
  input logic [LANES-1:0] fc_wr_ready;
  input logic rc_rd_valid;
  input logic [WADDR_W-1:0] rc_rd_addr;
  input logic rc_rd_ready;
  input logic rc_rd_data_valid;
  input logic [LANES-1:0] lane_pipe_write;


  logic op_mac;
  logic op_cwrite;
  logic [1:0] op_sel_b;
  assign op_mac = op_valid && (op[LOP_KIND+:2] == LOP_KIND_MAC);
  assign op_cwrite = op_valid && (op[LOP_KIND+:2] == LOP_KIND_CWRITE);
  assign op_sel_b = op[LOP_SEL_B+:2];

  // operation stream
  a_op_kind :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> op[LOP_KIND+:2] != 2'd3);

  a_op_slot :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> int'(op[LOP_SLOT+:2]) < SLOTS);

  a_op_acc :
  assert property (@(posedge clk) disable iff (!rst_n) op_mac |-> int'(op[LOP_ACC+:ACC_W]) < ACCS);

  a_op_row :
  assert property (@(posedge clk) disable iff (!rst_n) op_mac |-> int'(op[LOP_ROW+:ROW_W]) < ROWS);

  a_op_sel_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_mac |-> op[LOP_SEL_A+:2] != 2'd3);

  a_op_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_mac || op_cwrite) && !op[LOP_ALL_LANES] |-> int'(op[LOP_LANE+:LANE_W]) < LANES);

  a_op_bus_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_mac && op[LOP_BUS_FROM_LANE] |-> int'(op[LOP_BUS_LANE+:LANE_W]) < LANES);

  // The tree reduces with MOD_C, so its lanes must use the same modulus.
  a_op_tree_modulus :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_mac && op[LOP_LAST] && op[LOP_DST_TREE] |-> op[LOP_MOD_BCAST]);

  // Fences, each kind at its own latency. Every pulse comes from the one
  // operation issued that latency earlier, so at most one fence of each kind
  // returns per cycle.
  logic op_fence_short;
  logic op_fence_long;
  assign op_fence_short = op_valid && op[LOP_FENCE] && !op[LOP_FENCE_LONG];
  assign op_fence_long  = op_valid && op[LOP_FENCE] && op[LOP_FENCE_LONG];

  a_fence_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_fence_short |-> ##FENCE_LATENCY fence_valid && fence_slot == $past(
      op[LOP_SLOT+:2], FENCE_LATENCY
  ));

  a_fence_source :
  assert property (@(posedge clk) disable iff (!rst_n) fence_valid |-> $past(
      op_fence_short, FENCE_LATENCY
  ));

  a_fence_long_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_fence_long |-> ##FENCE_LONG_LATENCY fence_long_valid && fence_long_slot == $past(
      op[LOP_SLOT+:2], FENCE_LONG_LATENCY
  ));

  a_fence_long_source :
  assert property (@(posedge clk) disable iff (!rst_n) fence_long_valid |-> $past(
      op_fence_long, FENCE_LONG_LATENCY
  ));

  // A dependent operation issued from a short fence, one cycle to clear the
  // count and one to register, reads in the write cycle of the fenced result.
  // The long fence comes after every tree result issued before it.
  initial begin
    a_fence_short_timing : assert (FENCE_LATENCY + 2 == WRITE_LATENCY);
    a_fence_long_timing : assert (FENCE_LONG_LATENCY > TREE_LATENCY);
  end

  a_tree_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_mac && op[LOP_LAST] && op[LOP_DST_TREE] |-> ##TREE_LATENCY tree_valid &&
      tree_slot == $past(
      op[LOP_SLOT+:2], TREE_LATENCY
  ));

  a_tree_source :
  assert property (@(posedge clk) disable iff (!rst_n) tree_valid |-> $past(
      op_mac && op[LOP_LAST] && op[LOP_DST_TREE], TREE_LATENCY
  ));

  // converter write handshake and the working RAM write port
  genvar lane;
  for (lane = 0; lane < LANES; lane++) begin : g_lane
    a_fc_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        fc_wr_valid[lane] && !fc_wr_ready[lane] |=> fc_wr_valid[lane] &&
        $stable(
        fc_wr_data[lane*32+:32]
    ) && $stable(
        fc_wr_addr[lane*WADDR_W+:WADDR_W]
    ));

    a_wram_collision :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(lane_pipe_write[lane] && fc_wr_valid[lane] && fc_wr_ready[lane]));

    a_pipe_write_source :
    assert property (@(posedge clk) disable iff (!rst_n) lane_pipe_write[lane] |-> $past(
        op_mac && op[LOP_LAST] && op[LOP_DST_WRAM] &&
            (op[LOP_ALL_LANES] || int'(op[LOP_LANE+:LANE_W]) == lane),
        WRITE_LATENCY
    ));

    a_fc_ready_pipe :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_pipe_write[lane] |-> !fc_wr_ready[lane]);
  end

  // converter read handshake and port 1
  a_rc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rc_rd_valid && !rc_rd_ready |=> rc_rd_valid && $stable(
      rc_rd_addr
  ));

  a_rc_port1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_mac && (op_sel_b == SEL_B_WRAM || op_sel_b == SEL_B_COND) |-> !rc_rd_ready);

  a_rc_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rc_rd_valid && rc_rd_ready |-> ##RC_READ_LATENCY rc_rd_data_valid);

  a_rc_source :
  assert property (@(posedge clk) disable iff (!rst_n) rc_rd_data_valid |-> $past(
      rc_rd_valid && rc_rd_ready, RC_READ_LATENCY
  ));

  // no transfer accepted in reset, checked from the second edge of a reset
  logic reset_held = 1'b0;

  always @(posedge clk) begin
    reset_held <= !rst_n;
    if (!rst_n && reset_held) begin
      a_reset_ready : assert (!rc_rd_ready && fc_wr_ready == '0);
    end
  end

endmodule

bind sjp_lane_array sjp_lane_array_checker #(
    .LANES(LANES),
    .CONTEXTS(CONTEXTS),
    .MAX_BITS(MAX_BITS),
    .WRITE_LATENCY(WRITE_LATENCY),
    .TREE_LATENCY(TREE_LATENCY),
    .FENCE_LATENCY(FENCE_LATENCY),
    .FENCE_LONG_LATENCY(FENCE_LONG_LATENCY),
    .RC_READ_LATENCY(RC_READ_LATENCY)
) u_sjp_lane_array_checker (
    .clk(clk),
    .rst_n(rst_n),
    .op_valid(op_valid),
    .op(op),
    .fence_valid(fence_valid),
    .fence_slot(fence_slot),
    .fence_long_valid(fence_long_valid),
    .fence_long_slot(fence_long_slot),
    .tree_valid(tree_valid),
    .tree_slot(tree_slot),
    .fc_wr_valid(fc_wr_valid),
    .fc_wr_data(fc_wr_data),
    .fc_wr_ready(fc_wr_ready),
    .rc_rd_valid(rc_rd_valid),
    .rc_rd_ready(rc_rd_ready),
    .rc_rd_data_valid(rc_rd_data_valid),
    .fc_wr_addr(fc_wr_addr),
    .rc_rd_addr(rc_rd_addr),
    .lane_pipe_write(lane_pipe_write)
);

// Fold reducer bound, bound into every sjp_lane_reduce
module sjp_lane_reduce_checker #(
    parameter FINAL_FOLD = 0
) (
    clk,
    fold3_carry
);

  input logic clk;
  input logic fold3_carry;

  // The reducer has no reset, so its folds hold arbitrary values until three
  // edges have passed the first input through them.
  logic [1:0] settle_count = 2'd0;

  always @(posedge clk) if (settle_count != 2'd3) settle_count <= settle_count + 2'd1;

  // without a fourth fold, the third must end below 2^32
  a_fold3_below_word :
  assert property (@(posedge clk) settle_count == 2'd3 && FINAL_FOLD == 0 |-> !fold3_carry);

endmodule

bind sjp_lane_reduce sjp_lane_reduce_checker #(
    .FINAL_FOLD(FINAL_FOLD)
) u_sjp_lane_reduce_checker (
    .clk(clk),
    .fold3_carry(reduce_fold3[WORD])
);
