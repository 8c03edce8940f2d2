// Horner engine of one lane. Each step absorbs a 64-bit word into one
// channel's residue, acc = acc*2^64 + w mod 2^32 - c, using 2^64 = c^2 and
// 2^96 = c^3 so the loop never reduces fully. The loop takes four cycles, so
// four channels are interleaved one slot per cycle. Finished residues wait in
// two banks of four entries until the lane takes them.
module sjp_fwdconv_engine #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096,
    parameter LANE = 0
) (
    clk,
    rst_n,
    step_valid,
    step_first,
    step_last,
    step_bank,
    step_slot,
    step_row,
    step_base,
    step_word,
    step_class,
    entry_addr,
    engine_busy,
    engine_bank_busy,
    fc_wr_valid,
    fc_wr_addr,
    fc_wr_data,
    fc_wr_ready
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "sjp_tables.vh"

  localparam WORD = 32;
  localparam DWORD = 64;
  localparam C_W = 12;
  localparam SLOTS_PER_GROUP = 4;
  localparam ENTRIES = 2 * SLOTS_PER_GROUP;
  localparam TABLE = 1 << (ROW_W + 1);
  localparam HIGH_W = 6;

  input clk;
  input rst_n;
  input step_valid;
  input step_first;
  input step_last;
  input step_bank;
  input [1:0] step_slot;
  input [ROW_W-1:0] step_row;
  input step_base;
  input [DWORD-1:0] step_word;
  input [CLASS_W-1:0] step_class;
  input [ENTRIES*WADDR_W-1:0] entry_addr;
  output engine_busy;
  output [1:0] engine_bank_busy;
  output fc_wr_valid;
  output [WADDR_W-1:0] fc_wr_addr;
  output [WORD-1:0] fc_wr_data;
  input fc_wr_ready;

  // 2^32 - c fits c^3 after one fold because c^3 < 2^36
  function [WORD-1:0] cube_residue;
    input [C_W-1:0] c;
    reg [63:0] cube;
    reg [63:0] folded;
    begin
      cube   = {52'd0, c} * {52'd0, c} * {52'd0, c};
      folded = {32'd0, cube[63:32]} * {52'd0, c} + {32'd0, cube[31:0]};
      if (folded[32]) folded = folded - {32'd0, 32'hffff_ffff} + {52'd0, c} - 64'd1;
      cube_residue = folded[WORD-1:0];
    end
  endfunction

  // c of this lane's channel at (row, base), 0 past the last row
  function [C_W-1:0] channel_c;
    input integer row;
    input integer base;
    // Rows past the class can index beyond the table and are cut off below.
    /* verilator lint_off UNUSEDSIGNAL */
    integer index;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [8:0] table_index;
    begin
      index = 2 * (LANE + LANES * row) + base;
      table_index = index[8:0];
      channel_c = (row <= CLASSES) ? sjp_modulus_c(table_index) : {C_W{1'b0}};
    end
  endfunction

  // per slot constants of this lane, indexed by 2 * row + base
  wire [C_W-1:0] table_c[0:TABLE-1];
  wire [23:0] table_c2[0:TABLE-1];
  wire [WORD-1:0] table_c3[0:TABLE-1];
  genvar entry;
  generate
    for (entry = 0; entry < TABLE; entry = entry + 1) begin : gen_table
      localparam [C_W-1:0] C = channel_c(entry / 2, entry % 2);
      assign table_c[entry]  = C;
      assign table_c2[entry] = {12'd0, C} * {12'd0, C};
      assign table_c3[entry] = cube_residue(C);
    end
  endgenerate

  // input registers
  // We look the constants up ahead of the input register. The step fields of
  // every lane come from one register in the converter, so the products of s1
  // have to start from this lane's own flops to fit the cycle.
  wire [ROW_W:0] step_index = {step_row, step_base};

  reg in_valid;
  reg in_first;
  reg in_last;
  reg in_bank;
  reg [1:0] in_slot;
  reg [ROW_W-1:0] in_row;
  reg [C_W-1:0] in_c;
  reg [23:0] in_c2;
  reg [WORD-1:0] in_c3;
  reg [DWORD-1:0] in_word;
  reg [CLASS_W-1:0] in_class;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_valid <= 1'b0;
    else in_valid <= step_valid;
  end

  always @(posedge clk) begin
    in_first <= step_first;
    in_last  <= step_last;
    in_bank  <= step_bank;
    in_slot  <= step_slot;
    in_row   <= step_row;
    in_c     <= table_c[step_index];
    in_c2    <= table_c2[step_index];
    in_c3    <= table_c3[step_index];
    in_word  <= step_word;
    in_class <= step_class;
  end

  wire in_owned = (LANE == 0) ? ({1'b0, in_row} <= {1'b0, in_class}) :
      ({1'b0, in_row} < {1'b0, in_class});

  // loop stages
  reg loop_valid_s1;
  reg loop_last_s1;
  reg loop_owned_s1;
  reg loop_bank_s1;
  reg [1:0] loop_slot_s1;
  reg [C_W-1:0] loop_c_s1;
  reg [39:0] loop_low_product_s1;
  reg [39:0] loop_high_product_s1;
  reg [37:0] loop_top_product_s1;
  reg [43:0] loop_word_product_s1;
  reg [WORD-1:0] loop_word_low_s1;

  reg loop_valid_s2;
  reg loop_last_s2;
  reg loop_owned_s2;
  reg loop_bank_s2;
  reg [1:0] loop_slot_s2;
  reg [C_W-1:0] loop_c_s2;
  reg [56:0] loop_sum_s2;

  reg loop_valid_s3;
  reg loop_last_s3;
  reg loop_owned_s3;
  reg loop_bank_s3;
  reg [1:0] loop_slot_s3;
  reg [C_W-1:0] loop_c_s3;
  reg [36:0] loop_fold_product_s3;
  reg [WORD-1:0] loop_fold_low_s3;

  reg loop_valid_s4;
  reg loop_last_s4;
  reg loop_owned_s4;
  reg loop_bank_s4;
  reg [1:0] loop_slot_s4;
  reg [C_W-1:0] loop_c_s4;
  reg [HIGH_W-1:0] loop_acc_high;
  reg [WORD-1:0] loop_acc_low;

  // acc from four cycles back is this slot's own, except on a first word
  wire [HIGH_W-1:0] loop_high = in_first ? {HIGH_W{1'b0}} : loop_acc_high;
  wire [WORD-1:0] loop_low = in_first ? {WORD{1'b0}} : loop_acc_low;
  wire [37:0] loop_fold_s3 = {1'b0, loop_fold_product_s3} + {6'd0, loop_fold_low_s3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_valid_s1 <= 1'b0;
      loop_valid_s2 <= 1'b0;
      loop_valid_s3 <= 1'b0;
      loop_valid_s4 <= 1'b0;
    end else begin
      loop_valid_s1 <= in_valid;
      loop_valid_s2 <= loop_valid_s1;
      loop_valid_s3 <= loop_valid_s2;
      loop_valid_s4 <= loop_valid_s3;
    end
  end

  always @(posedge clk) begin
    // s1: products
    loop_last_s1 <= in_last;
    loop_owned_s1 <= in_owned;
    loop_bank_s1 <= in_bank;
    loop_slot_s1 <= in_slot;
    loop_c_s1 <= in_c;
    loop_low_product_s1 <= {24'd0, loop_low[15:0]} * {16'd0, in_c2};
    loop_high_product_s1 <= {24'd0, loop_low[31:16]} * {16'd0, in_c2};
    loop_top_product_s1 <= {32'd0, loop_high} * {6'd0, in_c3};
    loop_word_product_s1 <= {12'd0, in_word[63:32]} * {32'd0, in_c};
    loop_word_low_s1 <= in_word[31:0];

    // s2: sum
    loop_last_s2 <= loop_last_s1;
    loop_owned_s2 <= loop_owned_s1;
    loop_bank_s2 <= loop_bank_s1;
    loop_slot_s2 <= loop_slot_s1;
    loop_c_s2 <= loop_c_s1;
    loop_sum_s2 <= {17'd0, loop_low_product_s1} + {1'b0, loop_high_product_s1, 16'd0} +
        {19'd0, loop_top_product_s1} + {13'd0, loop_word_product_s1} + {25'd0, loop_word_low_s1};

    // s3: fold product
    loop_last_s3 <= loop_last_s2;
    loop_owned_s3 <= loop_owned_s2;
    loop_bank_s3 <= loop_bank_s2;
    loop_slot_s3 <= loop_slot_s2;
    loop_c_s3 <= loop_c_s2;
    loop_fold_product_s3 <= {12'd0, loop_sum_s2[56:32]} * {25'd0, loop_c_s2};
    loop_fold_low_s3 <= loop_sum_s2[31:0];

    // s4: fold sum
    loop_last_s4 <= loop_last_s3;
    loop_owned_s4 <= loop_owned_s3;
    loop_bank_s4 <= loop_bank_s3;
    loop_slot_s4 <= loop_slot_s3;
    loop_c_s4 <= loop_c_s3;
    loop_acc_high <= loop_fold_s3[37:32];
    loop_acc_low <= loop_fold_s3[31:0];
  end

  // final folds into a pseudo-residue
  reg out_valid_s5;
  reg [2:0] out_entry_s5;
  reg [C_W-1:0] out_c_s5;
  reg [32:0] out_fold_s5;
  reg out_valid_s6;
  reg [2:0] out_entry_s6;
  reg [WORD-1:0] out_value_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s5 <= 1'b0;
      out_valid_s6 <= 1'b0;
    end else begin
      out_valid_s5 <= loop_valid_s4 && loop_last_s4 && loop_owned_s4;
      out_valid_s6 <= out_valid_s5;
    end
  end

  always @(posedge clk) begin
    out_entry_s5 <= {loop_bank_s4, loop_slot_s4};
    out_c_s5 <= loop_c_s4;
    out_fold_s5 <= ({15'd0, loop_acc_high} * {9'd0, loop_c_s4}) + {1'b0, loop_acc_low};
    out_entry_s6 <= out_entry_s5;
    out_value_s6 <= out_fold_s5[32] ? out_fold_s5[31:0] + {{(WORD - C_W) {1'b0}}, out_c_s5} :
        out_fold_s5[31:0];
  end

  // result entries and the lane write
  reg [ENTRIES-1:0] entry_valid;
  reg [WORD-1:0] entry_data[0:ENTRIES-1];
  reg write_valid;
  reg [2:0] write_entry;
  wire write_accept = write_valid && fc_wr_ready;
  wire [ENTRIES-1:0] entry_waiting = entry_valid &
      ~(write_valid ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << write_entry) : {ENTRIES{1'b0}});

  function [2:0] lowest_entry;
    input [ENTRIES-1:0] valid;
    integer index;
    begin
      lowest_entry = 3'd0;
      for (index = ENTRIES - 1; index >= 0; index = index - 1)
      if (valid[index]) lowest_entry = index[2:0];
    end
  endfunction

  wire [2:0] write_next = lowest_entry(entry_waiting);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {ENTRIES{1'b0}};
      write_valid <= 1'b0;
      write_entry <= 3'd0;
    end else begin
      if (write_accept) entry_valid[write_entry] <= 1'b0;
      if (out_valid_s6) entry_valid[out_entry_s6] <= 1'b1;
      if (!write_valid || write_accept) begin
        write_valid <= (entry_waiting != {ENTRIES{1'b0}});
        write_entry <= write_next;
      end
    end
  end

  always @(posedge clk) if (out_valid_s6) entry_data[out_entry_s6] <= out_value_s6;

  assign fc_wr_valid = write_valid;
  assign fc_wr_addr = entry_addr[write_entry*WADDR_W+:WADDR_W];
  assign fc_wr_data = entry_data[write_entry];
  assign engine_bank_busy = {
    entry_valid[ENTRIES-1:SLOTS_PER_GROUP] != {SLOTS_PER_GROUP{1'b0}},
    entry_valid[SLOTS_PER_GROUP-1:0] != {SLOTS_PER_GROUP{1'b0}}
  };
  assign engine_busy = in_valid || loop_valid_s1 || loop_valid_s2 || loop_valid_s3 ||
      loop_valid_s4 || out_valid_s5 || out_valid_s6 || (entry_valid != {ENTRIES{1'b0}});

endmodule
