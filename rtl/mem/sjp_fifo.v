// Small synchronous FIFO in flops. DEPTH must be a power of two.
module sjp_fifo #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096,
    parameter WIDTH = 8,
    parameter DEPTH = 16,
    parameter COUNT_W = 5
) (
    input wire clk,
    input wire rst_n,

    input  wire             push_valid,
    output wire             push_ready,
    input  wire [WIDTH-1:0] push_data,

    output wire             pop_valid,
    input  wire             pop_ready,
    output wire [WIDTH-1:0] pop_data,

    output wire [COUNT_W-1:0] count
);

  `include "sjp_params.vh"

  localparam POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg [WIDTH-1:0] fifo_data[0:DEPTH-1];
  reg [POINTER_W-1:0] fifo_write;
  reg [POINTER_W-1:0] fifo_read;
  reg [COUNT_W-1:0] fifo_count;

  wire fifo_push = push_valid && push_ready;
  wire fifo_pop = pop_valid && pop_ready;

  assign push_ready = (fifo_count != DEPTH[COUNT_W-1:0]);
  assign pop_valid  = (fifo_count != {COUNT_W{1'b0}});
  assign pop_data   = fifo_data[fifo_read];
  assign count      = fifo_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write <= {POINTER_W{1'b0}};
      fifo_read  <= {POINTER_W{1'b0}};
      fifo_count <= {COUNT_W{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_write <= fifo_write + 1'b1;
      end
      if (fifo_pop) begin
        fifo_read <= fifo_read + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_count <= fifo_count + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count <= fifo_count - 1'b1;
      end
    end
  end

  // storage
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_data[fifo_write] <= push_data;
    end
  end

endmodule
