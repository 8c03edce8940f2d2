// Reset synchronizer: asserted asynchronously, released after two clock edges.
module sjp_reset_sync #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  `include "sjp_params.vh"

  // The last stage drives the asynchronous resets of the block, which is the
  // purpose of this cell.
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] sync_stage;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_stage <= 2'b00;
    end else begin
      sync_stage <= {sync_stage[0], 1'b1};
    end
  end

  assign rst_sync_n = sync_stage[1];

endmodule
