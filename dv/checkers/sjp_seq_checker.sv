// Assertions of the sequencer, bound into every instance of sjp_seq.
module sjp_seq_checker (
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
  input logic [JOB_SLOTS-1:0] job_prg_fail;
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

  // A fault-injection test forces a slot into an unused step encoding, after
  // which the slot reports a failed program whether or not one was running.
  bit fault_inject;
  initial fault_inject = $test$plusargs("FAULT_INJECT");

  wire [SLOTS-1:0] prg_valid = {svc_prg_valid, job_prg_valid};
  wire [SLOTS-1:0] prg_ready = {svc_prg_ready, job_prg_ready};
  wire [SLOTS-1:0] prg_done = {svc_prg_done, job_prg_done};
  wire [SLOTS*PRG_W-1:0] prg_desc = {svc_prg_desc, job_prg_desc};
  wire [SLOTS-1:0] accept = prg_valid & prg_ready;

  function automatic logic [1:0] kind_of(int s);
    return slot_desc[s*PRG_W+PRG_KIND+:2];
  endfunction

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

  // VERIFY fences long, because its verdict waits for the check unit
  wire [SLOTS-1:0] slot_verify;
  generate
    for (genvar kind_g = 0; kind_g < SLOTS; kind_g = kind_g + 1) begin : g_kind
      assign slot_verify[kind_g] = kind_of(kind_g) == PRG_VERIFY;
    end
  endgenerate

  assert property (@(posedge clk) disable iff (!rst_n)
                   (|(slot_grant & ~slot_verify)) |=> !op[LOP_FENCE_LONG])
  else $error("product operation issued with the long fence kind");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (|(slot_grant & slot_verify)) |=> !op[LOP_DST_WRAM] && !op[LOP_DST_TREE])
  else $error("VERIFY operation writes a vector or feeds the tree");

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

      assert property (@(posedge clk) disable iff (!rst_n || fault_inject)
                       prg_done[slot_g] |-> outstanding)
      else $error("slot %0d done without a program", slot_g);

      assert property (@(posedge clk) disable iff (!rst_n) accept[slot_g] |-> !outstanding)
      else $error("slot %0d accepted a program before the last one was done", slot_g);

      assert property (@(posedge clk) disable iff (!rst_n) prg_done[slot_g] |-> !accept[slot_g])
      else $error("slot %0d accepted in its done cycle", slot_g);

      // a VERIFY program reads two working vectors of group N
      assert property (@(posedge clk) disable iff (!rst_n)
                       accept[slot_g] && prg_desc[slot_g*PRG_W+PRG_KIND+:2] == PRG_VERIFY |->
                       prg_desc[slot_g*PRG_W+PRG_X_SRC+:2] == SRC_WRAM &&
                       prg_desc[slot_g*PRG_W+PRG_Y_SRC+:2] == SRC_WRAM &&
                       prg_desc[slot_g*PRG_W+PRG_MOD+:2] == MOD_N[1:0])
      else $error("slot %0d VERIFY descriptor with other sources or group", slot_g);

      assert property (@(posedge clk) disable iff (!rst_n)
                       accept[slot_g] |-> prg_desc[slot_g*PRG_W+PRG_KIND+:2] != 2'd3 &&
                       prg_desc[slot_g*PRG_W+PRG_MOD+:2] != 2'd3)
      else $error("slot %0d descriptor with an unknown kind or group", slot_g);
    end
  endgenerate

  // The fail bit goes with the done pulse of a VERIFY program only. A product
  // fails only from an unused step encoding.
  generate
    for (slot_g = 0; slot_g < JOB_SLOTS; slot_g = slot_g + 1) begin : g_fail
      assert property (@(posedge clk) disable iff (!rst_n) job_prg_fail[slot_g] |-> job_prg_done[slot_g])
      else $error("slot %0d fail bit without done", slot_g);

      assert property (@(posedge clk) disable iff (!rst_n || fault_inject)
                       job_prg_fail[slot_g] |-> kind_of(
          slot_g
      ) == PRG_VERIFY)
      else $error("slot %0d fail bit from a product", slot_g);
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

  // whether a program reads working vector v: x, y, and for PRODUCT2 x2, y2
  function automatic bit reads_vector(logic [PRG_W-1:0] d, logic [VEC_W-1:0] v);
    bit double = d[PRG_KIND+:2] == PRG_PRODUCT2;
    return (d[PRG_X_SRC+:2] == SRC_WRAM && d[PRG_X+:VEC_W] == v) ||
        (d[PRG_Y_SRC+:2] == SRC_WRAM && d[PRG_Y+:VEC_W] == v) ||
        (double && d[PRG_X2+:VEC_W] == v) ||
        (double && d[PRG_Y2_SRC+:2] == SRC_WRAM && d[PRG_Y2+:VEC_W] == v);
  endfunction

  // VERIFY writes no vector
  function automatic bit conflict(int young, int old);
    logic [PRG_W-1:0] y = slot_desc[young*PRG_W+:PRG_W];
    logic [PRG_W-1:0] o = slot_desc[old*PRG_W+:PRG_W];
    bit y_writes = y[PRG_KIND+:2] != PRG_VERIFY;
    bit o_writes = o[PRG_KIND+:2] != PRG_VERIFY;
    bit o_reading = !(slot_reads_issued[old] && rs_inputs_read[old]);
    bit found = 1'b0;
    if (o_writes && reads_vector(y, o[PRG_Z+:VEC_W])) found = 1'b1;
    if (y_writes && o_writes && y[PRG_Z+:VEC_W] == o[PRG_Z+:VEC_W]) found = 1'b1;
    if (y_writes && o_reading && reads_vector(o, y[PRG_Z+:VEC_W])) found = 1'b1;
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

  // both operands from a bank vector are not supported
  generate
    for (slot_g = 0; slot_g < SLOTS; slot_g = slot_g + 1) begin : g_source
      assert property (@(posedge clk) disable iff (!rst_n)
                       accept[slot_g] |->
                       !(prg_desc[slot_g*PRG_W+PRG_X_SRC+:2] == SRC_BANK &&
                         prg_desc[slot_g*PRG_W+PRG_Y_SRC+:2] == SRC_BANK))
      else $error("slot %0d program reads a bank vector as x and y", slot_g);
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
    .job_prg_fail(job_prg_fail),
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
    op_grant,
    long_fences,
    long_issued,
    long_returned,
    verify,
    prg_done,
    prg_fail,
    state_named,
    fault,
    trees,
    tree_issued,
    tree_returned
);
  parameter FENCE_W = 3;
  parameter LONG_W = 5;
  parameter TREE_W = 3;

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
  input logic [LONG_W-1:0] long_fences;
  input logic long_issued;
  input logic long_returned;
  input logic verify;
  input logic prg_done;
  input logic prg_fail;
  input logic state_named;
  input logic fault;
  input logic [TREE_W-1:0] trees;
  input logic tree_issued;
  input logic tree_returned;

  bit fault_inject;
  initial fault_inject = $test$plusargs("FAULT_INJECT");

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

  // long-fence count
  assert property (@(posedge clk) disable iff (!rst_n) long_returned |-> long_fences != '0)
  else $error("slot %0d long-fence count underflows", slot_id);

  assert property (@(posedge clk) disable iff (!rst_n) long_issued |-> long_fences != '1)
  else $error("slot %0d long-fence count overflows", slot_id);

  // A VERIFY reports once its long fence is back, so the check unit has
  // taken every channel.
  assert property (@(posedge clk) disable iff (!rst_n) prg_done && verify |-> $past(
      long_fences == '0
  ))
  else $error("slot %0d VERIFY done before its long fence returned", slot_id);

  assert property (@(posedge clk) disable iff (!rst_n) prg_fail |-> prg_done && (verify || fault))
  else $error("slot %0d fail bit outside the done pulse of a VERIFY", slot_id);

  // tree results in flight, every one back before the program is done
  assert property (@(posedge clk) disable iff (!rst_n) tree_returned |-> trees != '0)
  else $error("slot %0d tree count underflows", slot_id);

  assert property (@(posedge clk) disable iff (!rst_n) tree_issued |-> trees != '1)
  else $error("slot %0d tree count overflows", slot_id);

  assert property (@(posedge clk) disable iff (!rst_n) prg_done |-> trees == '0)
  else $error("slot %0d done with a tree result still on its way", slot_id);

  // The unused step encodings, which end the program as failed, are never
  // reached in normal operation. A fault-injection run forces them.
  assert property (@(posedge clk) disable iff (!rst_n || fault_inject) state_named && !fault)
  else $error("slot %0d in an unused step encoding", slot_id);

endmodule

bind sjp_seq_slot sjp_seq_slot_checker #(
    .FENCE_W(FENCE_W),
    .LONG_W (LONG_W),
    .TREE_W (TREE_W)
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
    .op_grant(op_grant),
    .long_fences(seq_long_fences),
    .long_issued(long_issued),
    .long_returned(long_returned),
    .verify(seq_verify),
    .prg_done(prg_done),
    .prg_fail(prg_fail),
    .state_named(seq_state <= S_VB),
    .fault(seq_fault),
    .trees(seq_trees),
    .tree_issued(tree_issued),
    .tree_returned(tree_returned)
);

// Assertions of the redundant store's copy requests, bound into every instance
// of sjp_seq_redundant.
module sjp_seq_redundant_checker (
    clk,
    rst_n,
    ks_rs_valid,
    ks_rs_addr,
    ks_rs_copy,
    ks_rs_src,
    ks_rs_ready,
    fc_rs_valid,
    read_request,
    write_request,
    copy_read_grant,
    read_pending_copy,
    copy_held,
    copy_named
);
  parameter SLOTS = 4;
  parameter RS_W = 10;

  input logic clk;
  input logic rst_n;
  input logic ks_rs_valid;
  input logic [RS_W-1:0] ks_rs_addr;
  input logic ks_rs_copy;
  input logic [RS_W-1:0] ks_rs_src;
  input logic ks_rs_ready;
  input logic fc_rs_valid;
  input logic [SLOTS-1:0] read_request;
  input logic [SLOTS-1:0] write_request;
  input logic copy_read_grant;
  input logic read_pending_copy;
  input logic copy_held;
  input logic copy_named;

  bit fault_inject;
  initial fault_inject = $test$plusargs("FAULT_INJECT");

  // a waiting copy request holds still
  assert property (@(posedge clk) disable iff (!rst_n)
                   ks_rs_valid && ks_rs_copy && !ks_rs_ready |=>
                   ks_rs_valid && ks_rs_copy && $stable(
      ks_rs_src
  ) && $stable(
      ks_rs_addr
  ))
  else $error("copy request dropped or changed while waiting");

  // a copy uses the ports only in cycles that the slots leave free
  assert property (@(posedge clk) disable iff (!rst_n) copy_read_grant |-> read_request == '0)
  else $error("copy read taken from a slot");

  assert property (@(posedge clk) disable iff (!rst_n)
                   ks_rs_valid && ks_rs_ready |-> write_request == '0 && !fc_rs_valid)
  else $error("key setup write taken from a slot or the converter");

  // the copied word is written only once it has been read
  assert property (@(posedge clk) disable iff (!rst_n) copy_read_grant |-> ##2 read_pending_copy)
  else $error("copy read data lost");

  assert property (@(posedge clk) disable iff (!rst_n)
                   ks_rs_valid && ks_rs_copy && ks_rs_ready |-> copy_held)
  else $error("copy written before its source word was read");

  // The copy's unused state, which drops the copy back to its read, is never
  // reached in normal operation. A fault-injection run forces it.
  assert property (@(posedge clk) disable iff (!rst_n || fault_inject) copy_named)
  else $error("copy in its unused state encoding");

endmodule

bind sjp_seq_redundant sjp_seq_redundant_checker #(
    .SLOTS(SLOTS),
    .RS_W (RS_W)
) u_sjp_seq_redundant_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ks_rs_valid(ks_rs_valid),
    .ks_rs_addr(ks_rs_addr),
    .ks_rs_copy(ks_rs_copy),
    .ks_rs_src(ks_rs_src),
    .ks_rs_ready(ks_rs_ready),
    .fc_rs_valid(fc_rs_valid),
    .read_request(read_request),
    .write_request(write_request),
    .copy_read_grant(copy_read_grant),
    .read_pending_copy(read_pending_copy),
    .copy_held(copy_state == COPY_HELD),
    .copy_named(copy_state != 2'd3)
);
