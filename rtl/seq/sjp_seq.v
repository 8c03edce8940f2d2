// Base-extension sequencer. Three job slots and one service slot each run a
// program, and every cycle one of them issues a lane operation. The
// service slot also passes raw operations from key setup through. The service
// slot wins a cycle while it holds credit, and otherwise a job program with a
// short step ready goes first, the oldest of them. A program starts only when
// no older program of another slot still writes what it reads, reads what it
// writes or writes what it writes.
module sjp_seq (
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
    svc_prg_fail,
    svc_op_valid,
    svc_op,
    svc_op_ready,
    svc_fence,
    slot_scrub,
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
    fc_rs_valid,
    fc_rs_addr,
    fc_rs_data,
    fc_rs_ready,
    ks_rs_valid,
    ks_rs_addr,
    ks_rs_data,
    ks_rs_copy,
    ks_rs_src,
    ks_rs_ready
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  // Each module uses only part of the shared parameter set.
  /* verilator lint_off UNUSEDPARAM */
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  input [JOB_SLOTS-1:0] job_prg_valid;
  input [JOB_SLOTS*PRG_W-1:0] job_prg_desc;
  output [JOB_SLOTS-1:0] job_prg_ready;
  output [JOB_SLOTS-1:0] job_prg_done;
  output [JOB_SLOTS-1:0] job_prg_fail;
  input svc_prg_valid;
  input [PRG_W-1:0] svc_prg_desc;
  output svc_prg_ready;
  output svc_prg_done;
  output svc_prg_fail;
  input svc_op_valid;
  input [LOP_W-1:0] svc_op;
  output svc_op_ready;
  output svc_fence;
  input [SLOTS-1:0] slot_scrub;

  output reg op_valid;
  output reg [LOP_W-1:0] op;
  input fence_valid;
  input [1:0] fence_slot;
  input fence_long_valid;
  input [1:0] fence_long_slot;
  input tree_valid;
  input [1:0] tree_slot;
  input tree_tag;
  input [31:0] tree_value;
  input [SLOTS-1:0] check_fail;

  input fc_rs_valid;
  input [RS_W-1:0] fc_rs_addr;
  input [31:0] fc_rs_data;
  output fc_rs_ready;
  input ks_rs_valid;
  input [RS_W-1:0] ks_rs_addr;
  input [31:0] ks_rs_data;
  input ks_rs_copy;
  input [RS_W-1:0] ks_rs_src;
  output ks_rs_ready;

  localparam CREDIT_W = 6;
  localparam signed [CREDIT_W-1:0] CREDIT_GAIN = 3;
  localparam signed [CREDIT_W-1:0] CREDIT_COST = 8;
  localparam signed [CREDIT_W-1:0] CREDIT_MAX = 16;
  localparam [1:0] SERVICE_ID = SERVICE_SLOT;

  // slot engines
  wire [SLOTS-1:0] prg_valid = {svc_prg_valid, job_prg_valid};
  wire [SLOTS*PRG_W-1:0] prg_desc = {svc_prg_desc, job_prg_desc};
  wire [SLOTS-1:0] prg_ready;
  wire [SLOTS-1:0] prg_done;
  // Key setup reads the service slot's check unit directly.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOTS-1:0] prg_fail;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOTS-1:0] raw_fence_issued;
  wire [SLOTS-1:0] hazard_clear;
  wire [SLOTS-1:0] slot_busy;
  wire [SLOTS-1:0] slot_running;
  wire [SLOTS-1:0] slot_reads_issued;
  wire [SLOTS-1:0] slot_start;
  wire [SLOTS*PRG_W-1:0] slot_desc;
  wire [SLOTS-1:0] slot_op_ready;
  // The service slot takes no part in the order between the job slots.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOTS-1:0] slot_op_short;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOTS*LOP_W-1:0] slot_op;
  reg [SLOTS-1:0] slot_grant;
  wire [SLOTS-1:0] rs_inputs_read;
  wire [SLOTS-1:0] rs_q_valid;
  wire [SLOTS*32-1:0] rs_q;
  wire [SLOTS-1:0] rs_z_written;

  genvar slot_g;
  generate
    for (slot_g = 0; slot_g < SLOTS; slot_g = slot_g + 1) begin : g_slot
      sjp_seq_slot #(
          .LANES(LANES),
          .CONTEXTS(CONTEXTS),
          .MAX_BITS(MAX_BITS),
          .SLOT_INDEX(slot_g)
      ) u_slot (
          .clk(clk),
          .rst_n(rst_n),
          .prg_valid(prg_valid[slot_g]),
          .prg_desc(prg_desc[slot_g*PRG_W+:PRG_W]),
          .prg_ready(prg_ready[slot_g]),
          .prg_done(prg_done[slot_g]),
          .prg_fail(prg_fail[slot_g]),
          .hazard_clear(hazard_clear[slot_g]),
          .slot_busy(slot_busy[slot_g]),
          .slot_running(slot_running[slot_g]),
          .slot_reads_issued(slot_reads_issued[slot_g]),
          .slot_start(slot_start[slot_g]),
          .slot_desc(slot_desc[slot_g*PRG_W+:PRG_W]),
          .op_ready(slot_op_ready[slot_g]),
          .op_short(slot_op_short[slot_g]),
          .op_word(slot_op[slot_g*LOP_W+:LOP_W]),
          .op_grant(slot_grant[slot_g]),
          .fence_valid(fence_valid),
          .fence_slot(fence_slot),
          .fence_long_valid(fence_long_valid),
          .fence_long_slot(fence_long_slot),
          .raw_fence_issued(raw_fence_issued[slot_g]),
          .check_fail(check_fail[slot_g]),
          .tree_valid(tree_valid),
          .tree_slot(tree_slot),
          .tree_tag(tree_tag),
          .tree_value(tree_value),
          .rs_q_valid(rs_q_valid[slot_g]),
          .rs_q(rs_q[slot_g*32+:32]),
          .rs_z_written(rs_z_written[slot_g])
      );
    end
  endgenerate

  assign job_prg_ready = prg_ready[JOB_SLOTS-1:0];
  assign job_prg_done  = prg_done[JOB_SLOTS-1:0];
  assign job_prg_fail  = prg_fail[JOB_SLOTS-1:0];
  assign svc_prg_ready = prg_ready[SERVICE_SLOT];
  assign svc_prg_done  = prg_done[SERVICE_SLOT];
  assign svc_prg_fail  = prg_fail[SERVICE_SLOT];

  // redundant channel
  sjp_seq_redundant #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS)
  ) u_redundant (
      .clk(clk),
      .rst_n(rst_n),
      .slot_start(slot_start),
      .slot_desc(slot_desc),
      .slot_scrub(slot_scrub & ~slot_busy),
      .tree_valid(tree_valid),
      .tree_slot(tree_slot),
      .tree_tag(tree_tag),
      .tree_value(tree_value),
      .slot_inputs_read(rs_inputs_read),
      .slot_q_valid(rs_q_valid),
      .slot_q(rs_q),
      .slot_z_written(rs_z_written),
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

  // Program age: a slot orders itself after every slot still running when it
  // accepts. Of two accepts in one cycle the lower slot is the older.
  wire [SLOTS-1:0] accept = prg_valid & prg_ready;
  reg [SLOTS-1:0] seq_older[0:SLOTS-1];
  integer age_i;
  integer age_j;
  integer slot_i;
  integer other_i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (age_i = 0; age_i < SLOTS; age_i = age_i + 1) seq_older[age_i] <= {SLOTS{1'b0}};
    end else begin
      for (age_i = 0; age_i < SLOTS; age_i = age_i + 1) begin
        if (accept[age_i]) begin
          for (age_j = 0; age_j < SLOTS; age_j = age_j + 1) begin
            seq_older[age_i][age_j] <= (age_j != age_i) &&
                (slot_running[age_j] || (accept[age_j] && age_j < age_i));
          end
        end else begin
          seq_older[age_i] <= seq_older[age_i] & slot_running;
        end
      end
    end
  end

  // operand use of every slot's program
  reg [SLOTS-1:0] uses_x;
  reg [SLOTS-1:0] uses_y;
  reg [SLOTS-1:0] uses_x2;
  reg [SLOTS-1:0] uses_y2;
  reg [SLOTS-1:0] writes_z;
  reg [SLOTS*VEC_W-1:0] vec_x;
  reg [SLOTS*VEC_W-1:0] vec_y;
  reg [SLOTS*VEC_W-1:0] vec_z;
  reg [SLOTS*VEC_W-1:0] vec_x2;
  reg [SLOTS*VEC_W-1:0] vec_y2;
  // Only the kind, the operand sources and the vector ids take part.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PRG_W-1:0] use_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  integer use_i;
  always @(*) begin
    for (use_i = 0; use_i < SLOTS; use_i = use_i + 1) begin
      use_desc = slot_desc[use_i*PRG_W+:PRG_W];
      uses_x[use_i] = (use_desc[PRG_X_SRC+:2] == SRC_WRAM);
      uses_y[use_i] = (use_desc[PRG_Y_SRC+:2] == SRC_WRAM);
      uses_x2[use_i] = (use_desc[PRG_KIND+:2] == PRG_PRODUCT2);
      uses_y2[use_i] = (use_desc[PRG_KIND+:2] == PRG_PRODUCT2) &&
          (use_desc[PRG_Y2_SRC+:2] == SRC_WRAM);
      writes_z[use_i] = (use_desc[PRG_KIND+:2] != PRG_VERIFY);
      vec_x[use_i*VEC_W+:VEC_W] = use_desc[PRG_X+:VEC_W];
      vec_y[use_i*VEC_W+:VEC_W] = use_desc[PRG_Y+:VEC_W];
      vec_z[use_i*VEC_W+:VEC_W] = use_desc[PRG_Z+:VEC_W];
      vec_x2[use_i*VEC_W+:VEC_W] = use_desc[PRG_X2+:VEC_W];
      vec_y2[use_i*VEC_W+:VEC_W] = use_desc[PRG_Y2+:VEC_W];
    end
  end

  // hazards against older programs
  reg [SLOTS-1:0] hazard_found;
  reg [VEC_W-1:0] own_z;
  reg [VEC_W-1:0] other_z;
  reg own_reads_other_z;
  reg other_reads_own_z;
  reg other_reading;
  always @(*) begin
    hazard_found = {SLOTS{1'b0}};
    for (slot_i = 0; slot_i < SLOTS; slot_i = slot_i + 1) begin
      own_z = vec_z[slot_i*VEC_W+:VEC_W];
      for (other_i = 0; other_i < SLOTS; other_i = other_i + 1) begin
        other_z = vec_z[other_i*VEC_W+:VEC_W];
        other_reading = !(slot_reads_issued[other_i] && rs_inputs_read[other_i]);
        own_reads_other_z =
            (uses_x[slot_i] && vec_x[slot_i*VEC_W+:VEC_W] == other_z) ||
            (uses_y[slot_i] && vec_y[slot_i*VEC_W+:VEC_W] == other_z) ||
            (uses_x2[slot_i] && vec_x2[slot_i*VEC_W+:VEC_W] == other_z) ||
            (uses_y2[slot_i] && vec_y2[slot_i*VEC_W+:VEC_W] == other_z);
        other_reads_own_z =
            (uses_x[other_i] && vec_x[other_i*VEC_W+:VEC_W] == own_z) ||
            (uses_y[other_i] && vec_y[other_i*VEC_W+:VEC_W] == own_z) ||
            (uses_x2[other_i] && vec_x2[other_i*VEC_W+:VEC_W] == own_z) ||
            (uses_y2[other_i] && vec_y2[other_i*VEC_W+:VEC_W] == own_z);
        if (seq_older[slot_i][other_i] && slot_running[other_i]) begin
          // read after write
          if (writes_z[other_i] && own_reads_other_z) hazard_found[slot_i] = 1'b1;

          // write after write
          if (writes_z[slot_i] && writes_z[other_i] && own_z == other_z)
            hazard_found[slot_i] = 1'b1;

          // write after read
          if (writes_z[slot_i] && other_reading && other_reads_own_z) hazard_found[slot_i] = 1'b1;
        end
      end
    end
  end
  assign hazard_clear = ~hazard_found;

  // issue arbitration
  reg signed [CREDIT_W-1:0] seq_credit;
  wire [JOB_SLOTS-1:0] job_ready = slot_op_ready[JOB_SLOTS-1:0];
  wire any_job_ready = |job_ready;
  wire service_program_ready = slot_op_ready[SERVICE_SLOT];
  wire service_raw_ready = svc_op_valid && !slot_busy[SERVICE_SLOT];
  wire service_ready = service_program_ready || service_raw_ready;
  wire service_wins = service_ready && (seq_credit > 0 || !any_job_ready);
  wire service_charged = service_wins && any_job_ready;

  // Between the job slots a short elementwise step goes ahead of an extension
  // stream, so that its fence runs out while the stream keeps the lanes busy.
  // Otherwise the oldest program wins, which keeps the programs staggered so
  // that their barriers do not meet. Running programs always have an age
  // order, and the slot index keeps the grant one-hot if they had none.
  wire [JOB_SLOTS-1:0] job_short = job_ready & slot_op_short[JOB_SLOTS-1:0];
  wire [JOB_SLOTS-1:0] job_candidates = (|job_short) ? job_short : job_ready;
  reg [JOB_SLOTS-1:0] job_grant;
  integer grant_i;
  integer rival_i;
  always @(*) begin
    job_grant = job_candidates;
    for (grant_i = 0; grant_i < JOB_SLOTS; grant_i = grant_i + 1) begin
      for (rival_i = 0; rival_i < JOB_SLOTS; rival_i = rival_i + 1) begin
        if (rival_i != grant_i && job_candidates[rival_i] &&
            (seq_older[grant_i][rival_i] ||
             (!seq_older[rival_i][grant_i] && rival_i < grant_i)))
          job_grant[grant_i] = 1'b0;
      end
    end
  end

  always @(*) begin
    slot_grant = {SLOTS{1'b0}};
    if (service_wins) slot_grant[SERVICE_SLOT] = service_program_ready;
    else slot_grant[JOB_SLOTS-1:0] = job_grant;
  end
  assign svc_op_ready = service_wins && !service_program_ready;

  wire signed [CREDIT_W-1:0] credit_sum = seq_credit + CREDIT_GAIN -
      (service_charged ? CREDIT_COST : {CREDIT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_credit <= CREDIT_MAX;
    else seq_credit <= (credit_sum > CREDIT_MAX) ? CREDIT_MAX : credit_sum;
  end

  // Raw service operations always take the long fence, because key setup's
  // barriers also wait for tree, check and constant-register results.
  assign raw_fence_issued = {svc_op_ready && svc_op[LOP_FENCE], {JOB_SLOTS{1'b0}}};
  reg [LOP_W-1:0] raw_op;
  always @(*) begin
    raw_op = svc_op;
    raw_op[LOP_SLOT+:2] = SERVICE_ID;
    raw_op[LOP_FENCE_LONG] = 1'b1;
  end

  // issue register
  reg [LOP_W-1:0] granted_op;
  integer mux_i;
  always @(*) begin
    granted_op = raw_op;
    for (mux_i = 0; mux_i < SLOTS; mux_i = mux_i + 1) begin
      if (slot_grant[mux_i]) granted_op = slot_op[mux_i*LOP_W+:LOP_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
      op <= {LOP_W{1'b0}};
    end else begin
      op_valid <= (|slot_grant) || svc_op_ready;
      if ((|slot_grant) || svc_op_ready) op <= granted_op;
    end
  end

  // program engines take the short fences, key setup the long ones
  assign svc_fence = fence_long_valid && (fence_long_slot == SERVICE_ID);

endmodule
