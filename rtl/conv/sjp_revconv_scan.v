// Modulus scan of the reverse converter. The words of N arrive from the key
// store in order, and the scan keeps the top nonzero word and the word below
// it. From them it forms the divisor of the quotient estimate, the top 16 bits
// of N plus one, and the bit position of their lowest bit. Below 2^15 the
// division is exact, so the divisor is N itself and the position is 0.
module sjp_revconv_scan #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    clk,
    rst_n,
    scn_start,
    scn_abort,
    scn_rsp_valid,
    scn_rsp_index,
    scn_rsp_all,
    scn_rsp_data,
    scn_reading,
    scn_busy,
    scn_done,
    scn_shift,
    scn_divisor
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DWORD = 64;
  localparam R_DEPTH = (K_MAX + 1) / 2;
  localparam R_ADDR_W = $clog2(R_DEPTH);
  localparam BIT_W = R_ADDR_W + 6;
  localparam TOP_BITS = 16;
  localparam D_W = TOP_BITS + 1;

  localparam [1:0] SC_IDLE = 2'd0;
  localparam [1:0] SC_READ = 2'd1;
  localparam [1:0] SC_NORMALIZE = 2'd2;
  localparam [1:0] SC_DONE = 2'd3;

  input clk;
  input rst_n;
  input scn_start;
  input scn_abort;
  input scn_rsp_valid;
  input [R_ADDR_W-1:0] scn_rsp_index;
  input scn_rsp_all;
  input [DWORD-1:0] scn_rsp_data;
  output scn_reading;
  output scn_busy;
  output scn_done;
  output reg [BIT_W-1:0] scn_shift;
  output reg [D_W-1:0] scn_divisor;

  reg [1:0] scan_state;
  reg [R_ADDR_W-1:0] scan_top_index;
  reg [DWORD-1:0] scan_top_word;
  reg [DWORD-1:0] scan_below_word;
  reg [DWORD-1:0] scan_previous;
  reg [1:0] scan_wait;
  wire scan_response = (scan_state == SC_READ) && scn_rsp_valid;

  assign scn_reading = (scan_state == SC_READ);
  assign scn_busy = (scan_state == SC_READ) || (scan_state == SC_NORMALIZE);
  assign scn_done = (scan_state == SC_DONE);

  // A response is registered with its zero test before it is kept, so the
  // 64-bit compare does not drive the enables of the kept words.
  reg scan_rsp_valid;
  reg scan_rsp_take;
  reg [R_ADDR_W-1:0] scan_rsp_index;
  reg [DWORD-1:0] scan_rsp_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_rsp_valid <= 1'b0;
      scan_rsp_take  <= 1'b0;
    end else begin
      scan_rsp_valid <= scan_response;
      scan_rsp_take  <= scan_response && (scn_rsp_data != {DWORD{1'b0}});
    end
  end

  always @(posedge clk) begin
    scan_rsp_index <= scn_rsp_index;
    scan_rsp_data  <= scn_rsp_data;
  end

  // leading zeros of a byte, 0 for a zero byte
  function [2:0] byte_zeros;
    input [7:0] value;
    integer bit_index;
    reg found;
    begin
      byte_zeros = 3'd0;
      found = 1'b0;
      for (bit_index = 7; bit_index >= 0; bit_index = bit_index - 1) begin
        if (!found && value[bit_index]) begin
          byte_zeros = 3'd7 - bit_index[2:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // leading zeros of a word from its bytes' flags and counts, 0 for zero
  function [5:0] leading_zeros;
    input [7:0] nonzero;
    input [23:0] zeros;
    integer byte_index;
    reg found;
    begin
      leading_zeros = 6'd0;
      found = 1'b0;
      for (byte_index = 7; byte_index >= 0; byte_index = byte_index - 1) begin
        if (!found && nonzero[byte_index]) begin
          leading_zeros = {3'd7 - byte_index[2:0], zeros[byte_index*3+:3]};
          found = 1'b1;
        end
      end
    end
  endfunction

  // bits [shift + width - 1 : shift] of the pair {high, low}
  function [TOP_BITS-1:0] top_window;
    input [DWORD-1:0] high;
    input [DWORD-1:0] low;
    input [5:0] shift;
    // Only a window of the shifted pair is kept.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [2*DWORD-1:0] pair;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      pair = {high, low} << shift;
      top_window = pair[2*DWORD-1-:TOP_BITS];
    end
  endfunction

  // The count of leading zeros (per byte, then for the word) and the top bit
  // index are registered every cycle and read a few cycles after the last
  // response, which keeps the priority encoders, the subtraction and the
  // shifter in separate stages.
  reg [7:0] scan_byte_nonzero;
  reg [23:0] scan_byte_zeros;
  reg [5:0] scan_lzc;
  reg [BIT_W-1:0] scan_msb;
  reg scan_large;
  wire [BIT_W-1:0] scan_msb_next = {scan_top_index, 6'b111111} - {{(BIT_W - 6) {1'b0}}, scan_lzc};
  integer scan_byte;
  always @(posedge clk) begin
    for (scan_byte = 0; scan_byte < 8; scan_byte = scan_byte + 1) begin
      scan_byte_nonzero[scan_byte] <= |scan_top_word[scan_byte*8+:8];
      scan_byte_zeros[scan_byte*3+:3] <= byte_zeros(scan_top_word[scan_byte*8+:8]);
    end
    scan_lzc   <= leading_zeros(scan_byte_nonzero, scan_byte_zeros);
    scan_msb   <= scan_msb_next;
    scan_large <= (scan_msb_next >= TOP_BITS - 1);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_state <= SC_IDLE;
      scan_top_index <= {R_ADDR_W{1'b0}};
      scan_top_word <= {DWORD{1'b0}};
      scan_below_word <= {DWORD{1'b0}};
      scan_previous <= {DWORD{1'b0}};
      scn_shift <= {BIT_W{1'b0}};
      scn_divisor <= {D_W{1'b0}};
      scan_wait <= 2'd0;
    end else begin
      if (scan_rsp_valid) scan_previous <= scan_rsp_data;
      if (scan_rsp_take) begin
        scan_top_index  <= scan_rsp_index;
        scan_top_word   <= scan_rsp_data;
        scan_below_word <= scan_previous;
      end
      case (scan_state)
        SC_IDLE: begin
          if (scn_start) scan_state <= SC_READ;
        end
        SC_READ: begin
          if (scn_abort) scan_state <= SC_IDLE;
          else if (scn_rsp_all) scan_state <= SC_NORMALIZE;
          scan_wait <= 2'd0;
        end
        SC_NORMALIZE: begin
          // The last response is kept one cycle after the count is complete,
          // its byte counts, count and top bit index two, three and four
          // cycles after.
          scan_wait <= scan_wait + 2'd1;
          if (scan_wait == 2'd3) begin
            if (scan_large) begin
              scn_shift   <= scan_msb - (TOP_BITS - 1);
              scn_divisor <= {1'b0, top_window(scan_top_word, scan_below_word, scan_lzc)} + 1'b1;
            end else begin
              scn_shift   <= {BIT_W{1'b0}};
              scn_divisor <= {1'b0, scan_top_word[TOP_BITS-1:0]};
            end
            scan_state <= SC_DONE;
          end
        end
        default: begin
          if (scn_abort || scn_start) scan_state <= SC_IDLE;
          if (scn_start) scan_state <= SC_READ;
        end
      endcase
      // A start comes only while the scan is idle or done, and it is a
      // register, so it clears the kept words without a state decode.
      if (scn_start) begin
        scan_top_index  <= {R_ADDR_W{1'b0}};
        scan_top_word   <= {DWORD{1'b0}};
        scan_below_word <= {DWORD{1'b0}};
        scan_previous   <= {DWORD{1'b0}};
      end
    end
  end

endmodule
