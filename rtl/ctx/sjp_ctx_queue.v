// Command entries of every context, with their push order.
// Entries are allocated lowest-free-first and freed by index, so a context's
// commands are scattered over the array. An age matrix records which of two
// entries was pushed first, and from it we derive for every entry the set of
// older entries of the same context, which the context manager uses for all
// of its ordering rules.
module sjp_ctx_queue (
    clk,
    rst_n,
    push_valid,
    push_ready,
    push_index,
    push_ctx,
    push_op,
    push_tag,
    push_src,
    push_dst,
    pop_valid,
    pop_index,
    entry_valid,
    entry_ctx,
    entry_op,
    entry_tag,
    entry_src,
    entry_dst,
    older_any,
    older_same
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

  // push
  input push_valid;
  output push_ready;
  output [INDEX_W-1:0] push_index;
  input [CTX_W-1:0] push_ctx;
  input [3:0] push_op;
  input [TAG_W-1:0] push_tag;
  input [ADDR_W-1:0] push_src;
  input [ADDR_W-1:0] push_dst;

  // free
  input pop_valid;
  input [INDEX_W-1:0] pop_index;

  // entry contents
  output [DEPTH-1:0] entry_valid;
  output [DEPTH*CTX_W-1:0] entry_ctx;
  output [DEPTH*4-1:0] entry_op;
  output [DEPTH*TAG_W-1:0] entry_tag;
  output [DEPTH*ADDR_W-1:0] entry_src;
  output [DEPTH*ADDR_W-1:0] entry_dst;

  // [i*DEPTH + j]: entry j is valid and was pushed before entry i
  output [DEPTH*DEPTH-1:0] older_any;
  // the same, restricted to entries of entry i's context
  output [DEPTH*DEPTH-1:0] older_same;

  reg     [       DEPTH-1:0] queue_valid;
  reg     [ DEPTH*CTX_W-1:0] queue_ctx;
  reg     [     DEPTH*4-1:0] queue_op;
  reg     [ DEPTH*TAG_W-1:0] queue_tag;
  reg     [DEPTH*ADDR_W-1:0] queue_src;
  reg     [DEPTH*ADDR_W-1:0] queue_dst;
  // [i*DEPTH + j]: entry i was pushed before entry j
  reg     [ DEPTH*DEPTH-1:0] queue_age;

  reg     [     INDEX_W-1:0] free_index;
  reg                        free_found;
  wire                       push_fire;

  integer                    i;

  // lowest free entry
  always @(*) begin
    free_index = {INDEX_W{1'b0}};
    free_found = 1'b0;
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      if (!queue_valid[i]) begin
        free_index = i[INDEX_W-1:0];
        free_found = 1'b1;
      end
    end
  end

  assign push_ready = free_found;
  assign push_index = free_index;
  assign push_fire  = push_valid && free_found;

  // valid bits and age matrix
  reg [DEPTH*DEPTH-1:0] age_next;
  integer age_i;
  integer age_j;

  always @(*) begin
    age_next = queue_age;
    for (age_i = 0; age_i < DEPTH; age_i = age_i + 1) begin
      for (age_j = 0; age_j < DEPTH; age_j = age_j + 1) begin
        if (push_fire && age_i[INDEX_W-1:0] == free_index) begin
          age_next[age_i*DEPTH+age_j] = 1'b0;
        end else if (push_fire && age_j[INDEX_W-1:0] == free_index) begin
          age_next[age_i*DEPTH+age_j] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid <= {DEPTH{1'b0}};
      queue_ctx   <= {DEPTH * CTX_W{1'b0}};
      queue_op    <= {DEPTH * 4{1'b0}};
      queue_age   <= {DEPTH * DEPTH{1'b0}};
    end else begin
      if (pop_valid) begin
        queue_valid[pop_index] <= 1'b0;
      end
      if (push_fire) begin
        queue_valid[free_index] <= 1'b1;
        queue_ctx[free_index*CTX_W+:CTX_W] <= push_ctx;
        queue_op[free_index*4+:4] <= push_op;
      end
      queue_age <= age_next;
    end
  end

  // payload
  always @(posedge clk) begin
    if (push_fire) begin
      queue_tag[free_index*TAG_W+:TAG_W]   <= push_tag;
      queue_src[free_index*ADDR_W+:ADDR_W] <= push_src;
      queue_dst[free_index*ADDR_W+:ADDR_W] <= push_dst;
    end
  end

  assign entry_valid = queue_valid;
  assign entry_ctx   = queue_ctx;
  assign entry_op    = queue_op;
  assign entry_tag   = queue_tag;
  assign entry_src   = queue_src;
  assign entry_dst   = queue_dst;

  // older entries
  genvar row;
  genvar column;
  generate
    for (row = 0; row < DEPTH; row = row + 1) begin : g_row
      for (column = 0; column < DEPTH; column = column + 1) begin : g_column
        assign older_any[row*DEPTH+column] = queue_valid[column] && queue_age[column*DEPTH+row];
        assign older_same[row*DEPTH+column] = older_any[row*DEPTH+column] &&
            (queue_ctx[column*CTX_W+:CTX_W] == queue_ctx[row*CTX_W+:CTX_W]);
      end
    end
  endgenerate

endmodule
