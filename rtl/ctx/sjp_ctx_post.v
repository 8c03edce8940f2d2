// Completion posting of the context manager. Each context offers its
// finished head of order, and the contexts post in the order in which their
// heads became ready, which an age matrix over the contexts records. The
// posted entry is freed in the command queue in the same cycle.
module sjp_ctx_post (
    clk,
    rst_n,
    post_now,
    post_entry,
    entry_tag,
    entry_op,
    entry_status,
    pop_valid,
    pop_index,
    cpl_valid,
    cpl_ready,
    cpl_tag,
    cpl_ctx,
    cpl_op,
    cpl_status
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;
  parameter DEPTH = 16;
  parameter INDEX_W = 4;

  `include "sjp_params.vh"
  `include "sjp_defs.vh"

  input clk;
  input rst_n;

  // finished heads, per context c at [c*W +: W]
  input [CONTEXTS-1:0] post_now;
  input [CONTEXTS*INDEX_W-1:0] post_entry;

  // entry fields
  input [DEPTH*TAG_W-1:0] entry_tag;
  input [DEPTH*4-1:0] entry_op;
  input [DEPTH*3-1:0] entry_status;

  // entry freed
  output pop_valid;
  output [INDEX_W-1:0] pop_index;

  // completions to the host
  output reg cpl_valid;
  input cpl_ready;
  output reg [TAG_W-1:0] cpl_tag;
  output reg [CTX_W-1:0] cpl_ctx;
  output reg [3:0] cpl_op;
  output reg [2:0] cpl_status;

  reg [CONTEXTS-1:0] post_wait;
  // [c*CONTEXTS + d]: context c became ready to post before context d
  reg [CONTEXTS*CONTEXTS-1:0] post_age;

  // Posting choice: the context that has waited longest
  reg [CONTEXTS-1:0] post_first;
  reg post_found;
  reg [CTX_W-1:0] post_ctx;
  reg post_fire;
  reg [CONTEXTS-1:0] post_new;
  integer first_c;
  integer first_d;

  always @(*) begin
    for (first_c = 0; first_c < CONTEXTS; first_c = first_c + 1) begin
      post_first[first_c] = post_wait[first_c];
      for (first_d = 0; first_d < CONTEXTS; first_d = first_d + 1) begin
        if (first_d != first_c && post_wait[first_d] && post_age[first_d*CONTEXTS+first_c]) begin
          post_first[first_c] = 1'b0;
        end
      end
    end
    post_found = 1'b0;
    post_ctx   = {CTX_W{1'b0}};
    for (first_c = CONTEXTS - 1; first_c >= 0; first_c = first_c - 1) begin
      if (post_first[first_c]) begin
        post_found = 1'b1;
        post_ctx   = first_c[CTX_W-1:0];
      end
    end
    post_fire = post_found && (!cpl_valid || cpl_ready);
    post_new  = post_now & ~post_wait;
  end

  assign pop_valid = post_fire;
  assign pop_index = post_entry[post_ctx*INDEX_W+:INDEX_W];

  // Waiting contexts and their age order
  reg [CONTEXTS-1:0] post_wait_next;
  reg [CONTEXTS*CONTEXTS-1:0] post_age_next;
  integer age_c;
  integer age_d;

  always @(*) begin
    post_wait_next = post_wait;
    post_age_next  = post_age;
    for (age_c = 0; age_c < CONTEXTS; age_c = age_c + 1) begin
      if (post_new[age_c]) begin
        post_wait_next[age_c] = 1'b1;
      end else if (post_fire && post_ctx == age_c[CTX_W-1:0]) begin
        post_wait_next[age_c] = 1'b0;
      end
      for (age_d = 0; age_d < CONTEXTS; age_d = age_d + 1) begin
        if (age_d != age_c) begin
          if (post_new[age_c] && post_new[age_d]) begin
            post_age_next[age_c*CONTEXTS+age_d] = (age_c < age_d);
          end else if (post_new[age_c]) begin
            post_age_next[age_c*CONTEXTS+age_d] = 1'b0;
          end else if (post_new[age_d]) begin
            post_age_next[age_c*CONTEXTS+age_d] = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid  <= 1'b0;
      cpl_tag    <= {TAG_W{1'b0}};
      cpl_ctx    <= {CTX_W{1'b0}};
      cpl_op     <= 4'd0;
      cpl_status <= 3'd0;
      post_wait  <= {CONTEXTS{1'b0}};
      post_age   <= {CONTEXTS * CONTEXTS{1'b0}};
    end else begin
      if (cpl_valid && cpl_ready) begin
        cpl_valid <= 1'b0;
      end
      if (post_fire) begin
        cpl_valid  <= 1'b1;
        cpl_tag    <= entry_tag[pop_index*TAG_W+:TAG_W];
        cpl_ctx    <= post_ctx;
        cpl_op     <= entry_op[pop_index*4+:4];
        cpl_status <= entry_status[pop_index*3+:3];
      end
      post_wait <= post_wait_next;
      post_age  <= post_age_next;
    end
  end

endmodule
