// Fixed delay line of the lane array's side pipelines
module sjp_lane_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 1,
    parameter RESET = 1
) (
    clk,
    rst_n,
    delay_in,
    delay_out
);

  input clk;
  /* verilator lint_off UNUSEDSIGNAL */
  // a datapath delay line has no reset
  input rst_n;
  /* verilator lint_on UNUSEDSIGNAL */
  input [WIDTH-1:0] delay_in;
  output [WIDTH-1:0] delay_out;

  reg [WIDTH-1:0] delay_stage[1:DEPTH];

  generate
    if (RESET) begin : g_reset
      always @(posedge clk or negedge rst_n) begin : delay_shift
        integer stage;
        if (!rst_n) begin
          for (stage = 1; stage <= DEPTH; stage = stage + 1) delay_stage[stage] <= {WIDTH{1'b0}};
        end else begin
          delay_stage[1] <= delay_in;
          for (stage = 2; stage <= DEPTH; stage = stage + 1)
          delay_stage[stage] <= delay_stage[stage-1];
        end
      end
    end else begin : g_no_reset
      always @(posedge clk) begin : delay_shift
        integer stage;
        delay_stage[1] <= delay_in;
        for (stage = 2; stage <= DEPTH; stage = stage + 1)
        delay_stage[stage] <= delay_stage[stage-1];
      end
    end
  endgenerate

  assign delay_out = delay_stage[DEPTH];

endmodule
