// Adder tree over the lane partials, one level per stage, and its reducer.
// The partials are pseudo-residues of one modulus, so the sum of all lanes is
// below 2^(32 + levels) and two folds already bring it under 2^32.
module sjp_lane_tree #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    clk,
    rst_n,
    tree_in_valid,
    tree_in_slot,
    tree_in_tag,
    tree_in_c,
    tree_in_values,
    tree_valid,
    tree_slot,
    tree_tag,
    tree_value
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD = 32;
  localparam C_BITS = LOP_BUS - LOP_MOD_C;
  localparam TREE_LEVELS = $clog2(LANES);
  localparam SUM_BITS = WORD + TREE_LEVELS;
  localparam REDUCE_LATENCY = 3;
  localparam TREE_DEPTH = TREE_LEVELS + REDUCE_LATENCY;
  localparam CONTROL_BITS = 4;

  input clk;
  input rst_n;
  input tree_in_valid;
  input [1:0] tree_in_slot;
  input tree_in_tag;
  input [C_BITS-1:0] tree_in_c;
  input [LANES*WORD-1:0] tree_in_values;
  output tree_valid;
  output [1:0] tree_slot;
  output tree_tag;
  output [WORD-1:0] tree_value;

  // Node n adds nodes 2n+1 and 2n+2. Nodes LANES-1 and up are the lane inputs,
  // so every node is a register and each tree level is one stage.
  genvar node;
  generate
    for (node = 0; node < LANES - 1; node = node + 1) begin : g_node
      reg  [SUM_BITS-1:0] node_sum;
      wire [SUM_BITS-1:0] node_left;
      wire [SUM_BITS-1:0] node_right;

      if (2 * node + 1 < LANES - 1) begin : g_inner
        assign node_left  = g_node[2*node+1].node_sum;
        assign node_right = g_node[2*node+2].node_sum;
      end else begin : g_leaf
        assign node_left  = {{TREE_LEVELS{1'b0}}, tree_in_values[(2*node+1-(LANES-1))*WORD+:WORD]};
        assign node_right = {{TREE_LEVELS{1'b0}}, tree_in_values[(2*node+2-(LANES-1))*WORD+:WORD]};
      end

      always @(posedge clk) node_sum <= node_left + node_right;
    end
  endgenerate

  // tree reducer
  wire [C_BITS-1:0] tree_c_reduce;

  sjp_lane_delay #(
      .WIDTH(C_BITS),
      .DEPTH(TREE_LEVELS),
      .RESET(0)
  ) u_c_delay (
      .clk(clk),
      .rst_n(rst_n),
      .delay_in(tree_in_c),
      .delay_out(tree_c_reduce)
  );

  sjp_lane_reduce #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .INPUT_BITS(SUM_BITS)
  ) u_reduce (
      .clk(clk),
      .reduce_in_value(g_node[0].node_sum),
      .reduce_in_c(tree_c_reduce),
      .reduce_out_value(tree_value)
  );

  // control pipeline
  wire [CONTROL_BITS-1:0] tree_in_control = tree_in_valid ? {1'b1, tree_in_tag, tree_in_slot} :
      {CONTROL_BITS{1'b0}};
  wire [CONTROL_BITS-1:0] tree_out_control;

  sjp_lane_delay #(
      .WIDTH(CONTROL_BITS),
      .DEPTH(TREE_DEPTH),
      .RESET(1)
  ) u_control_delay (
      .clk(clk),
      .rst_n(rst_n),
      .delay_in(tree_in_control),
      .delay_out(tree_out_control)
  );

  assign tree_valid = tree_out_control[3];
  assign tree_slot  = tree_out_control[1:0];
  assign tree_tag   = tree_out_control[2];

endmodule
