// Sequencer and lane array wired as at the top level, for the unit testbenches
module tb_sjp_seq_lanes #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    clk,
    rst_n,
    job_prg_valid,
    job_prg_desc,
    job_prg_ready,
    job_prg_done,
    job_prg_fail,
    svc_prg_valid,
    svc_prg_desc,
    svc_prg_ready,
    svc_prg_done,
    svc_op_valid,
    svc_op,
    svc_op_ready,
    svc_fence,
    fc_rs_valid,
    fc_rs_addr,
    fc_rs_data,
    fc_rs_ready,
    ks_rs_valid,
    ks_rs_addr,
    ks_rs_data,
    ks_rs_copy,
    ks_rs_src,
    ks_rs_ready,
    fc_wr_valid,
    fc_wr_addr,
    fc_wr_data,
    fc_wr_ready,
    rc_rd_valid,
    rc_rd_addr,
    rc_rd_ready,
    rc_rd_data_valid,
    rc_rd_data,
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
    check_fail
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [JOB_SLOTS-1:0] job_prg_valid;
  input logic [JOB_SLOTS*PRG_W-1:0] job_prg_desc;
  output logic [JOB_SLOTS-1:0] job_prg_ready;
  output logic [JOB_SLOTS-1:0] job_prg_done;
  output logic [JOB_SLOTS-1:0] job_prg_fail;
  input logic svc_prg_valid;
  input logic [PRG_W-1:0] svc_prg_desc;
  output logic svc_prg_ready;
  output logic svc_prg_done;
  input logic svc_op_valid;
  input logic [LOP_W-1:0] svc_op;
  output logic svc_op_ready;
  output logic svc_fence;
  input logic fc_rs_valid;
  input logic [RS_W-1:0] fc_rs_addr;
  input logic [31:0] fc_rs_data;
  output logic fc_rs_ready;
  input logic ks_rs_valid;
  input logic [RS_W-1:0] ks_rs_addr;
  input logic [31:0] ks_rs_data;
  input logic ks_rs_copy;
  input logic [RS_W-1:0] ks_rs_src;
  output logic ks_rs_ready;
  input logic [LANES-1:0] fc_wr_valid;
  input logic [LANES*WADDR_W-1:0] fc_wr_addr;
  input logic [LANES*32-1:0] fc_wr_data;
  output logic [LANES-1:0] fc_wr_ready;
  input logic rc_rd_valid;
  input logic [WADDR_W-1:0] rc_rd_addr;
  output logic rc_rd_ready;
  output logic rc_rd_data_valid;
  output logic [LANES*32-1:0] rc_rd_data;
  output logic op_valid;
  output logic [LOP_W-1:0] op;
  output logic fence_valid;
  output logic [1:0] fence_slot;
  output logic fence_long_valid;
  output logic [1:0] fence_long_slot;
  output logic tree_valid;
  output logic [1:0] tree_slot;
  output logic tree_tag;
  output logic [31:0] tree_value;
  output logic [SLOTS-1:0] check_fail;

  sjp_seq #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .job_prg_valid(job_prg_valid),
      .job_prg_desc(job_prg_desc),
      .job_prg_ready(job_prg_ready),
      .job_prg_done(job_prg_done),
      .job_prg_fail(job_prg_fail),
      .svc_prg_valid(svc_prg_valid),
      .svc_prg_desc(svc_prg_desc),
      .svc_prg_ready(svc_prg_ready),
      .svc_prg_done(svc_prg_done),
      .svc_op_valid(svc_op_valid),
      .svc_op(svc_op),
      .svc_op_ready(svc_op_ready),
      .svc_fence(svc_fence),
      .slot_scrub('0),
      .op_valid(op_valid),
      .op(op),
      .fence_valid(fence_valid),
      .fence_slot(fence_slot),
      .fence_long_valid(fence_long_valid),
      .fence_long_slot(fence_long_slot),
      .tree_valid(tree_valid),
      .tree_slot(tree_slot),
      .tree_tag(tree_tag),
      .tree_value(tree_value),
      .check_fail(check_fail),
      .fc_rs_valid(fc_rs_valid),
      .fc_rs_addr(fc_rs_addr),
      .fc_rs_data(fc_rs_data),
      .fc_rs_ready(fc_rs_ready),
      .ks_rs_valid(ks_rs_valid),
      .ks_rs_addr(ks_rs_addr),
      .ks_rs_data(ks_rs_data),
      .ks_rs_copy(ks_rs_copy),
      .ks_rs_src(ks_rs_src),
      .ks_rs_ready(ks_rs_ready)
  );

  sjp_lane_array #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_lanes (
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
      .tree_tag(tree_tag),
      .tree_value(tree_value),
      .check_fail(check_fail),
      .fc_wr_valid(fc_wr_valid),
      .fc_wr_addr(fc_wr_addr),
      .fc_wr_data(fc_wr_data),
      .fc_wr_ready(fc_wr_ready),
      .rc_rd_valid(rc_rd_valid),
      .rc_rd_addr(rc_rd_addr),
      .rc_rd_ready(rc_rd_ready),
      .rc_rd_data_valid(rc_rd_data_valid),
      .rc_rd_data(rc_rd_data)
  );

endmodule
