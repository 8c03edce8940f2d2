// Forward converter: reads an operand of S/64 words from the AXI master or
// the key store into the operand buffer, optionally compares it with a number
// in the key store, and then streams it most significant word first through
// one Horner engine per lane. Channels go in groups of four slots, ordered
// (row 0 left, row 0 right, row 1 left, ...), and a group starts only when the
// result bank it will fill is empty in every lane. The two request ports are
// served round-robin, one conversion at a time. A key store operand can be
// cleared as it is read, each read followed by a write of zero to its word.
module sjp_fwdconv #(
    parameter LANES = 32,
    parameter CONTEXTS = 16,
    parameter MAX_BITS = 4096
) (
    clk,
    rst_n,
    fc_req_valid,
    fc_req_src_ks,
    fc_req_src,
    fc_req_words,
    fc_req_class,
    fc_req_vec,
    fc_req_rs,
    fc_req_cmp,
    fc_req_cmp_addr,
    fc_req_clear,
    fc_req_ready,
    fc_done,
    fc_below,
    fc_bus_error,
    fc_rd_req_valid,
    fc_rd_req_addr,
    fc_rd_req_words,
    fc_rd_req_ready,
    fc_rd_data_valid,
    fc_rd_data,
    fc_rd_data_last,
    fc_rd_data_error,
    fc_rd_data_ready,
    fc_ks_req_valid,
    fc_ks_req_write,
    fc_ks_req_addr,
    fc_ks_req_wdata,
    fc_ks_req_ready,
    fc_ks_rsp_valid,
    fc_ks_rsp_data,
    fc_wr_valid,
    fc_wr_addr,
    fc_wr_data,
    fc_wr_ready,
    fc_rs_valid,
    fc_rs_addr,
    fc_rs_data,
    fc_rs_ready
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, most of them belong to other units
  `include "sjp_params.vh"
  `include "sjp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD = 32;
  localparam DWORD = 64;
  localparam PORTS = 2;
  localparam SLOTS_PER_GROUP = 4;
  localparam ENTRIES = 2 * SLOTS_PER_GROUP;
  localparam B_ADDR_W = $clog2(OPERAND_WORDS);
  localparam GROUP_W = 3;
  localparam FLUSH_CYCLES = 12;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FILL = 3'd1;
  localparam [2:0] ST_COMPARE = 3'd2;
  localparam [2:0] ST_CONVERT = 3'd3;
  localparam [2:0] ST_FLUSH = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  input clk;
  input rst_n;
  input [PORTS-1:0] fc_req_valid;
  input [PORTS-1:0] fc_req_src_ks;
  input [PORTS*ADDR_W-1:0] fc_req_src;
  input [PORTS*WORDS_W-1:0] fc_req_words;
  input [PORTS*CLASS_W-1:0] fc_req_class;
  input [PORTS*VEC_W-1:0] fc_req_vec;
  input [PORTS*RS_W-1:0] fc_req_rs;
  input [PORTS-1:0] fc_req_cmp;
  input [PORTS*KS_ADDR_W-1:0] fc_req_cmp_addr;
  input [PORTS-1:0] fc_req_clear;
  output [PORTS-1:0] fc_req_ready;
  output reg [PORTS-1:0] fc_done;
  output reg [PORTS-1:0] fc_below;
  output reg [PORTS-1:0] fc_bus_error;
  output fc_rd_req_valid;
  output [ADDR_W-1:0] fc_rd_req_addr;
  output [WORDS_W:0] fc_rd_req_words;
  input fc_rd_req_ready;
  input fc_rd_data_valid;
  input [DWORD-1:0] fc_rd_data;
  // The beat count ends the fill; last is checked by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input fc_rd_data_last;
  /* verilator lint_on UNUSEDSIGNAL */
  input fc_rd_data_error;
  output fc_rd_data_ready;
  output fc_ks_req_valid;
  output fc_ks_req_write;
  output [KS_ADDR_W-1:0] fc_ks_req_addr;
  output [DWORD-1:0] fc_ks_req_wdata;
  input fc_ks_req_ready;
  input fc_ks_rsp_valid;
  input [DWORD-1:0] fc_ks_rsp_data;
  output [LANES-1:0] fc_wr_valid;
  output [LANES*WADDR_W-1:0] fc_wr_addr;
  output [LANES*WORD-1:0] fc_wr_data;
  input [LANES-1:0] fc_wr_ready;
  output reg fc_rs_valid;
  output reg [RS_W-1:0] fc_rs_addr;
  output reg [WORD-1:0] fc_rs_data;
  input fc_rs_ready;

  reg [2:0] fc_state;
  reg fc_port;
  reg fc_priority;
  reg fc_src_ks;
  reg [ADDR_W-1:0] fc_src;
  reg [WORDS_W-1:0] fc_words;
  reg [CLASS_W-1:0] fc_class;
  reg [WADDR_W-1:0] fc_vec_base;
  reg fc_cmp;
  reg [KS_ADDR_W-1:0] fc_cmp_addr;
  reg fc_clear;
  reg fc_clear_pending;
  reg [KS_ADDR_W-1:0] fc_clear_addr;
  reg fc_error;
  reg fc_less;
  reg fc_rd_requested;
  reg [WORDS_W:0] fc_fill_count;
  reg [WORDS_W:0] fc_ks_issued;
  reg [WORDS_W:0] fc_ks_received;

  // arbitration, one conversion at a time
  wire fc_pick = (fc_req_valid == 2'b11) ? fc_priority : fc_req_valid[1];
  assign fc_req_ready = (fc_state == ST_IDLE) ? (fc_pick ? 2'b10 : 2'b01) & fc_req_valid : 2'b00;
  wire fc_accept = (fc_state == ST_IDLE) && (fc_req_valid != 2'b00);
  wire [VEC_W-1:0] fc_pick_vec = fc_req_vec[fc_pick*VEC_W+:VEC_W];
  wire [WADDR_W-1:0] fc_pick_vec_base = {{(WADDR_W - VEC_W) {1'b0}}, fc_pick_vec} *
      VEC_WORDS[WADDR_W-1:0];

  // operand sources
  wire fc_filling_axi = (fc_state == ST_FILL) && !fc_src_ks;
  wire fc_filling_ks = (fc_state == ST_FILL) && fc_src_ks;
  assign fc_rd_req_valid = fc_filling_axi && !fc_rd_requested;
  assign fc_rd_req_addr = fc_src;
  assign fc_rd_req_words = {1'b0, fc_words};
  // After a fault the flush takes the rest of a read burst already requested.
  assign fc_rd_data_ready = fc_rd_requested && (fc_filling_axi ||
      ((fc_state == ST_FLUSH) && (fc_fill_count != {1'b0, fc_words})));
  wire fc_beat = fc_rd_data_valid && fc_rd_data_ready;

  wire fc_ks_reading = fc_filling_ks || (fc_state == ST_COMPARE);
  wire [KS_ADDR_W-1:0] fc_ks_base = (fc_state == ST_COMPARE) ? fc_cmp_addr : fc_src[KS_ADDR_W-1:0];
  wire fc_ks_read_valid = fc_ks_reading && !fc_clear_pending && (fc_ks_issued < {1'b0, fc_words});
  assign fc_ks_req_valid = fc_ks_read_valid || fc_clear_pending;
  assign fc_ks_req_addr = fc_clear_pending ? fc_clear_addr :
      fc_ks_base + {{(KS_ADDR_W - WORDS_W - 1) {1'b0}}, fc_ks_issued};
  assign fc_ks_req_write = fc_clear_pending;
  assign fc_ks_req_wdata = {DWORD{1'b0}};
  wire fc_ks_accept = fc_ks_read_valid && fc_ks_req_ready;

  // clear after read
  // The write of zero follows its read on the same client, so the key store
  // performs it after the read, and the read returns the old word.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_clear_pending <= 1'b0;
      fc_clear_addr <= {KS_ADDR_W{1'b0}};
    end else if (fc_clear_pending) begin
      if (fc_ks_req_ready) fc_clear_pending <= 1'b0;
    end else if (fc_ks_accept && fc_clear && fc_filling_ks) begin
      fc_clear_pending <= 1'b1;
      fc_clear_addr <= fc_ks_req_addr;
    end
  end

  wire fc_ks_fill = fc_filling_ks && fc_ks_rsp_valid;
  wire fc_ks_compare = (fc_state == ST_COMPARE) && fc_ks_rsp_valid;

  // operand buffer
  wire fc_buffer_write = fc_beat || fc_ks_fill;
  wire [DWORD-1:0] fc_buffer_wdata = fc_beat ? fc_rd_data : fc_ks_rsp_data;
  wire [B_ADDR_W-1:0] fc_buffer_waddr = fc_beat ? fc_fill_count[B_ADDR_W-1:0] :
      fc_ks_received[B_ADDR_W-1:0];
  wire fc_buffer_read;
  wire [B_ADDR_W-1:0] fc_buffer_raddr;
  wire [DWORD-1:0] fc_buffer_rdata;

  sjp_ram_1r1w #(
      .LANES(LANES),
      .CONTEXTS(CONTEXTS),
      .MAX_BITS(MAX_BITS),
      .DEPTH(OPERAND_WORDS),
      .WIDTH(DWORD),
      .ADDRESS_BITS(B_ADDR_W)
  ) u_operand_ram (
      .clk(clk),
      .wr_en(fc_buffer_write),
      .wr_addr(fc_buffer_waddr),
      .wr_data(fc_buffer_wdata),
      .rd_en(fc_buffer_read),
      .rd_addr(fc_buffer_raddr),
      .rd_data(fc_buffer_rdata)
  );

  // compare, least significant word first: less = borrow of operand - number
  reg compare_valid_s1;
  reg compare_valid_s2;
  reg [DWORD-1:0] compare_number_s1;
  reg [DWORD-1:0] compare_number_s2;
  reg [WORDS_W:0] compare_done_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_s1 <= 1'b0;
      compare_valid_s2 <= 1'b0;
    end else begin
      compare_valid_s1 <= fc_ks_compare;
      compare_valid_s2 <= compare_valid_s1;
    end
  end

  always @(posedge clk) begin
    compare_number_s1 <= fc_ks_rsp_data;
    compare_number_s2 <= compare_number_s1;
  end

  // conversion stream
  reg [GROUP_W-1:0] cv_group;
  reg [GROUP_W-1:0] cv_groups;
  reg [WORDS_W-1:0] cv_word;
  reg [1:0] cv_slot;
  reg cv_group_open;
  reg [4:0] cv_flush;
  reg [ENTRIES*WADDR_W-1:0] cv_entry_addr;
  reg [1:0] cv_bank_busy;
  wire [2*LANES-1:0] cv_lane_bank_busy;
  wire [LANES-1:0] cv_lane_busy;
  reg cv_any_busy;

  wire cv_start_group = (fc_state == ST_CONVERT) && !cv_group_open && (cv_group < cv_groups) &&
      !cv_bank_busy[cv_group[0]];
  wire cv_issue = (fc_state == ST_CONVERT) && cv_group_open;
  wire cv_word_end = (cv_slot == 2'd3);
  wire cv_group_end = cv_word_end && (cv_word == fc_words - 1'b1);

  assign fc_buffer_read = fc_ks_compare || (cv_issue && (cv_slot == 2'd0));
  assign fc_buffer_raddr = (fc_state == ST_COMPARE) ? fc_ks_received[B_ADDR_W-1:0] :
      fc_words[B_ADDR_W-1:0] - 1'b1 - cv_word[B_ADDR_W-1:0];

  // step fields follow the buffer by its two-cycle read
  reg step_valid_d1;
  reg step_first_d1;
  reg step_last_d1;
  reg step_bank_d1;
  reg [1:0] step_slot_d1;
  reg [ROW_W-1:0] step_row_d1;
  reg step_base_d1;
  reg step_valid_d2;
  reg step_first_d2;
  reg step_last_d2;
  reg step_bank_d2;
  reg [1:0] step_slot_d2;
  reg [ROW_W-1:0] step_row_d2;
  reg step_base_d2;

  wire [GROUP_W+1:0] cv_position = {cv_group, cv_slot};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_d1 <= 1'b0;
      step_valid_d2 <= 1'b0;
    end else begin
      step_valid_d1 <= cv_issue;
      step_valid_d2 <= step_valid_d1;
    end
  end

  always @(posedge clk) begin
    step_first_d1 <= (cv_word == {WORDS_W{1'b0}});
    step_last_d1  <= (cv_word == fc_words - 1'b1);
    step_bank_d1  <= cv_group[0];
    step_slot_d1  <= cv_slot;
    step_row_d1   <= cv_position[GROUP_W+1:1];
    step_base_d1  <= cv_position[0];
    step_first_d2 <= step_first_d1;
    step_last_d2  <= step_last_d1;
    step_bank_d2  <= step_bank_d1;
    step_slot_d2  <= step_slot_d1;
    step_row_d2   <= step_row_d1;
    step_base_d2  <= step_base_d1;
  end

  // lane write addresses of a group's four slots
  function [WADDR_W-1:0] slot_address;
    input [WADDR_W-1:0] vec_base;
    input [GROUP_W-1:0] group;
    input [1:0] slot;
    reg [GROUP_W+1:0] position;
    begin
      position = {group, slot};
      slot_address = vec_base + (position[0] ? ROWS[WADDR_W-1:0] : {WADDR_W{1'b0}}) +
          {{(WADDR_W - GROUP_W - 1) {1'b0}}, position[GROUP_W+1:1]};
    end
  endfunction

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_state <= ST_IDLE;
      fc_port <= 1'b0;
      fc_priority <= 1'b0;
      fc_src_ks <= 1'b0;
      fc_src <= {ADDR_W{1'b0}};
      fc_words <= {WORDS_W{1'b0}};
      fc_class <= {CLASS_W{1'b0}};
      fc_vec_base <= {WADDR_W{1'b0}};
      fc_cmp <= 1'b0;
      fc_cmp_addr <= {KS_ADDR_W{1'b0}};
      fc_clear <= 1'b0;
      fc_error <= 1'b0;
      fc_less <= 1'b0;
      fc_rd_requested <= 1'b0;
      fc_fill_count <= {(WORDS_W + 1) {1'b0}};
      fc_ks_issued <= {(WORDS_W + 1) {1'b0}};
      fc_ks_received <= {(WORDS_W + 1) {1'b0}};
      compare_done_count <= {(WORDS_W + 1) {1'b0}};
      fc_done <= 2'b00;
      fc_below <= 2'b00;
      fc_bus_error <= 2'b00;
      fc_rs_valid <= 1'b0;
      fc_rs_addr <= {RS_W{1'b0}};
      fc_rs_data <= {WORD{1'b0}};
      cv_group <= {GROUP_W{1'b0}};
      cv_groups <= {GROUP_W{1'b0}};
      cv_word <= {WORDS_W{1'b0}};
      cv_slot <= 2'd0;
      cv_group_open <= 1'b0;
      cv_flush <= 5'd0;
      cv_entry_addr <= {(ENTRIES * WADDR_W) {1'b0}};
    end else begin
      fc_done <= 2'b00;
      if (fc_ks_accept) fc_ks_issued <= fc_ks_issued + 1'b1;
      if (fc_ks_rsp_valid) fc_ks_received <= fc_ks_received + 1'b1;
      if (fc_rs_valid && fc_rs_ready) fc_rs_valid <= 1'b0;

      case (fc_state)
        ST_IDLE: begin
          if (fc_accept) begin
            fc_state <= ST_FILL;
            fc_port <= fc_pick;
            fc_priority <= !fc_pick;
            fc_src_ks <= fc_req_src_ks[fc_pick];
            fc_src <= fc_req_src[fc_pick*ADDR_W+:ADDR_W];
            fc_words <= fc_req_words[fc_pick*WORDS_W+:WORDS_W];
            fc_class <= fc_req_class[fc_pick*CLASS_W+:CLASS_W];
            fc_vec_base <= fc_pick_vec_base;
            fc_rs_addr <= fc_req_rs[fc_pick*RS_W+:RS_W];
            fc_cmp <= fc_req_cmp[fc_pick];
            fc_cmp_addr <= fc_req_cmp_addr[fc_pick*KS_ADDR_W+:KS_ADDR_W];
            fc_clear <= fc_req_clear[fc_pick] && fc_req_src_ks[fc_pick];
            fc_error <= 1'b0;
            fc_less <= 1'b0;
            fc_rd_requested <= 1'b0;
            fc_fill_count <= {(WORDS_W + 1) {1'b0}};
            fc_ks_issued <= {(WORDS_W + 1) {1'b0}};
            fc_ks_received <= {(WORDS_W + 1) {1'b0}};
          end
        end

        ST_FILL: begin
          if (fc_rd_req_valid && fc_rd_req_ready) fc_rd_requested <= 1'b1;
          if (fc_beat) begin
            fc_fill_count <= fc_fill_count + 1'b1;
            if (fc_rd_data_error) fc_error <= 1'b1;
          end
          if (fc_buffer_write && (fc_buffer_waddr == {B_ADDR_W{1'b0}}))
            fc_rs_data <= fc_buffer_wdata[WORD-1:0];
          if (((fc_src_ks ? fc_ks_received : fc_fill_count) == {1'b0, fc_words}) &&
              !fc_clear_pending) begin
            fc_ks_issued <= {(WORDS_W + 1) {1'b0}};
            fc_ks_received <= {(WORDS_W + 1) {1'b0}};
            compare_done_count <= {(WORDS_W + 1) {1'b0}};
            cv_group <= {GROUP_W{1'b0}};
            cv_groups <= fc_groups(fc_class);
            if (fc_error) fc_state <= ST_DONE;
            else begin
              fc_rs_valid <= 1'b1;
              fc_state <= fc_cmp ? ST_COMPARE : ST_CONVERT;
            end
          end
        end

        ST_COMPARE: begin
          if (compare_valid_s2) begin
            compare_done_count <= compare_done_count + 1'b1;
            fc_less <= (fc_buffer_rdata < compare_number_s2) ||
                ((fc_buffer_rdata == compare_number_s2) && fc_less);
          end
          if (compare_done_count == {1'b0, fc_words}) fc_state <= ST_CONVERT;
        end

        ST_CONVERT: begin
          if (cv_start_group) begin
            cv_group_open <= 1'b1;
            cv_word <= {WORDS_W{1'b0}};
            cv_slot <= 2'd0;
            if (cv_group[0])
              cv_entry_addr[ENTRIES*WADDR_W-1:SLOTS_PER_GROUP*WADDR_W] <= {
                slot_address(fc_vec_base, cv_group, 2'd3),
                slot_address(fc_vec_base, cv_group, 2'd2),
                slot_address(fc_vec_base, cv_group, 2'd1),
                slot_address(fc_vec_base, cv_group, 2'd0)
              };
            else
              cv_entry_addr[SLOTS_PER_GROUP*WADDR_W-1:0] <= {
                slot_address(fc_vec_base, cv_group, 2'd3),
                slot_address(fc_vec_base, cv_group, 2'd2),
                slot_address(fc_vec_base, cv_group, 2'd1),
                slot_address(fc_vec_base, cv_group, 2'd0)
              };
          end
          if (cv_issue) begin
            cv_slot <= cv_slot + 2'd1;
            if (cv_word_end) cv_word <= cv_word + 1'b1;
            if (cv_group_end) begin
              cv_group_open <= 1'b0;
              cv_group <= cv_group + 1'b1;
              if (cv_group + 1'b1 == cv_groups) begin
                fc_state <= ST_FLUSH;
                cv_flush <= 5'd0;
              end
            end
          end
        end

        ST_FLUSH: begin
          if (fc_beat) fc_fill_count <= fc_fill_count + 1'b1;
          if (cv_flush != FLUSH_CYCLES) cv_flush <= cv_flush + 5'd1;
          else if (!cv_any_busy && !fc_rs_valid && !fc_rd_data_ready && !fc_clear_pending)
            fc_state <= ST_DONE;
        end

        ST_DONE: begin
          fc_done[fc_port] <= 1'b1;
          fc_below[fc_port] <= fc_less;
          fc_bus_error[fc_port] <= fc_error;
          fc_state <= ST_IDLE;
        end

        // An unused encoding can only come from a fault. We close the group,
        // let the engines and any read burst finish in the flush, and report
        // the conversion with an error.
        default: begin
          fc_error <= 1'b1;
          cv_group_open <= 1'b0;
          cv_flush <= 5'd0;
          fc_state <= ST_FLUSH;
        end
      endcase
    end
  end

  // groups of four slots over rows 0..a of both bases
  function [GROUP_W-1:0] fc_groups;
    input [CLASS_W-1:0] class_index;
    begin
      case (class_index)
        4'd1: fc_groups = 3'd1;
        4'd2: fc_groups = 3'd2;
        4'd3: fc_groups = 3'd2;
        4'd4: fc_groups = 3'd3;
        4'd5: fc_groups = 3'd3;
        4'd6: fc_groups = 3'd4;
        4'd7: fc_groups = 3'd4;
        default: fc_groups = 3'd5;
      endcase
    end
  endfunction

  // busy flags of every lane, registered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv_bank_busy <= 2'b00;
      cv_any_busy  <= 1'b0;
    end else begin
      cv_bank_busy <= {
        cv_lane_bank_busy[2*LANES-1:LANES] != {LANES{1'b0}},
        cv_lane_bank_busy[LANES-1:0] != {LANES{1'b0}}
      };
      cv_any_busy <= (cv_lane_busy != {LANES{1'b0}}) || step_valid_d1 || step_valid_d2;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : gen_engine
      wire [1:0] engine_bank_busy;
      assign cv_lane_bank_busy[lane] = engine_bank_busy[0];
      assign cv_lane_bank_busy[LANES+lane] = engine_bank_busy[1];

      sjp_fwdconv_engine #(
          .LANES(LANES),
          .CONTEXTS(CONTEXTS),
          .MAX_BITS(MAX_BITS),
          .LANE(lane)
      ) u_engine (
          .clk(clk),
          .rst_n(rst_n),
          .step_valid(step_valid_d2),
          .step_first(step_first_d2),
          .step_last(step_last_d2),
          .step_bank(step_bank_d2),
          .step_slot(step_slot_d2),
          .step_row(step_row_d2),
          .step_base(step_base_d2),
          .step_word(fc_buffer_rdata),
          .step_class(fc_class),
          .entry_addr(cv_entry_addr),
          .engine_busy(cv_lane_busy[lane]),
          .engine_bank_busy(engine_bank_busy),
          .fc_wr_valid(fc_wr_valid[lane]),
          .fc_wr_addr(fc_wr_addr[lane*WADDR_W+:WADDR_W]),
          .fc_wr_data(fc_wr_data[lane*WORD+:WORD]),
          .fc_wr_ready(fc_wr_ready[lane])
      );
    end
  endgenerate

endmodule
