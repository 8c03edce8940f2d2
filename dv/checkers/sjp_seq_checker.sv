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
    fence_long_valid,
    fence_long_slot,
    svc_fence,
    slot_grant,
    slot_busy,
    slot_running,
    hazard_found,
    slot_reads_issued,
    rs_inputs_read,
    slot_desc,
    slot_op_ready,
    slot_op_short,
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
  input logic [JOB_SLOTS-1:0] job_prg_valid;
  input logic [JOB_SLOTS*PRG_W-1:0] job_prg_desc;
  input logic [JOB_SLOTS-1:0] job_prg_ready;
  input logic [JOB_SLOTS-1:0] job_prg_done;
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
  input logic fence_long_valid;
  input logic [1:0] fence_long_slot;
  input logic svc_fence;
  input logic [SLOTS-1:0] slot_grant;
  input logic [SLOTS-1:0] slot_busy;
  input logic [SLOTS-1:0] slot_running;
  input logic [SLOTS-1:0] hazard_found;
  input logic [SLOTS-1:0] slot_reads_issued;
  input logic [SLOTS-1:0] rs_inputs_read;
  input logic [SLOTS*PRG_W-1:0] slot_desc;
  input logic [SLOTS-1:0] slot_op_ready;
  input logic [SLOTS-1:0] slot_op_short;
  input logic [5:0] seq_credit;

  localparam SERVICE = SERVICE_SLOT;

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

  // fence kinds: programs fence short, raw service operations long
  assert property (@(posedge clk) disable iff (!rst_n) svc_op_ready |=> op[LOP_FENCE_LONG])
  else $error("raw service operation issued without the long fence kind");

  assert property (@(posedge clk) disable iff (!rst_n) (|slot_grant) |=> !op[LOP_FENCE_LONG])
  else $error("program operation issued with the long fence kind");

  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_fence == (fence_long_valid && fence_long_slot == SERVICE))
  else $error("key setup fence differs from the long fence of the service slot");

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
                       slot_grant[slot_g] |-> slot_running[slot_g] && slot_op_ready[slot_g])
      else $error("slot %0d granted without a ready operation", slot_g);

      // a program that has finished never runs again until its slot accepts
      assert property (@(posedge clk) disable iff (!rst_n)
                       slot_busy[slot_g] && !slot_running[slot_g] |=> !slot_running[slot_g])
      else $error("slot %0d running again after it finished", slot_g);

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
      for (int s = 0; s < SLOTS; s++) if (accept[s]) stamp[s] <= accept_count * SLOTS + s;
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

  // No slot issues while an older running program still conflicts with it,
  // and the sequencer's own hazard flag agrees with the one kept here.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        automatic bit expected = 1'b0;
        for (int o = 0; o < SLOTS; o++) begin
          if (o != s && slot_busy[s] && slot_running[o] && stamp[o] < stamp[s] && conflict(s, o))
            expected = 1'b1;
          if (o != s && slot_grant[s] && slot_running[o] && stamp[o] < stamp[s])
            assert (!conflict(s, o))
            else $error("slot %0d issued against a hazard with older slot %0d", s, o);
        end
        if (slot_busy[s])
          assert (hazard_found[s] == expected)
          else
            $error(
                "slot %0d hazard flag %0d, expected %0d (running %b, stamps %0d %0d %0d %0d)",
                s,
                hazard_found[s],
                expected,
                slot_running,
                stamp[0],
                stamp[1],
                stamp[2],
                stamp[3]
            );
      end
    end
  end

  // among ready job programs a short step first, then the oldest
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        for (int o = 0; o < JOB_SLOTS; o++) begin
          if (o != s && slot_grant[s] && slot_op_ready[o])
            assert ((slot_op_short[s] && !slot_op_short[o]) ||
                    (slot_op_short[s] == slot_op_short[o] && stamp[s] < stamp[o]))
            else $error("job slot %0d issued ahead of ready slot %0d", s, o);
        end
      end
    end
  end

  // both operands from the bank R2 vector are not supported
  generate
    for (slot_g = 0; slot_g < SLOTS; slot_g = slot_g + 1) begin : g_source
      assert property (@(posedge clk) disable iff (!rst_n)
                       accept[slot_g] |->
                       !(prg_desc[slot_g*PRG_W+PRG_X_SRC+:2] == SRC_BANK &&
                         prg_desc[slot_g*PRG_W+PRG_Y_SRC+:2] == SRC_BANK))
      else $error("slot %0d program reads the R2 vector twice", slot_g);
    end
  endgenerate

  // every fence comes back with its own kind and slot, after it was issued
  int fences_out[2][SLOTS];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < 2; k++) for (int s = 0; s < SLOTS; s++) fences_out[k][s] <= 0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        for (int s = 0; s < SLOTS; s++) begin
          fences_out[k][s] <= fences_out[k][s] +
              ((op_valid && op[LOP_FENCE] && op[LOP_FENCE_LONG] == k && op[LOP_SLOT+:2] == s) ? 1 : 0) -
              (((k == 0 ? fence_valid : fence_long_valid) &&
                (k == 0 ? fence_slot : fence_long_slot) == s) ? 1 : 0);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && fence_valid)
      assert (fences_out[0][fence_slot] > 0)
      else $error("short fence of slot %0d not issued", fence_slot);
    if (rst_n && fence_long_valid)
      assert (fences_out[1][fence_long_slot] > 0)
      else $error("long fence of slot %0d not issued", fence_long_slot);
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
    .fence_long_valid(fence_long_valid),
    .fence_long_slot(fence_long_slot),
    .svc_fence(svc_fence),
    .slot_grant(slot_grant),
    .slot_busy(slot_busy),
    .slot_running(slot_running),
    .hazard_found(hazard_found),
    .slot_reads_issued(slot_reads_issued),
    .rs_inputs_read(rs_inputs_read),
    .slot_desc(slot_desc),
    .slot_op_ready(slot_op_ready),
    .slot_op_short(slot_op_short),
    .seq_credit(seq_credit)
);

// Assertions of one program engine, bound into every instance of sjp_seq_slot.
module sjp_seq_slot_checker (
    clk,
    rst_n,
    slot_id,
    fences,
    fence_issued,
    fence_returned,
    slot_busy,
    slot_running,
    hazard_waiting,
    hazard_clear,
    slot_start,
    op_grant
);
  parameter FENCE_W = 3;

  input logic clk;
  input logic rst_n;
  input logic [1:0] slot_id;
  input logic [FENCE_W-1:0] fences;
  input logic fence_issued;
  input logic fence_returned;
  input logic slot_busy;
  input logic slot_running;
  input logic hazard_waiting;
  input logic hazard_clear;
  input logic slot_start;
  input logic op_grant;

  // short-fence count
  assert property (@(posedge clk) disable iff (!rst_n) fence_returned |-> fences != '0)
  else $error("slot %0d short-fence count underflows", slot_id);

  assert property (@(posedge clk) disable iff (!rst_n) fence_issued |-> fences != '1)
  else $error("slot %0d short-fence count overflows", slot_id);

  // a program issues only after its hazard wait, and leaves it only when clear
  assert property (@(posedge clk) disable iff (!rst_n) op_grant |-> slot_running && !hazard_waiting)
  else $error("slot %0d issued before its hazards cleared", slot_id);

  assert property (@(posedge clk) disable iff (!rst_n)
                   hazard_waiting && !hazard_clear |=> !slot_start)
  else $error("slot %0d started with a hazard pending", slot_id);

  assert property (@(posedge clk) disable iff (!rst_n) slot_start |-> $past(
      hazard_waiting && hazard_clear
  ))
  else $error("slot %0d started without a clear hazard wait", slot_id);

  // an idle slot never counts as running
  assert property (@(posedge clk) disable iff (!rst_n) !slot_busy |-> !slot_running)
  else $error("slot %0d running while idle", slot_id);

endmodule

bind sjp_seq_slot sjp_seq_slot_checker #(
    .FENCE_W(FENCE_W)
) u_sjp_seq_slot_checker (
    .clk(clk),
    .rst_n(rst_n),
    .slot_id(SLOT_ID),
    .fences(seq_fences),
    .fence_issued(fence_issued),
    .fence_returned(fence_returned),
    .slot_busy(slot_busy),
    .slot_running(slot_running),
    .hazard_waiting(seq_state == S_HAZARD),
    .hazard_clear(hazard_clear),
    .slot_start(slot_start),
    .op_grant(op_grant)
);
