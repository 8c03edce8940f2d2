// Check units of the four slots. Each compares the canonical results that
// the lanes deliver against the bus value of the operation, or against the
// first value seen since its last clear, and keeps a sticky failure flag.
module sjp_lane_check #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    clk,
    rst_n,
    check_valid_s12,
    check_slot_s12,
    check_clear_s12,
    check_same_s12,
    check_bus_s12,
    check_deliver_s12,
    check_values_s12,
    check_fail
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD = 32;

  input clk;
  input rst_n;
  input check_valid_s12;
  input [1:0] check_slot_s12;
  input check_clear_s12;
  input check_same_s12;
  input [WORD-1:0] check_bus_s12;
  input [LANES-1:0] check_deliver_s12;
  input [LANES*WORD-1:0] check_values_s12;
  output reg [SLOTS-1:0] check_fail;

  // compare the lanes of one operation
  reg [WORD-1:0] check_first;
  reg check_any;
  reg check_all_equal;
  reg check_bus_differs;
  reg check_above_bus;

  always @(*) begin : check_compare
    integer lane;
    check_first = {WORD{1'b0}};
    check_any   = 1'b0;
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      if (check_deliver_s12[lane]) begin
        check_first = check_values_s12[lane*WORD+:WORD];
        check_any   = 1'b1;
      end
    end

    check_all_equal   = 1'b1;
    check_bus_differs = 1'b0;
    check_above_bus   = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (check_deliver_s12[lane]) begin
        if (check_values_s12[lane*WORD+:WORD] != check_first) check_all_equal = 1'b0;
        if (check_values_s12[lane*WORD+:WORD] != check_bus_s12) check_bus_differs = 1'b1;
        if (check_values_s12[lane*WORD+:WORD] > check_bus_s12) check_above_bus = 1'b1;
      end
    end
  end

  reg check_valid_s13;
  reg [1:0] check_slot_s13;
  reg check_clear_s13;
  reg check_same_s13;
  reg check_any_s13;
  reg check_all_equal_s13;
  reg check_bus_differs_s13;
  reg check_above_bus_s13;
  reg [WORD-1:0] check_first_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_s13 <= 1'b0;
      check_slot_s13 <= 2'd0;
      check_clear_s13 <= 1'b0;
      check_same_s13 <= 1'b0;
      check_any_s13 <= 1'b0;
      check_all_equal_s13 <= 1'b0;
      check_bus_differs_s13 <= 1'b0;
      check_above_bus_s13 <= 1'b0;
      check_first_s13 <= {WORD{1'b0}};
    end else begin
      check_valid_s13 <= check_valid_s12;
      check_slot_s13 <= check_slot_s12;
      check_clear_s13 <= check_clear_s12;
      check_same_s13 <= check_same_s12;
      check_any_s13 <= check_any;
      check_all_equal_s13 <= check_all_equal;
      check_bus_differs_s13 <= check_bus_differs;
      check_above_bus_s13 <= check_above_bus;
      check_first_s13 <= check_first;
    end
  end

  // slot state
  reg [WORD-1:0] check_reference[0:SLOTS-1];
  reg [SLOTS-1:0] check_reference_valid;

  wire check_held = check_reference_valid[check_slot_s13] && !check_clear_s13;
  wire check_reference_differs = check_held && (check_reference[check_slot_s13] != check_first_s13);
  wire check_same_fails = !check_all_equal_s13 || check_above_bus_s13 || check_reference_differs;
  wire check_mismatch = check_any_s13 &&
      (check_same_s13 ? check_same_fails : check_bus_differs_s13);

  always @(posedge clk or negedge rst_n) begin : check_state
    integer slot;
    if (!rst_n) begin
      check_fail <= {SLOTS{1'b0}};
      check_reference_valid <= {SLOTS{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) check_reference[slot] <= {WORD{1'b0}};
    end else if (check_valid_s13) begin
      if (check_clear_s13) begin
        check_fail[check_slot_s13] <= check_mismatch;
      end else if (check_mismatch) begin
        check_fail[check_slot_s13] <= 1'b1;
      end

      if (check_same_s13 && check_any_s13 && !check_held) begin
        check_reference[check_slot_s13] <= check_first_s13;
        check_reference_valid[check_slot_s13] <= 1'b1;
      end else if (check_clear_s13) begin
        check_reference_valid[check_slot_s13] <= 1'b0;
      end
    end
  end

endmodule
