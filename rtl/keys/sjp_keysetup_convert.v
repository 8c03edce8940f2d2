// Conversion list of a key load. We hand the forward converter one key store
// operand at a time in a fixed order (N and R2, and for a private key p, q
// after N and the other private fields after R2) and keep a done bit per entry.
// The private entries wait until their fields are fetched and checked, and
// the constant 2^(S/2) waits for its working vector to be released.
module sjp_keysetup_convert (
    clk,
    rst_n,
    cv_start,
    cv_private,
    cv_primes_ready,
    cv_t_release,
    cv_halt,
    cv_entry,
    cv_cmp,
    cv_done,
    cv_invalid,
    cv_quiet,
    fc_req_valid,
    fc_req_ready,
    fc_done,
    fc_below
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  `include "sjp_setup.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input cv_start;
  input cv_private;
  input cv_primes_ready;
  input cv_t_release;
  input cv_halt;
  output reg [2:0] cv_entry;
  input cv_cmp;
  output reg [ENTRIES-1:0] cv_done;
  output reg cv_invalid;
  output cv_quiet;

  output reg fc_req_valid;
  input fc_req_ready;
  input fc_done;
  input fc_below;

  reg active;
  reg pending;
  reg pending_cmp;

  wire fc_accept = fc_req_valid && fc_req_ready;
  wire entry_private = (cv_entry == ENTRY_P) || (cv_entry == ENTRY_Q) ||
      (cv_entry >= ENTRY_R2P && cv_entry <= ENTRY_QINV);
  wire entry_allowed = (cv_entry == ENTRY_T) ? cv_t_release : !entry_private || cv_primes_ready;
  wire list_end = cv_private ? (cv_entry == ENTRY_T) : (cv_entry == ENTRY_R2);
  wire [2:0] entry_next = (!cv_private && cv_entry == ENTRY_N) ? ENTRY_R2 : cv_entry + 3'd1;

  assign cv_quiet = !fc_req_valid && !pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      pending <= 1'b0;
      pending_cmp <= 1'b0;
      cv_entry <= ENTRY_N;
      cv_done <= {ENTRIES{1'b0}};
      cv_invalid <= 1'b0;
      fc_req_valid <= 1'b0;
    end else begin
      if (cv_start) begin
        active <= 1'b1;
        cv_entry <= ENTRY_N;
        cv_done <= {ENTRIES{1'b0}};
        cv_invalid <= 1'b0;
      end else if (cv_halt) begin
        // done bits of an earlier load must not satisfy the next one's waits
        active  <= 1'b0;
        cv_done <= {ENTRIES{1'b0}};
      end else if (active && !pending && !fc_req_valid && entry_allowed) begin
        fc_req_valid <= 1'b1;
      end

      // one conversion in flight, its request held until accepted
      if (fc_accept) begin
        fc_req_valid <= 1'b0;
        pending <= 1'b1;
        pending_cmp <= cv_cmp;
      end
      if (fc_done && pending) begin
        pending <= 1'b0;
        cv_done[cv_entry] <= 1'b1;
        if (pending_cmp && !fc_below) cv_invalid <= 1'b1;
        if (list_end) active <= 1'b0;
        else cv_entry <= entry_next;
      end
    end
  end

endmodule
