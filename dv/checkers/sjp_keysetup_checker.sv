// Bound assertions of key setup: handshakes, one load at a time, abort and zeroize rules.
module sjp_keysetup_checker #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    input logic clk,
    input logic rst_n,
    input logic ready,
    input logic load_valid,
    input logic load_ready,
    input logic load_done,
    input logic [2:0] load_status,
    input logic load_private,
    input logic load_abort,
    input logic zero_valid,
    input logic zero_ready,
    input logic zero_done,
    input logic [4:0] zero_bank,
    input logic svc_op_valid,
    input logic svc_op_ready,
    input logic [511:0] svc_op,
    input logic svc_fence,
    input logic svc_prg_valid,
    input logic svc_prg_ready,
    input logic [63:0] svc_prg_desc,
    input logic svc_prg_done,
    input logic ks_rs_valid,
    input logic ks_rs_ready,
    input logic [15:0] ks_rs_addr,
    input logic [31:0] ks_rs_data,
    input logic ks_rs_copy,
    input logic [15:0] ks_rs_src,
    input logic fc_req_valid,
    input logic fc_req_ready,
    input logic [31:0] fc_req_src,
    input logic fc_req_cmp,
    input logic [15:0] fc_req_cmp_addr,
    input logic [7:0] fc_req_words,
    input logic [3:0] fc_req_class,
    input logic [15:0] fc_req_vec,
    input logic [15:0] fc_req_rs,
    input logic rd_req_valid,
    input logic rd_req_ready,
    input logic [31:0] rd_req_addr,
    input logic [7:0] rd_req_words,
    input logic ks_req_valid,
    input logic ks_req_ready,
    input logic [15:0] ks_req_addr,
    input logic [63:0] ks_req_wdata,
    input logic load_ks_valid,
    input logic [15:0] load_ks_addr,
    input logic [4:0] load_bank,
    input logic load_busy,
    input logic load_prg_pending,
    input logic load_fc_pending,
    input logic [1:0] fences_open,
    input logic [1:0] owner,
    input logic zero_start,
    input logic zero_with_cram,
    input logic zero_busy,
    input logic zero_finished,
    input logic [4:0] zero_target,
    input logic port_op_valid,
    input logic port_op_ready,
    input logic [511:0] port_op,
    input logic port_fence,
    input logic port_ks_valid,
    input logic port_rs_valid,
    input logic [1:0] issuer,
    input logic setup_start,
    input logic setup_busy,
    input logic [15:0] setup_wram_first,
    input logic [15:0] setup_wram_last,
    input logic setup_rs_valid,
    input logic job_start,
    input logic job_busy,
    input logic [15:0] job_wram_first,
    input logic [15:0] job_rs_first,
    input logic [15:0] job_ks_first,
    input logic job_ks_valid,
    input logic job_rs_valid,
    input logic [3:0] job_hold_request,
    input logic [3:0] job_hold_grant,
    input logic [3:0] slot_scrub,
    input logic wipe_table_done,
    input logic wipe_load_done,
    input logic load_finished,
    input logic wipe_valid,
    input logic wipe_ready,
    input logic wipe_done,
    input logic fence_owner_valid,
    input logic fence_owner_ready,
    input logic fermat_fault,
    input logic fermat_fault_early,
    input logic service_program_failed,
    input logic wipe_state_unused,
    input logic fetch_kind_unused
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] OWNER_LOAD = 2'd1;
  localparam [1:0] OWNER_ZERO = 2'd2;

  // A fault-injection test forces unused encodings, so it switches off the
  // assertions that say normal operation never reaches them.
  bit fault_inject;
  initial fault_inject = $test$plusargs("FAULT_INJECT");

  wire [LOP_W-1:0] op = svc_op[LOP_W-1:0];
  wire load_accept = load_valid && load_ready;
  wire zero_accept = zero_valid && zero_ready;
  wire svc_accept = svc_op_valid && svc_op_ready;
  wire zero_cwrite = svc_accept && (owner == OWNER_ZERO) && (op[LOP_KIND+:2] == LOP_KIND_CWRITE);

  // open requests
  logic load_open;
  logic load_aborted;
  logic zero_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_open <= 1'b0;
      load_aborted <= 1'b0;
      zero_open <= 1'b0;
    end else begin
      if (load_accept) load_open <= 1'b1;
      else if (load_done) load_open <= 1'b0;
      if (load_accept || load_done) load_aborted <= 1'b0;
      else if (load_open && load_abort) load_aborted <= 1'b1;
      if (zero_accept) zero_open <= 1'b1;
      else if (zero_done) zero_open <= 1'b0;
    end
  end

  // zeroize coverage, counted per run
  int cram_writes;
  int ks_writes;
  int rs_writes;
  int cram_low;
  int ks_low;
  int rs_low;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cram_writes <= 0;
      ks_writes   <= 0;
      rs_writes   <= 0;
    end else if (zero_start) begin
      cram_writes <= 0;
      ks_writes   <= 0;
      rs_writes   <= 0;
    end else if (zero_busy) begin
      if (zero_cwrite) cram_writes <= cram_writes + 1;
      if (ks_req_valid && ks_req_ready && ks_req_wdata == 64'd0) ks_writes <= ks_writes + 1;
      if (ks_rs_valid && ks_rs_ready && ks_rs_data == 32'd0) rs_writes <= rs_writes + 1;
    end
  end

  always_comb begin
    cram_low = CRAM_BANK + int'(zero_target) * BANK_WORDS;
    ks_low   = zero_with_cram ? int'(zero_target) * KS_BANK_WORDS : 0;
    rs_low   = zero_with_cram ? RS_BANK_BASE + int'(zero_target) * BANK_SCALARS : 0;
  end

  // handshakes hold their payload
  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      svc_op_valid && !svc_op_ready |=> svc_op_valid && $stable(
      svc_op
  ));
  a_prg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      svc_prg_valid && !svc_prg_ready |=> svc_prg_valid && $stable(
      svc_prg_desc
  ));
  a_rs_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ks_rs_valid && !ks_rs_ready |=> ks_rs_valid && $stable(
      ks_rs_addr
  ) && $stable(
      ks_rs_data
  ) && $stable(
      ks_rs_copy
  ) && $stable(
      ks_rs_src
  ));
  a_fc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fc_req_valid && !fc_req_ready |=> fc_req_valid && $stable(
      fc_req_src
  ) && $stable(
      fc_req_cmp
  ) && $stable(
      fc_req_cmp_addr
  ) && $stable(
      fc_req_words
  ) && $stable(
      fc_req_class
  ) && $stable(
      fc_req_vec
  ) && $stable(
      fc_req_rs
  ));
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_addr
  ) && $stable(
      rd_req_words
  ));

  // one load at a time, nothing before ready
  a_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) load_accept |-> !load_open && !load_busy);
  a_load_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |-> load_open);
  a_zero_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) zero_done |-> zero_open);
  a_not_both :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_open && zero_open));
  a_ready_first :
  assert property (@(posedge clk) disable iff (!rst_n) (load_accept || zero_accept) |-> ready);
  a_ready_stays :
  assert property (@(posedge clk) disable iff (!rst_n) ready |=> ready);

  // an aborted load writes nothing more into the key store
  a_abort_blocks_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      (load_aborted || (load_open && load_abort)) |-> !load_ks_valid);

  // a copy moves the redundant word of a working vector into a scalar of the bank being loaded
  a_copy_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      ks_rs_valid && ks_rs_copy |->
      owner == OWNER_LOAD && int'(ks_rs_src[RS_W-1:0]) < NVEC &&
      int'(ks_rs_addr[RS_W-1:0]) >= RS_BANK_BASE + int'(load_bank) * BANK_SCALARS &&
      int'(ks_rs_addr[RS_W-1:0]) < RS_BANK_BASE + (int'(load_bank) + 1) * BANK_SCALARS);

  // a load writes the key store words of its own bank and the constant 2^(S/2)
  a_load_store_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_ks_valid |->
      (int'(load_ks_addr[KS_ADDR_W-1:0]) >= int'(load_bank) * KS_BANK_WORDS &&
       int'(load_ks_addr[KS_ADDR_W-1:0]) < (int'(load_bank) + 1) * KS_BANK_WORDS) ||
      int'(load_ks_addr[KS_ADDR_W-1:0]) >= KS_T_BASE);

  // only a load that passed reports a private key
  a_private_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_done && load_private |-> load_status == ST_OK);

  // programs and raw ops of the service slot never overlap
  a_raw_after_program :
  assert property (@(posedge clk) disable iff (!rst_n) svc_op_valid |-> !load_prg_pending);
  a_program_after_fences :
  assert property (@(posedge clk) disable iff (!rst_n) svc_prg_valid |-> fences_open == 2'd0);

  // every raw op names the service slot
  a_service_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      svc_op_valid |-> op[LOP_SLOT+:2] == SERVICE_SLOT[1:0]);

  // fences
  a_fence_expected :
  assert property (@(posedge clk) disable iff (!rst_n) svc_fence |-> fences_open != 2'd0);
  a_owner_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) owner != $past(
      owner
  ) |-> $past(
      fences_open
  ) == 2'd0);

  // write after write: every earlier write into the bank has landed
  a_zero_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_start |-> !load_busy && !load_prg_pending && !load_fc_pending && fences_open == 2'd0);

  // zeroize writes stay in the bank and cover it
  a_zero_cram_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_cwrite |-> op[LOP_CWRITE_DATA] == 1'b0 && op[LOP_ALL_LANES] &&
      int'(op[LOP_CA+:CADDR_W]) >= cram_low && int'(op[LOP_CA+:CADDR_W]) < cram_low + BANK_WORDS);
  a_zero_ks_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_busy && ks_req_valid && ks_req_wdata == 64'd0 |->
      int'(ks_req_addr[KS_ADDR_W-1:0]) >= ks_low &&
      int'(ks_req_addr[KS_ADDR_W-1:0]) < ks_low + (zero_with_cram ? KS_BANK_WORDS : KS_DEPTH));
  a_zero_rs_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_busy && ks_rs_valid |-> ks_rs_data == 32'd0 && int'(ks_rs_addr[RS_W-1:0]) >= rs_low &&
      int'(ks_rs_addr[RS_W-1:0]) < rs_low +
      (zero_with_cram ? BANK_SCALARS : RS_DEPTH));
  a_zero_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_finished |->
      cram_writes == (zero_with_cram ? BANK_WORDS : 0) &&
      ks_writes == (zero_with_cram ? KS_BANK_WORDS : KS_DEPTH) &&
      rs_writes == (zero_with_cram ? BANK_SCALARS : RS_DEPTH));

  // wipes
  localparam [1:0] ISSUER_ENGINE = 2'd0;
  localparam [1:0] ISSUER_SETUP = 2'd1;
  wire [LOP_W-1:0] wipe_word = port_op[LOP_W-1:0];
  wire wipe_accept = port_op_valid && port_op_ready && issuer != ISSUER_ENGINE;
  wire wipe_zero_op = wipe_accept && wipe_word[LOP_KIND+:2] == LOP_KIND_MAC;
  wire [WADDR_W-1:0] wipe_address = wipe_word[LOP_WD+:WADDR_W];
  logic load_wipe_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_wipe_open <= 1'b0;
    else if (load_finished) load_wipe_open <= 1'b1;
    else if (load_done) load_wipe_open <= 1'b0;
  end

  a_port_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_op_valid && !port_op_ready |=> port_op_valid && $stable(
      port_op
  ));
  a_wipe_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      wipe_zero_op |-> wipe_word[LOP_SEL_A+:2] == SEL_A_BUS && wipe_word[LOP_BUS+:32] == 32'd0 &&
      wipe_word[LOP_SEL_B+:2] == SEL_B_ONE && wipe_word[LOP_DST_WRAM] &&
      !wipe_word[LOP_DST_TREE] && !wipe_word[LOP_DST_CWREG] && !wipe_word[LOP_DST_CHECK] &&
      wipe_word[LOP_ALL_LANES] && wipe_word[LOP_CLEAR] && wipe_word[LOP_LAST] &&
      int'(wipe_word[LOP_ACC+:ACC_W]) == ACCS - 1);
  a_wipe_setup_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      wipe_zero_op && issuer == ISSUER_SETUP |->
      wipe_address >= setup_wram_first[WADDR_W-1:0] &&
      wipe_address <= setup_wram_last[WADDR_W-1:0]);
  a_wipe_job_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      wipe_zero_op && issuer != ISSUER_SETUP && job_hold_request == '0 |->
      int'(wipe_address) >= int'(job_wram_first) &&
      int'(wipe_address) < int'(job_wram_first) + CTX_VECS * VEC_WORDS);

  // job slots: one at a time, only during a job's wipe, and only the held
  // slot's temporaries once the lane arbiter has granted it
  int held_slot;
  always_comb begin
    held_slot = 0;
    for (int s = 0; s < JOB_SLOTS; s++) if (job_hold_request[s]) held_slot = s;
  end
  wire hold_one_job_slot = $onehot0(job_hold_request) && job_hold_request[3:JOB_SLOTS] == '0;
  a_hold_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) hold_one_job_slot);
  a_hold_in_wipe :
  assert property (@(posedge clk) disable iff (!rst_n) job_hold_request != '0 |-> job_busy);
  a_wipe_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      wipe_zero_op && issuer != ISSUER_SETUP && job_hold_request != '0 |->
      job_hold_grant[held_slot] &&
      int'(wipe_address) >= (VEC_SLOT_BASE + held_slot * SLOT_VECS) * VEC_WORDS &&
      int'(wipe_address) < (VEC_SLOT_BASE + (held_slot + 1) * SLOT_VECS) * VEC_WORDS);
  // after READY a job slot is scrubbed only while it is held for a wipe
  a_scrub_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready && slot_scrub[JOB_SLOTS-1:0] != '0 |->
      slot_scrub[JOB_SLOTS-1:0] == (job_hold_request[JOB_SLOTS-1:0] & job_hold_grant[JOB_SLOTS-1:0]));
  a_scrub_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ready && !$past(!rst_n) |-> slot_scrub[SLOTS-1:0] == '1);
  // The sequencer takes no raw op while the service slot runs a program, so
  // none lands between the terms of a program's sum in accumulator ACCS - 1.
  // The slot is idle again in the cycle of its done pulse, while the load's
  // pending flag clears only at the next edge, so that cycle is not running.
  wire service_program_running = load_prg_pending && !svc_prg_done;
  a_wipe_quiet_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wipe_accept |-> !service_program_running);
  a_wipe_ks_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_ks_valid && port_ks_valid && !ks_req_valid |->
      ks_req_wdata == 64'd0 && int'(ks_req_addr) >= int'(job_ks_first) &&
      int'(ks_req_addr) < int'(job_ks_first) + KS_SCRATCH_WORDS);
  a_wipe_rs_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_rs_valid && !ks_rs_valid |->
      ks_rs_data == 32'd0 && !ks_rs_copy &&
      (setup_rs_valid ? (int'(ks_rs_addr) >= VEC_SETUP_BASE && int'(ks_rs_addr) < NVEC) :
       (int'(ks_rs_addr) >= int'(job_rs_first) && int'(ks_rs_addr) < int'(job_rs_first) + CTX_VECS)));
  a_fence_owner_known :
  assert property (@(posedge clk) disable iff (!rst_n) port_fence |-> fence_owner_valid);
  a_fence_owner_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_op_valid && port_op_ready && port_op[LOP_FENCE] |-> fence_owner_ready);
  a_load_reports_after_wipe :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_done && load_wipe_open |-> wipe_load_done);
  a_ready_after_wipe :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ready) |-> wipe_table_done);
  a_setup_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) setup_start |-> !setup_busy);
  a_job_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !job_busy);
  a_wipe_job_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) wipe_valid && wipe_ready |-> ready);
  a_wipe_done_after_job :
  assert property (@(posedge clk) disable iff (!rst_n) wipe_done |-> $past(job_busy, 2));

  // The unused state encoding of either Fermat engine, which ends its run with
  // a fault, is never reached in normal operation.
  a_fermat_state_named :
  assert property (@(posedge clk) disable iff (!rst_n || fault_inject) !fermat_fault);
  // A faulted Fermat run reports only once its op on offer is taken and its
  // fence is back.
  a_fermat_fault_drained :
  assert property (@(posedge clk) disable iff (!rst_n) !fermat_fault_early);
  // Key setup runs no VERIFY on the service slot, so a failed program there
  // comes only from an unused step encoding of the slot.
  a_service_program_passed :
  assert property (@(posedge clk) disable iff (!rst_n || fault_inject) !service_program_failed);
  // The unused state of either wipe, which runs its request again, and the
  // unused kind of the blob fetch, which ends the load as invalid, are never
  // reached in normal operation.
  a_wipe_state_named :
  assert property (@(posedge clk) disable iff (!rst_n || fault_inject) !wipe_state_unused);
  a_fetch_kind_named :
  assert property (@(posedge clk) disable iff (!rst_n || fault_inject) !fetch_kind_unused);

  // cover points
  c_wipe_beside_load :
  cover property (@(posedge clk) disable iff (!rst_n) wipe_accept && owner == OWNER_LOAD);
  c_wipe_at_program_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      wipe_accept && load_prg_pending && svc_prg_done);
  c_wipe_slot_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_hold_request != '0 && job_hold_grant == '0);
  c_wipe_held_off :
  cover property (@(posedge clk) disable iff (!rst_n)
      port_op_valid && !port_op_ready && issuer != ISSUER_ENGINE);
  c_load_abort :
  cover property (@(posedge clk) disable iff (!rst_n) load_done && load_aborted);
  c_zero_request :
  cover property (@(posedge clk) disable iff (!rst_n) zero_done);
  c_private_load :
  cover property (@(posedge clk) disable iff (!rst_n) load_done && load_private);
  c_scalar_copy :
  cover property (@(posedge clk) disable iff (!rst_n) ks_rs_valid && ks_rs_ready && ks_rs_copy);

endmodule

bind sjp_keysetup sjp_keysetup_checker #(
    .LANES(LANES),
    .CONTEXTS(CONTEXTS),
    .MAX_BITS(MAX_BITS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .load_valid(load_valid),
    .load_ready(load_ready),
    .load_done(load_done),
    .load_status(load_status),
    .load_private(load_private),
    .load_abort(load_abort),
    .zero_valid(zero_valid),
    .zero_ready(zero_ready),
    .zero_done(zero_done),
    .zero_bank(5'(zero_bank)),
    .svc_op_valid(owner_op_valid),
    .svc_op_ready(owner_op_ready),
    .svc_op(512'(owner_op)),
    .svc_fence(engine_fence),
    .svc_prg_valid(svc_prg_valid),
    .svc_prg_ready(svc_prg_ready),
    .svc_prg_desc(64'(svc_prg_desc)),
    .svc_prg_done(svc_prg_done),
    .ks_rs_valid(zero_rs_busy || load_rs),
    .ks_rs_ready(ks_rs_ready),
    .ks_rs_addr(16'(ks_rs_addr)),
    .ks_rs_data(ks_rs_data),
    .ks_rs_copy(ks_rs_copy),
    .ks_rs_src(16'(ks_rs_src)),
    .fc_req_valid(fc_req_valid),
    .fc_req_ready(fc_req_ready),
    .fc_req_src(fc_req_src),
    .fc_req_cmp(fc_req_cmp),
    .fc_req_cmp_addr(16'(fc_req_cmp_addr)),
    .fc_req_words(8'(fc_req_words)),
    .fc_req_class(4'(fc_req_class)),
    .fc_req_vec(16'(fc_req_vec)),
    .fc_req_rs(16'(fc_req_rs)),
    .rd_req_valid(rd_req_valid),
    .rd_req_ready(rd_req_ready),
    .rd_req_addr(rd_req_addr),
    .rd_req_words(8'(rd_req_words)),
    .ks_req_valid(zero_ks_busy || load_ks),
    .ks_req_ready(ks_req_ready),
    .ks_req_addr(16'(ks_req_addr)),
    .ks_req_wdata(ks_req_wdata),
    .load_ks_valid(ld_ks_valid),
    .load_ks_addr(16'(ld_ks_addr)),
    .load_bank(5'(bank)),
    .load_busy(ld_busy),
    .load_prg_pending(load_engine.prg_pending),
    .load_fc_pending(!load_engine.conv_quiet),
    .fences_open(fences_open),
    .owner(owner),
    .zero_start(zero_start),
    .zero_with_cram(zero_with_cram),
    .zero_busy(zero_busy),
    .zero_finished(zero_finished),
    .zero_target(5'(zero_target)),
    .port_op_valid(svc_op_valid),
    .port_op_ready(svc_op_ready),
    .port_op(512'(svc_op)),
    .port_fence(svc_fence),
    .port_ks_valid(ks_req_valid),
    .port_rs_valid(ks_rs_valid),
    .issuer(issuer),
    .setup_start(setup_start),
    .setup_busy(setup_busy),
    .setup_wram_first(16'(setup_wram_first)),
    .setup_wram_last(16'(setup_wram_last)),
    .setup_rs_valid(setup_rs_valid),
    .job_start(job_start),
    .job_busy(job_busy),
    .job_wram_first(16'(job_wram_first)),
    .job_rs_first(16'(job_rs_first)),
    .job_ks_first(16'(job_ks_first)),
    .job_ks_valid(job_ks_valid),
    .job_rs_valid(job_rs_valid),
    .job_hold_request(4'(job_hold_request)),
    .job_hold_grant(4'(job_hold_grant)),
    .slot_scrub(4'(slot_scrub)),
    .wipe_table_done(wipe_table_done),
    .wipe_load_done(wipe_load_done),
    .load_finished(ld_finish),
    .wipe_valid(wipe_valid),
    .wipe_ready(wipe_ready),
    .wipe_done(wipe_done),
    .fence_owner_valid(fence_owner_valid),
    .fence_owner_ready(fence_owner_ready),
    .fermat_fault(load_engine.ops.fermat.state == 2'd3 || load_engine.ops.fermat.fm_fault ||
                  table_engine.fermat.state == 2'd3 || table_engine.fermat.fm_fault),
    .fermat_fault_early(
        (load_engine.ops.fermat.fm_fault &&
         (load_engine.ops.fermat.fence_open || load_engine.ops.fermat.offer_open)) ||
        (table_engine.fermat.fm_fault &&
         (table_engine.fermat.fence_open || table_engine.fermat.offer_open))),
    .service_program_failed(svc_prg_done && svc_prg_fail),
    .wipe_state_unused(setup_wipe.state == 3'd7 || job_wipe.state == 3'd7),
    .fetch_kind_unused(load_engine.fetch.kind == 2'd3)
);
