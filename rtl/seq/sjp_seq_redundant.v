// Redundant channel of the sequencer, modulo 2^32, and the redundant store.
//
// Each slot runs a short script per product: read x_r, y_r (and x2_r, y2_r for
// PRODUCT2) and the modulus, form h_r = x_r*y_r (+ x2_r*y2_r), wait for s_r
// from the adder tree, form z_r = h_r*Minv_r + s_r*N_r and store it, wait for
// sigma, and form q = sigma - z_r*Mpinv_r for the left result. A VERIFY
// program has no script. The four slots share one read port, one write port
// and one two-stage multiply-add, which they take in fixed priority. Key
// setup's copy requests use both ports only in cycles the slots leave free.
module sjp_seq_redundant (
    clk,
    rst_n,
    slot_start,
    slot_desc,
    slot_scrub,
    tree_valid,
    tree_slot,
    tree_tag,
    tree_value,
    slot_inputs_read,
    slot_q_valid,
    slot_q,
    slot_z_written,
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
  `include "sjp_tables.vh"

  input clk;
  input rst_n;

  input [SLOTS-1:0] slot_start;
  input [SLOTS*PRG_W-1:0] slot_desc;
  input [SLOTS-1:0] slot_scrub;

  input tree_valid;
  input [1:0] tree_slot;
  input tree_tag;
  input [31:0] tree_value;

  output [SLOTS-1:0] slot_inputs_read;
  output [SLOTS-1:0] slot_q_valid;
  output [SLOTS*32-1:0] slot_q;
  output [SLOTS-1:0] slot_z_written;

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

  // script states
  localparam [3:0] R_IDLE = 4'd0;
  localparam [3:0] R_READ_X = 4'd1;
  localparam [3:0] R_READ_Y = 4'd2;
  localparam [3:0] R_READ_N = 4'd3;
  localparam [3:0] R_READ_WAIT = 4'd4;
  localparam [3:0] R_MUL_H = 4'd5;
  localparam [3:0] R_WAIT_S = 4'd6;
  localparam [3:0] R_MUL_M = 4'd7;
  localparam [3:0] R_MUL_Z = 4'd8;
  localparam [3:0] R_WRITE_Z = 4'd9;
  localparam [3:0] R_WAIT_SIGMA = 4'd10;
  localparam [3:0] R_MUL_Q = 4'd11;
  localparam [3:0] R_DONE = 4'd12;
  localparam [3:0] R_READ_X2 = 4'd13;
  localparam [3:0] R_READ_Y2 = 4'd14;
  localparam [3:0] R_MUL_H2 = 4'd15;

  // copy states
  localparam [1:0] COPY_IDLE = 2'd0;
  localparam [1:0] COPY_WAIT = 2'd1;
  localparam [1:0] COPY_HELD = 2'd2;

  // sized store addresses
  localparam [31:0] R_BANK_BASE_FULL = RS_BANK_BASE;
  localparam [31:0] R_SCALARS_FULL = BANK_SCALARS;
  localparam [31:0] R_GROUP_FULL = BS_GROUP;
  localparam [RS_W-1:0] R_BANK_BASE = R_BANK_BASE_FULL[RS_W-1:0];
  localparam [RS_W-1:0] R_SCALARS = R_SCALARS_FULL[RS_W-1:0];
  localparam [RS_W-1:0] R_GROUP = R_GROUP_FULL[RS_W-1:0];

  // read targets
  localparam [2:0] FIELD_X = 3'd0;
  localparam [2:0] FIELD_Y = 3'd1;
  localparam [2:0] FIELD_N = 3'd2;
  localparam [2:0] FIELD_X2 = 3'd3;
  localparam [2:0] FIELD_Y2 = 3'd4;

  // class scalars
  wire [31:0] class_minv[1:CLASSES];
  wire [31:0] class_neg_mpinv[1:CLASSES];
  genvar class_g;
  generate
    for (class_g = 1; class_g <= CLASSES; class_g = class_g + 1) begin : g_class
      if (SMALL_BUILD) begin : g_small
        assign class_minv[class_g] = sjp_class_word_small(class_g, 3'd5, 8'd0);
        assign class_neg_mpinv[class_g] = 32'd0 - sjp_class_word_small(class_g, 3'd5, 8'd1);
      end else begin : g_large
        assign class_minv[class_g] = sjp_class_word_large(class_g, 3'd5, 8'd0);
        assign class_neg_mpinv[class_g] = 32'd0 - sjp_class_word_large(class_g, 3'd5, 8'd1);
      end
    end
  endgenerate

  // redundant store
  wire rs_write_enable;
  wire [RS_W-1:0] rs_write_address;
  wire [31:0] rs_write_data;
  wire rs_read_enable;
  wire [RS_W-1:0] rs_read_address;
  wire [31:0] rs_read_data;

  sjp_ram_1r1w #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .DEPTH(RS_DEPTH),
      .WIDTH(32),
      .ADDRESS_BITS(RS_W)
  ) u_store (
      .clk(clk),
      .wr_en(rs_write_enable),
      .wr_addr(rs_write_address),
      .wr_data(rs_write_data),
      .rd_en(rs_read_enable),
      .rd_addr(rs_read_address),
      .rd_data(rs_read_data)
  );

  // shared resources
  wire [SLOTS-1:0] read_request;
  wire [SLOTS*RS_W-1:0] read_request_address;
  wire [SLOTS-1:0] mul_request;
  wire [SLOTS*96-1:0] mul_request_operands;
  wire [SLOTS-1:0] write_request;
  reg [SLOTS-1:0] read_grant;
  reg [SLOTS-1:0] mul_grant;
  reg [SLOTS-1:0] write_grant;

  always @(*) begin
    read_grant  = read_request & ~(read_request - 1'b1);
    mul_grant   = mul_request & ~(mul_request - 1'b1);
    write_grant = write_request & ~(write_request - 1'b1);
  end

  // read port
  reg [RS_W-1:0] read_address_mux;
  integer slot_i;
  integer pending_i;
  integer write_i;
  integer mul_i;
  reg [1:0] copy_state;
  reg [31:0] copy_data;
  wire copy_read_request = (copy_state == COPY_IDLE) && ks_rs_valid && ks_rs_copy;
  wire copy_read_grant = copy_read_request && (read_request == {SLOTS{1'b0}});
  always @(*) begin
    read_address_mux = ks_rs_src;
    for (slot_i = 0; slot_i < SLOTS; slot_i = slot_i + 1) begin
      if (read_grant[slot_i]) read_address_mux = read_request_address[slot_i*RS_W+:RS_W];
    end
  end
  assign rs_read_enable  = (|read_request) || copy_read_request;
  assign rs_read_address = read_address_mux;

  // read data returns two cycles after the grant
  reg [SLOTS-1:0] read_slot_s1;
  reg [2:0] read_field_s1;
  reg read_copy_s1;
  reg [SLOTS-1:0] read_pending_slot;
  reg [2:0] read_pending_field;
  reg read_pending_copy;
  wire [2:0] read_field_of[0:SLOTS-1];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot_s1 <= {SLOTS{1'b0}};
      read_field_s1 <= FIELD_X;
      read_copy_s1 <= 1'b0;
      read_pending_slot <= {SLOTS{1'b0}};
      read_pending_field <= FIELD_X;
      read_pending_copy <= 1'b0;
    end else begin
      read_slot_s1  <= read_grant;
      read_field_s1 <= FIELD_X;
      for (pending_i = 0; pending_i < SLOTS; pending_i = pending_i + 1) begin
        if (read_grant[pending_i]) read_field_s1 <= read_field_of[pending_i];
      end
      read_copy_s1 <= copy_read_grant;
      read_pending_slot <= read_slot_s1;
      read_pending_field <= read_field_s1;
      read_pending_copy <= read_copy_s1;
    end
  end

  // Copy for key setup: read the source word, hold it, then write it through
  // key setup's own write turn. Valid and both addresses hold until ready.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_state <= COPY_IDLE;
    end else begin
      case (copy_state)
        COPY_IDLE: if (copy_read_grant) copy_state <= COPY_WAIT;
        COPY_WAIT: if (read_pending_copy) copy_state <= COPY_HELD;
        COPY_HELD: if (ks_rs_ready) copy_state <= COPY_IDLE;
        default:   copy_state <= COPY_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (read_pending_copy) copy_data <= rs_read_data;
  end

  // write port: slot results first, then the converter, then key setup
  reg [RS_W-1:0] write_address_mux;
  reg [31:0] write_data_mux;
  wire [RS_W-1:0] slot_write_address[0:SLOTS-1];
  wire [SLOTS*32-1:0] slot_z_flat;
  always @(*) begin
    write_address_mux = {RS_W{1'b0}};
    write_data_mux = 32'd0;
    for (write_i = 0; write_i < SLOTS; write_i = write_i + 1) begin
      if (write_grant[write_i]) begin
        write_address_mux = slot_write_address[write_i];
        write_data_mux = slot_z_flat[write_i*32+:32];
      end
    end
    if (write_request == {SLOTS{1'b0}}) begin
      if (fc_rs_valid) begin
        write_address_mux = fc_rs_addr;
        write_data_mux = fc_rs_data;
      end else begin
        write_address_mux = ks_rs_addr;
        write_data_mux = ks_rs_copy ? copy_data : ks_rs_data;
      end
    end
  end
  wire ks_write_ready = !ks_rs_copy || (copy_state == COPY_HELD);
  assign fc_rs_ready = (write_request == {SLOTS{1'b0}});
  assign ks_rs_ready = (write_request == {SLOTS{1'b0}}) && !fc_rs_valid && ks_write_ready;
  assign rs_write_enable = (|write_request) || fc_rs_valid || (ks_rs_valid && ks_write_ready);
  assign rs_write_address = write_address_mux;
  assign rs_write_data = write_data_mux;

  // multiply-add, low word of a*b + c in two stages
  reg [95:0] mul_operands_mux;
  reg [SLOTS-1:0] mul_slot_s1;
  reg [31:0] mul_low_s1;
  reg [15:0] mul_cross_s1;
  reg [31:0] mul_addend_s1;
  reg [SLOTS-1:0] mul_slot_s2;
  reg [31:0] mul_result_s2;
  always @(*) begin
    mul_operands_mux = 96'd0;
    for (mul_i = 0; mul_i < SLOTS; mul_i = mul_i + 1) begin
      if (mul_grant[mul_i]) mul_operands_mux = mul_request_operands[mul_i*96+:96];
    end
  end
  wire [31:0] mul_a = mul_operands_mux[31:0];
  wire [31:0] mul_b = mul_operands_mux[63:32];
  wire [31:0] mul_c = mul_operands_mux[95:64];
  wire [15:0] mul_cross_high = mul_a[31:16] * mul_b[15:0];
  wire [15:0] mul_cross_low = mul_a[15:0] * mul_b[31:16];
  wire [15:0] mul_cross_sum = mul_cross_high + mul_cross_low;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_slot_s1 <= {SLOTS{1'b0}};
      mul_slot_s2 <= {SLOTS{1'b0}};
    end else begin
      mul_slot_s1 <= mul_grant;
      mul_slot_s2 <= mul_slot_s1;
    end
  end
  always @(posedge clk) begin
    mul_low_s1 <= mul_a[15:0] * mul_b[15:0];
    mul_cross_s1 <= mul_cross_sum;
    mul_addend_s1 <= mul_c;
    mul_result_s2 <= mul_addend_s1 + mul_low_s1 + {mul_cross_s1, 16'd0};
  end

  // slot scripts
  genvar slot_g;
  generate
    for (slot_g = 0; slot_g < SLOTS; slot_g = slot_g + 1) begin : g_slot
      reg [3:0] rc_state;
      reg [31:0] rc_x;
      reg [31:0] rc_y;
      reg [31:0] rc_x2;
      reg [31:0] rc_y2;
      reg [31:0] rc_n;
      reg [31:0] rc_h;
      reg [31:0] rc_s;
      reg [31:0] rc_sigma;
      reg [31:0] rc_z;
      reg [31:0] rc_q;
      reg rc_s_valid;
      reg rc_sigma_valid;
      reg rc_mul_wait;
      reg rc_z_written;
      reg rc_double;
      reg rc_read_x;
      reg rc_read_y;
      reg rc_read_y2;
      reg [RS_W-1:0] rc_address_x;
      reg [RS_W-1:0] rc_address_y;
      reg [RS_W-1:0] rc_address_x2;
      reg [RS_W-1:0] rc_address_y2;
      reg [RS_W-1:0] rc_address_n;
      reg [31:0] rc_minv;
      reg [31:0] rc_neg_mpinv;
      // The bank kinds are used through their scalar index only.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PRG_W-1:0] desc = slot_desc[slot_g*PRG_W+:PRG_W];
      wire [KIND_W-1:0] desc_y_kind = desc[PRG_Y_KIND+:KIND_W];
      wire [KIND_W-1:0] desc_y2_kind = desc[PRG_Y2_KIND+:KIND_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [1:0] desc_kind = desc[PRG_KIND+:2];
      wire [CLASS_W-1:0] desc_class = desc[PRG_CLASS+:CLASS_W];
      wire [BANK_W-1:0] desc_bank = desc[PRG_BANK+:BANK_W];
      wire [1:0] desc_mod = desc[PRG_MOD+:2];
      wire [1:0] desc_x_src = desc[PRG_X_SRC+:2];
      wire [1:0] desc_y_src = desc[PRG_Y_SRC+:2];
      wire [1:0] desc_y2_src = desc[PRG_Y2_SRC+:2];
      wire [VEC_W-1:0] desc_x = desc[PRG_X+:VEC_W];
      wire [VEC_W-1:0] desc_y = desc[PRG_Y+:VEC_W];
      wire [VEC_W-1:0] desc_z = desc[PRG_Z+:VEC_W];
      wire [VEC_W-1:0] desc_x2 = desc[PRG_X2+:VEC_W];
      wire [VEC_W-1:0] desc_y2 = desc[PRG_Y2+:VEC_W];

      // scalar addresses of the program's group, registered at the start
      wire [RS_W-1:0] group_base = R_BANK_BASE +
          {{(RS_W - BANK_W) {1'b0}}, desc_bank} * R_SCALARS +
          {{(RS_W - 2) {1'b0}}, desc_mod} * R_GROUP;
      wire [RS_W-1:0] y_scalar = group_base +
          {{(RS_W - KIND_W + 1) {1'b0}}, desc_y_kind[KIND_W-1:1]};
      wire [RS_W-1:0] y2_scalar = group_base +
          {{(RS_W - KIND_W + 1) {1'b0}}, desc_y2_kind[KIND_W-1:1]};
      wire [RS_W-1:0] start_address_x = (desc_x_src == SRC_WRAM) ?
          {{(RS_W - VEC_W) {1'b0}}, desc_x} : y_scalar;
      wire [RS_W-1:0] start_address_y = (desc_y_src == SRC_WRAM) ?
          {{(RS_W - VEC_W) {1'b0}}, desc_y} : y_scalar;
      wire [RS_W-1:0] start_address_y2 = (desc_y2_src == SRC_WRAM) ?
          {{(RS_W - VEC_W) {1'b0}}, desc_y2} : y2_scalar;

      wire [3:0] state = rc_state;
      assign slot_z_flat[slot_g*32+:32] = rc_z;
      wire reading_x = (state == R_READ_X) && rc_read_x;
      wire reading_y = (state == R_READ_Y) && rc_read_y;
      wire reading_x2 = (state == R_READ_X2);
      wire reading_y2 = (state == R_READ_Y2) && rc_read_y2;
      wire reading_n = (state == R_READ_N);
      wire mr_valid = tree_valid && (tree_slot == slot_g) && (tree_tag == TREE_TAG_MR);
      wire mul_done = (mul_slot_s2[slot_g]);
      wire read_done = read_pending_slot[slot_g];

      assign read_request[slot_g] = reading_x || reading_y || reading_x2 || reading_y2 || reading_n;
      assign read_request_address[slot_g*RS_W+:RS_W] =
          reading_x ? rc_address_x :
          reading_y ? rc_address_y :
          reading_x2 ? rc_address_x2 :
          reading_y2 ? rc_address_y2 : rc_address_n;
      assign read_field_of[slot_g] =
          reading_x ? FIELD_X :
          reading_y ? FIELD_Y :
          reading_x2 ? FIELD_X2 :
          reading_y2 ? FIELD_Y2 : FIELD_N;
      assign slot_write_address[slot_g] = {{(RS_W - VEC_W) {1'b0}}, desc_z};
      assign write_request[slot_g] = (state == R_WRITE_Z);

      assign mul_request[slot_g] = !rc_mul_wait &&
          ((state == R_MUL_H) || (state == R_MUL_H2) || (state == R_MUL_M) ||
           (state == R_MUL_Z) || (state == R_MUL_Q));
      assign mul_request_operands[slot_g*96+:96] =
          (state == R_MUL_H) ? {32'd0, rc_y, rc_x} :
          (state == R_MUL_H2) ? {rc_h, rc_y2, rc_x2} :
          (state == R_MUL_M) ? {32'd0, rc_minv, rc_h} :
          (state == R_MUL_Z) ? {rc_h, rc_n, rc_s} :
                               {rc_sigma, rc_neg_mpinv, rc_z};

      assign slot_inputs_read[slot_g] = (state != R_IDLE) && (state != R_READ_X) &&
          (state != R_READ_Y) && (state != R_READ_X2) && (state != R_READ_Y2) &&
          (state != R_READ_N) && (state != R_READ_WAIT);
      assign slot_q_valid[slot_g] = (state == R_DONE);
      assign slot_q[slot_g*32+:32] = rc_q;
      assign slot_z_written[slot_g] = rc_z_written;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rc_state <= R_IDLE;
          rc_s_valid <= 1'b0;
          rc_sigma_valid <= 1'b0;
          rc_mul_wait <= 1'b0;
          rc_z_written <= 1'b0;
          rc_double <= 1'b0;
          rc_read_x <= 1'b0;
          rc_read_y <= 1'b0;
          rc_read_y2 <= 1'b0;
          rc_address_x <= {RS_W{1'b0}};
          rc_address_y <= {RS_W{1'b0}};
          rc_address_x2 <= {RS_W{1'b0}};
          rc_address_y2 <= {RS_W{1'b0}};
          rc_address_n <= {RS_W{1'b0}};
          rc_minv <= 32'd0;
          rc_neg_mpinv <= 32'd0;
        end else begin
          // tree results, the first is s_r and the second sigma
          if (slot_start[slot_g]) begin
            rc_s_valid <= 1'b0;
            rc_sigma_valid <= 1'b0;
          end else if (mr_valid) begin
            if (!rc_s_valid) rc_s_valid <= 1'b1;
            else rc_sigma_valid <= 1'b1;
          end

          if (mul_grant[slot_g]) rc_mul_wait <= 1'b1;
          else if (mul_done) rc_mul_wait <= 1'b0;

          // VERIFY writes no word, so it counts as written from its start
          if (slot_start[slot_g]) rc_z_written <= (desc_kind == PRG_VERIFY);
          else if (write_grant[slot_g]) rc_z_written <= 1'b1;

          if (slot_start[slot_g]) begin
            rc_state <= (desc_kind == PRG_VERIFY) ? R_DONE : R_READ_X;
            rc_double <= (desc_kind == PRG_PRODUCT2);
            rc_read_x <= (desc_x_src != SRC_ONE);
            rc_read_y <= (desc_y_src != SRC_ONE);
            rc_read_y2 <= (desc_y2_src != SRC_ONE);
            rc_address_x <= start_address_x;
            rc_address_y <= start_address_y;
            rc_address_x2 <= {{(RS_W - VEC_W) {1'b0}}, desc_x2};
            rc_address_y2 <= start_address_y2;
            rc_address_n <= group_base;
            rc_minv <= class_minv[desc_class];
            rc_neg_mpinv <= class_neg_mpinv[desc_class];
          end else begin
            case (state)
              R_READ_X: if (!reading_x || read_grant[slot_g]) rc_state <= R_READ_Y;
              R_READ_Y:
              if (!reading_y || read_grant[slot_g]) rc_state <= rc_double ? R_READ_X2 : R_READ_N;
              R_READ_X2: if (read_grant[slot_g]) rc_state <= R_READ_Y2;
              R_READ_Y2: if (!reading_y2 || read_grant[slot_g]) rc_state <= R_READ_N;
              R_READ_N: if (read_grant[slot_g]) rc_state <= R_READ_WAIT;
              R_READ_WAIT: if (read_done && read_pending_field == FIELD_N) rc_state <= R_MUL_H;
              R_MUL_H: if (mul_done) rc_state <= rc_double ? R_MUL_H2 : R_WAIT_S;
              R_MUL_H2: if (mul_done) rc_state <= R_WAIT_S;
              R_WAIT_S: if (rc_s_valid) rc_state <= R_MUL_M;
              R_MUL_M: if (mul_done) rc_state <= R_MUL_Z;
              R_MUL_Z: if (mul_done) rc_state <= R_WRITE_Z;
              R_WRITE_Z: if (write_grant[slot_g]) rc_state <= R_WAIT_SIGMA;
              R_WAIT_SIGMA: if (rc_sigma_valid) rc_state <= R_MUL_Q;
              R_MUL_Q: if (mul_done) rc_state <= R_DONE;
              default: ;
            endcase
          end
        end
      end

      // script data
      always @(posedge clk) begin
        if (slot_start[slot_g]) begin
          rc_x  <= 32'd1;
          rc_y  <= 32'd1;
          rc_y2 <= 32'd1;
        end
        if (read_done && read_pending_field == FIELD_X) rc_x <= rs_read_data;
        if (read_done && read_pending_field == FIELD_Y) rc_y <= rs_read_data;
        if (read_done && read_pending_field == FIELD_X2) rc_x2 <= rs_read_data;
        if (read_done && read_pending_field == FIELD_Y2) rc_y2 <= rs_read_data;
        if (read_done && read_pending_field == FIELD_N) rc_n <= rs_read_data;
        if (mr_valid && !rc_s_valid) rc_s <= tree_value;
        if (mr_valid && rc_s_valid) rc_sigma <= tree_value;
        if (mul_done && state == R_MUL_H) rc_h <= mul_result_s2;
        if (mul_done && state == R_MUL_H2) rc_h <= mul_result_s2;
        if (mul_done && state == R_MUL_M) rc_h <= mul_result_s2;
        if (mul_done && state == R_MUL_Z) rc_z <= mul_result_s2;
        if (mul_done && state == R_MUL_Q) rc_q <= mul_result_s2;

        // the m_r words of a private product, cleared while the slot is held
        if (slot_scrub[slot_g]) begin
          rc_x <= 32'd0;
          rc_y <= 32'd0;
          rc_x2 <= 32'd0;
          rc_y2 <= 32'd0;
          rc_n <= 32'd0;
          rc_h <= 32'd0;
          rc_s <= 32'd0;
          rc_sigma <= 32'd0;
          rc_z <= 32'd0;
          rc_q <= 32'd0;
        end
      end
    end
  endgenerate

endmodule
