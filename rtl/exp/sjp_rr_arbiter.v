// Round-robin arbiter, the pointer moves past a grant once it is taken
module sjp_rr_arbiter (
    clk,
    rst_n,
    request,
    advance,
    grant,
    grant_valid,
    grant_index
);
  // The build parameters are kept for a uniform interface and not used here.
  /* verilator lint_off UNUSEDPARAM */
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  parameter REQUESTERS = 2;

  localparam INDEX_W = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1;
  localparam [REQUESTERS-1:0] ONE = 1;

  input clk;
  input rst_n;
  input [REQUESTERS-1:0] request;
  input advance;
  output [REQUESTERS-1:0] grant;
  output grant_valid;
  output reg [INDEX_W-1:0] grant_index;

  // requesters at or above the pointer
  reg  [REQUESTERS-1:0] arb_mask;

  wire [REQUESTERS-1:0] arb_masked = request & arb_mask;
  wire [REQUESTERS-1:0] arb_pick = (|arb_masked) ? arb_masked : request;
  wire [REQUESTERS-1:0] arb_after = (grant << 1) - ONE;

  assign grant = arb_pick & (~arb_pick + ONE);
  assign grant_valid = |request;

  // one-hot to index
  integer i;
  always @* begin
    grant_index = {INDEX_W{1'b0}};
    for (i = 0; i < REQUESTERS; i = i + 1) begin
      if (grant[i]) grant_index = grant_index | i[INDEX_W-1:0];
    end
  end

  // A grant of the top requester wraps the shift to zero, so the mask
  // becomes empty and the lowest requester is next.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) arb_mask <= {REQUESTERS{1'b1}};
    else if (advance && grant_valid) arb_mask <= ~arb_after;
  end

endmodule
