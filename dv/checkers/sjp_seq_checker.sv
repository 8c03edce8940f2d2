// Assertions of the sequencer, bound into every instance of sjp_seq.
module sjp_seq_checker (
    clk,
    rst_n,
    job_prg_valid,
    job_prg_desc,
    job_prg_ready,
    job_prg_done,
    svc_prg_valid,
    svc_prg_desc,
    svc_prg_ready,
    svc_prg_done,
    svc_op_valid,
    svc_op,
    svc_op_ready,
    op_valid,
    op,
    fence_valid,
    fence_slot,
    slot_grant,
    slot_busy,
    slot_reads_issued,
    rs_inputs_read,
    slot_desc,
    slot_op_ready,
    seq_credit
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [1:0] job_prg_valid;
  input logic [2*PRG_W-1:0] job_prg_desc;
  input logic [1:0] job_prg_ready;
  input logic [1:0] job_prg_done;
  input logic svc_prg_valid;
  input logic [PRG_W-1:0] svc_prg_desc;
  input logic svc_prg_ready;
  input logic svc_prg_done;
  input logic svc_op_valid;
  input logic [LOP_W-1:0] svc_op;
  input logic svc_op_ready;
  input logic op_valid;
  input logic [LOP_W-1:0] op;
  input logic fence_valid;
  input logic [1:0] fence_slot;
  input logic [SLOTS-1:0] slot_grant;
  input logic [SLOTS-1:0] slot_busy;
  input logic [SLOTS-1:0] slot_reads_issued;
  input logic [SLOTS-1:0] rs_inputs_read;
  input logic [SLOTS*PRG_W-1:0] slot_desc;
  input logic [SLOTS-1:0] slot_op_ready;
  input logic [5:0] seq_credit;

  localparam SERVICE = 2;

  wire [SLOTS-1:0] prg_valid = {svc_prg_valid, job_prg_valid};
  wire [SLOTS-1:0] prg_ready = {svc_prg_ready, job_prg_ready};
  wire [SLOTS-1:0] prg_done = {svc_prg_done, job_prg_done};
  wire [SLOTS*PRG_W-1:0] prg_desc = {svc_prg_desc, job_prg_desc};
  wire [SLOTS-1:0] accept = prg_valid & prg_ready;

  // one operation per cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({svc_op_ready, slot_grant}))
  else $error("more than one operation granted in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n) ((|slot_grant) || svc_op_ready) |=> op_valid)
  else $error("granted operation not issued");

  assert property (@(posedge clk) disable iff (!rst_n) !((|slot_grant) || svc_op_ready) |=> !op_valid)
  else $error("operation issued without a grant");

  assert property (@(posedge clk) disable iff (!rst_n) svc_op_ready |=> op[LOP_SLOT+:2] == SERVICE)
  else $error("raw service operation issued outside the service slot");

  // no cycle is lost while a slot has a ready operation
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((|slot_op_ready) || (svc_op_valid && !slot_busy[SERVICE])) |->
                   ((|slot_grant) || svc_op_ready))
  else $error("ready operation left waiting in an idle cycle");

  // a granted slot issues its own operations only while it runs a program
  genvar slot_g;
  generate
    for (slot_g = 0; slot_g < SLOTS; slot_g = slot_g + 1) begin : g_slot
      assert property (@(posedge clk) disable iff (!rst_n)
                       slot_grant[slot_g] |-> slot_busy[slot_g] && slot_op_ready[slot_g])
      else $error("slot %0d granted without a ready operation", slot_g);

      assert property (@(posedge clk) disable iff (!rst_n)
                       slot_grant[slot_g] |=> op[LOP_SLOT+:2] == slot_g)
      else $error("slot %0d issued an operation of another slot", slot_g);

      // program handshake, valid holds and the descriptor is stable
      assert property (@(posedge clk) disable iff (!rst_n)
                       prg_valid[slot_g] && !prg_ready[slot_g] |=>
                       prg_valid[slot_g] && $stable(
          prg_desc[slot_g*PRG_W+:PRG_W]
      ))
      else $error("slot %0d program request dropped or changed while waiting", slot_g);

      // done exactly once per accepted program
      logic outstanding;
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) outstanding <= 1'b0;
        else if (accept[slot_g]) outstanding <= 1'b1;
        else if (prg_done[slot_g]) outstanding <= 1'b0;
      end

      assert property (@(posedge clk) disable iff (!rst_n) prg_done[slot_g] |-> outstanding)
      else $error("slot %0d done without a program", slot_g);

      assert property (@(posedge clk) disable iff (!rst_n) accept[slot_g] |-> !outstanding)
      else $error("slot %0d accepted a program before the last one was done", slot_g);

      assert property (@(posedge clk) disable iff (!rst_n) prg_done[slot_g] |-> !accept[slot_g])
      else $error("slot %0d accepted in its done cycle", slot_g);
    end
  endgenerate

  // raw service operations never overlap a service program
  assert property (@(posedge clk) disable iff (!rst_n) svc_op_ready |-> !slot_busy[SERVICE])
  else $error("raw service operation during a service program");

  // credit stays within its bounds
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      seq_credit
  ) >= -6'sd4 && $signed(
      seq_credit
  ) <= 6'sd16)
  else $error("service credit %0d out of bounds", $signed(seq_credit));

  // a ready service operation waits only while the credit is spent and a job issues
  assert property (@(posedge clk) disable iff (!rst_n) (slot_op_ready[SERVICE] && $signed(
      seq_credit
  ) > 6'sd0) |-> slot_grant[SERVICE])
  else $error("service slot held back with credit");

  // hazards: program age kept here from the accept order
  int unsigned accept_count;
  int unsigned stamp[SLOTS];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_count <= 0;
      for (int s = 0; s < SLOTS; s++) stamp[s] <= 0;
    end else begin
      accept_count <= accept_count + 1;
      for (int s = 0; s < SLOTS; s++) if (accept[s]) stamp[s] <= accept_count * 4 + s;
    end
  end

  function automatic bit conflict(int young, int old);
    logic [PRG_W-1:0] y = slot_desc[young*PRG_W+:PRG_W];
    logic [PRG_W-1:0] o = slot_desc[old*PRG_W+:PRG_W];
    bit y_reads_x = y[PRG_X_SRC+:2] == SRC_WRAM;
    bit y_reads_y = y[PRG_Y_SRC+:2] == SRC_WRAM;
    bit o_reads_x = o[PRG_X_SRC+:2] == SRC_WRAM;
    bit o_reads_y = o[PRG_Y_SRC+:2] == SRC_WRAM;
    bit o_reading = !(slot_reads_issued[old] && rs_inputs_read[old]);
    bit found = 1'b0;
    if (y_reads_x && y[PRG_X+:VEC_W] == o[PRG_Z+:VEC_W]) found = 1'b1;
    if (y_reads_y && y[PRG_Y+:VEC_W] == o[PRG_Z+:VEC_W]) found = 1'b1;
    if (y[PRG_Z+:VEC_W] == o[PRG_Z+:VEC_W]) found = 1'b1;
    if (o_reading && o_reads_x && y[PRG_Z+:VEC_W] == o[PRG_X+:VEC_W]) found = 1'b1;
    if (o_reading && o_reads_y && y[PRG_Z+:VEC_W] == o[PRG_Y+:VEC_W]) found = 1'b1;
    return found;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int o = 0; o < SLOTS; o++) begin
          if (o != s && slot_grant[s] && slot_busy[o] && stamp[o] < stamp[s])
            assert (!conflict(s, o))
            else $error("slot %0d issued against a hazard with older slot %0d", s, o);
        end
      end
    end
  end

  // both operands from the bank R2 vector are not supported
  generate
    for (slot_g = 0; slot_g < SLOTS; slot_g = slot_g + 1) begin : g_source
      assert property (@(posedge clk) disable iff (!rst_n)
                       accept[slot_g] |->
                       !(prg_desc[slot_g*PRG_W+PRG_X_SRC+:2] == SRC_BANK_R2 &&
                         prg_desc[slot_g*PRG_W+PRG_Y_SRC+:2] == SRC_BANK_R2))
      else $error("slot %0d program reads the R2 vector twice", slot_g);
    end
  endgenerate

  // fences return only to a slot that issued one
  int fences_out[SLOTS];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) fences_out[s] <= 0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        fences_out[s] <= fences_out[s] + ((op_valid && op[LOP_FENCE] && op[LOP_SLOT+:2] == s) ? 1 : 0)
            - ((fence_valid && fence_slot == s) ? 1 : 0);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && fence_valid)
      assert (fences_out[fence_slot] > 0)
      else $error("fence of slot %0d not issued", fence_slot);
  end

endmodule

bind sjp_seq sjp_seq_checker #(
    .LANES(LANES),
    .CONTEXTS(CONTEXTS),
    .MAX_BITS(MAX_BITS)
) u_sjp_seq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .job_prg_valid(job_prg_valid),
    .job_prg_desc(job_prg_desc),
    .job_prg_ready(job_prg_ready),
    .job_prg_done(job_prg_done),
    .svc_prg_valid(svc_prg_valid),
    .svc_prg_desc(svc_prg_desc),
    .svc_prg_ready(svc_prg_ready),
    .svc_prg_done(svc_prg_done),
    .svc_op_valid(svc_op_valid),
    .svc_op(svc_op),
    .svc_op_ready(svc_op_ready),
    .op_valid(op_valid),
    .op(op),
    .fence_valid(fence_valid),
    .fence_slot(fence_slot),
    .slot_grant(slot_grant),
    .slot_busy(slot_busy),
    .slot_reads_issued(slot_reads_issued),
    .rs_inputs_read(rs_inputs_read),
    .slot_desc(slot_desc),
    .slot_op_ready(slot_op_ready),
    .seq_credit(seq_credit)
);
