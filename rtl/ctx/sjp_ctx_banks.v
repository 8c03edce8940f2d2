// Bank slots of every context: slot states, shadow pointers, pins, key
// material and the zeroization requests. The context manager reports each
// context's job, commit and load events, and every slot works out its own
// next state from its context's events and from the key setup results that
// name it. Retired and aborted slots queue for zeroization, lowest bank first.
module sjp_ctx_banks (
    clk,
    rst_n,
    bank_issue,
    bank_release,
    bank_job_slot,
    bank_commit,
    bank_load_start,
    load_finish,
    load_cancel,
    load_abort,
    load_running,
    load_bank,
    load_status,
    load_words,
    load_class,
    load_ebits,
    load_e,
    load_private,
    zero_valid,
    zero_ready,
    zero_bank,
    zero_done,
    zero_finish,
    shadow,
    active_found,
    active_slot,
    shadow_ready,
    shadow_free,
    bank_state,
    job_words,
    job_class,
    job_ebits,
    job_e,
    job_private
);
  parameter LANES = 32;
  parameter CONTEXTS = 16;
  parameter MAX_BITS = 4096;

  `include "sjp_params.vh"
  `include "sjp_defs.vh"

  input clk;
  input rst_n;

  // job events per context
  input [CONTEXTS-1:0] bank_issue;
  input [CONTEXTS-1:0] bank_release;
  input [CONTEXTS-1:0] bank_job_slot;

  // commit and load start per context
  input [CONTEXTS-1:0] bank_commit;
  input [CONTEXTS-1:0] bank_load_start;

  // key setup results for load_bank
  input load_finish;
  input load_cancel;
  input load_abort;
  input load_running;
  input [BANK_W-1:0] load_bank;
  input [2:0] load_status;
  input [WORDS_W-1:0] load_words;
  input [CLASS_W-1:0] load_class;
  input [6:0] load_ebits;
  input [63:0] load_e;
  input load_private;

  // zeroization of retired banks
  output reg zero_valid;
  input zero_ready;
  output reg [BANK_W-1:0] zero_bank;
  input zero_done;
  output zero_finish;

  // slot state
  output reg [CONTEXTS-1:0] shadow;
  output [CONTEXTS-1:0] active_found;
  output [CONTEXTS-1:0] active_slot;
  output [CONTEXTS-1:0] shadow_ready;
  output [CONTEXTS-1:0] shadow_free;
  output [8*CONTEXTS-1:0] bank_state;

  // key material of each context's pinned bank
  output [WORDS_W*CONTEXTS-1:0] job_words;
  output [CLASS_W*CONTEXTS-1:0] job_class;
  output [7*CONTEXTS-1:0] job_ebits;
  output [64*CONTEXTS-1:0] job_e;
  output [CONTEXTS-1:0] job_private;

  reg  [      3*BANKS-1:0] slot_state;
  reg  [        BANKS-1:0] slot_pinned;
  reg  [        BANKS-1:0] zero_request;
  reg                      zero_busy;

  // Key material of each bank
  reg  [WORDS_W*BANKS-1:0] bank_words;
  reg  [CLASS_W*BANKS-1:0] bank_class;
  reg  [      7*BANKS-1:0] bank_ebits;
  reg  [     64*BANKS-1:0] bank_e;
  reg  [        BANKS-1:0] bank_private;

  // Events of each slot
  wire [        BANKS-1:0] bank_unpin;
  wire [        BANKS-1:0] bank_pin;
  wire [        BANKS-1:0] bank_loaded;
  wire [        BANKS-1:0] bank_zeroed;
  wire [        BANKS-1:0] bank_cancel;
  wire [        BANKS-1:0] bank_promote;
  wire [        BANKS-1:0] bank_demote;
  wire [        BANKS-1:0] bank_retire;
  wire [        BANKS-1:0] bank_fill;
  wire [        BANKS-1:0] bank_in_use;
  wire [        BANKS-1:0] bank_zero_held;
  wire [     CONTEXTS-1:0] bank_retire_pinned;
  wire [     CONTEXTS-1:0] bank_swap;

  assign zero_finish = zero_done && zero_busy;

  genvar c;
  genvar s;
  generate
    for (c = 0; c < CONTEXTS; c = c + 1) begin : g_context
      wire [2:0] state_slot0 = slot_state[(2*c)*3+:3];
      wire [2:0] state_slot1 = slot_state[(2*c+1)*3+:3];
      wire [2:0] state_shadow = shadow[c] ? state_slot1 : state_slot0;
      wire zero_shadow = shadow[c] ? bank_zero_held[2*c+1] : bank_zero_held[2*c];
      wire pinned_other = shadow[c] ? slot_pinned[2*c] : slot_pinned[2*c+1];

      assign active_found[c] = (state_slot0 == BANK_ACTIVE) || (state_slot1 == BANK_ACTIVE);
      assign active_slot[c] = (state_slot1 == BANK_ACTIVE);
      assign shadow_ready[c] = (state_shadow == BANK_READY);
      assign shadow_free[c] = ((state_shadow == BANK_EMPTY) || (state_shadow == BANK_READY)) &&
          !zero_shadow;
      assign bank_swap[c] = bank_commit[c] && shadow_ready[c];

      // a job ending in the commit's own cycle no longer holds the old bank
      assign bank_retire_pinned[c] = pinned_other &&
          !(bank_release[c] && bank_job_slot[c] == !shadow[c]);

      for (s = 0; s < 2; s = s + 1) begin : g_slot
        localparam [BANK_W-1:0] BANK = 2 * c + s;
        wire in_shadow = (shadow[c] == s);
        wire in_active = (slot_state[BANK*3+:3] == BANK_ACTIVE);

        assign bank_unpin[BANK] = bank_release[c] && (bank_job_slot[c] == s);
        assign bank_pin[BANK] = bank_issue[c] && (active_slot[c] == s);
        assign bank_loaded[BANK] = load_finish && (load_bank == BANK);
        assign bank_zeroed[BANK] = zero_finish && (zero_bank == BANK);
        assign bank_cancel[BANK] = load_cancel && (load_bank == BANK);
        assign bank_promote[BANK] = bank_swap[c] && in_shadow;
        assign bank_demote[BANK] = bank_swap[c] && !in_shadow && in_active;
        assign bank_retire[BANK] = bank_retire_pinned[c];
        assign bank_fill[BANK] = bank_load_start[c] && in_shadow;
        assign bank_zero_held[BANK] = zero_request[BANK] || (zero_busy && zero_bank == BANK);
        assign bank_in_use[BANK] = (load_running && load_bank == BANK) ||
            (zero_busy && zero_bank == BANK);
      end
    end
  endgenerate

  // Zeroization choice: the lowest requesting bank
  reg bank_zero_found;
  reg [BANK_W-1:0] bank_zero_pick;
  integer zero_b;

  always @(*) begin
    bank_zero_found = 1'b0;
    bank_zero_pick  = {BANK_W{1'b0}};
    for (zero_b = BANKS - 1; zero_b >= 0; zero_b = zero_b - 1) begin
      if (zero_request[zero_b]) begin
        bank_zero_found = 1'b1;
        bank_zero_pick  = zero_b[BANK_W-1:0];
      end
    end
  end

  // Next state of every slot
  // A slot can see several events in one cycle. They are applied in a fixed
  // order, the last one winning: job end, load end, zeroization end, abort of
  // its load, commit and load start.
  reg [3*BANKS-1:0] slot_state_next;
  reg [BANKS-1:0] slot_pinned_next;
  reg [BANKS-1:0] zero_request_next;
  reg [2:0] bank_now;
  integer next_b;

  always @(*) begin
    slot_state_next   = slot_state;
    slot_pinned_next  = slot_pinned;
    zero_request_next = zero_request;

    for (next_b = 0; next_b < BANKS; next_b = next_b + 1) begin
      bank_now = slot_state[next_b*3+:3];

      // An unused encoding can only come from a fault. We retire the slot,
      // or zeroize it at once if no job holds it, so a load waiting for it
      // can start. A slot being loaded or zeroized gets no second
      // zeroization, because the end of that work clears it.
      if (bank_now > BANK_ZEROIZING) begin
        if (slot_pinned[next_b] && !bank_unpin[next_b]) begin
          slot_state_next[next_b*3+:3] = BANK_RETIRED;
        end else begin
          slot_state_next[next_b*3+:3] = BANK_ZEROIZING;
          if (!bank_in_use[next_b]) begin
            zero_request_next[next_b] = 1'b1;
          end
        end
      end

      // job end
      if (bank_unpin[next_b]) begin
        slot_pinned_next[next_b] = 1'b0;
        if (bank_now == BANK_RETIRED) begin
          slot_state_next[next_b*3+:3] = BANK_ZEROIZING;
          zero_request_next[next_b] = 1'b1;
        end
      end

      // load end
      // An abort that reached us before the done wins. Key setup may have
      // finished the load before it saw the abort, so a good key is zeroized
      // instead and the slot stays ZEROIZING. Only a slot still LOADING can
      // become READY, because a fault may have moved it meanwhile.
      if (bank_loaded[next_b]) begin
        if (load_status == ST_OK && (load_abort || bank_now != BANK_LOADING)) begin
          slot_state_next[next_b*3+:3] = BANK_ZEROIZING;
          zero_request_next[next_b] = 1'b1;
        end else if (load_status == ST_OK) begin
          slot_state_next[next_b*3+:3] = BANK_READY;
        end else begin
          slot_state_next[next_b*3+:3] = BANK_EMPTY;
        end
      end

      // zeroization end and start
      if (bank_zeroed[next_b] && bank_now >= BANK_ZEROIZING) begin
        slot_state_next[next_b*3+:3] = BANK_EMPTY;
      end
      if (!zero_busy && bank_zero_found && bank_zero_pick == next_b[BANK_W-1:0]) begin
        zero_request_next[next_b] = 1'b0;
      end

      // abort of the running load
      if (bank_cancel[next_b]) begin
        slot_state_next[next_b*3+:3] = BANK_ZEROIZING;
      end

      // job issue
      if (bank_pin[next_b]) begin
        slot_pinned_next[next_b] = 1'b1;
      end

      // commit
      if (bank_promote[next_b]) begin
        slot_state_next[next_b*3+:3] = BANK_ACTIVE;
      end
      if (bank_demote[next_b]) begin
        if (bank_retire[next_b]) begin
          slot_state_next[next_b*3+:3] = BANK_RETIRED;
        end else begin
          slot_state_next[next_b*3+:3] = BANK_ZEROIZING;
          zero_request_next[next_b] = 1'b1;
        end
      end

      // load start
      if (bank_fill[next_b]) begin
        slot_state_next[next_b*3+:3] = BANK_LOADING;
      end
    end
  end

  // Zeroization handshake
  reg zero_busy_next;
  reg zero_valid_next;
  reg [BANK_W-1:0] zero_bank_next;

  always @(*) begin
    zero_busy_next  = zero_busy;
    zero_valid_next = zero_valid;
    zero_bank_next  = zero_bank;
    if (zero_valid && zero_ready) begin
      zero_valid_next = 1'b0;
    end
    if (zero_finish) begin
      zero_busy_next = 1'b0;
    end
    if (!zero_busy && bank_zero_found) begin
      zero_busy_next  = 1'b1;
      zero_valid_next = 1'b1;
      zero_bank_next  = bank_zero_pick;
    end
  end

  // Key material of a good load
  reg [WORDS_W*BANKS-1:0] bank_words_next;
  reg [CLASS_W*BANKS-1:0] bank_class_next;
  reg [7*BANKS-1:0] bank_ebits_next;
  reg [64*BANKS-1:0] bank_e_next;
  reg [BANKS-1:0] bank_private_next;
  integer key_b;

  always @(*) begin
    bank_words_next = bank_words;
    bank_class_next = bank_class;
    bank_ebits_next = bank_ebits;
    bank_e_next = bank_e;
    bank_private_next = bank_private;
    for (key_b = 0; key_b < BANKS; key_b = key_b + 1) begin
      if (bank_loaded[key_b] && !load_abort && load_status == ST_OK) begin
        bank_words_next[key_b*WORDS_W+:WORDS_W] = load_words;
        bank_class_next[key_b*CLASS_W+:CLASS_W] = load_class;
        bank_ebits_next[key_b*7+:7] = load_ebits;
        bank_e_next[key_b*64+:64] = load_e;
        bank_private_next[key_b] = load_private;
      end
    end
  end

  // Shadow pointers
  wire [CONTEXTS-1:0] shadow_next = shadow ^ bank_swap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state   <= {3 * BANKS{1'b0}};
      slot_pinned  <= {BANKS{1'b0}};
      shadow       <= {CONTEXTS{1'b1}};
      zero_request <= {BANKS{1'b0}};
      zero_busy    <= 1'b0;
      zero_valid   <= 1'b0;
      zero_bank    <= {BANK_W{1'b0}};
      bank_words   <= {WORDS_W * BANKS{1'b0}};
      bank_class   <= {CLASS_W * BANKS{1'b0}};
      bank_ebits   <= {7 * BANKS{1'b0}};
      bank_e       <= {64 * BANKS{1'b0}};
      bank_private <= {BANKS{1'b0}};
    end else begin
      slot_state   <= slot_state_next;
      slot_pinned  <= slot_pinned_next;
      shadow       <= shadow_next;
      zero_request <= zero_request_next;
      zero_busy    <= zero_busy_next;
      zero_valid   <= zero_valid_next;
      zero_bank    <= zero_bank_next;
      bank_words   <= bank_words_next;
      bank_class   <= bank_class_next;
      bank_ebits   <= bank_ebits_next;
      bank_e       <= bank_e_next;
      bank_private <= bank_private_next;
    end
  end

  // Key material of the pinned bank, stable while the job runs. The bank
  // always belongs to the job's own context, so only its slot bit selects.
  generate
    for (c = 0; c < CONTEXTS; c = c + 1) begin : g_job_key
      wire pinned_slot = bank_job_slot[c];
      wire [WORDS_W-1:0] words_slot0 = bank_words[(2*c)*WORDS_W+:WORDS_W];
      wire [WORDS_W-1:0] words_slot1 = bank_words[(2*c+1)*WORDS_W+:WORDS_W];
      wire [CLASS_W-1:0] class_slot0 = bank_class[(2*c)*CLASS_W+:CLASS_W];
      wire [CLASS_W-1:0] class_slot1 = bank_class[(2*c+1)*CLASS_W+:CLASS_W];
      assign job_words[c*WORDS_W+:WORDS_W] = pinned_slot ? words_slot1 : words_slot0;
      assign job_class[c*CLASS_W+:CLASS_W] = pinned_slot ? class_slot1 : class_slot0;
      assign job_ebits[c*7+:7] = pinned_slot ? bank_ebits[(2*c+1)*7+:7] : bank_ebits[(2*c)*7+:7];
      assign job_e[c*64+:64] = pinned_slot ? bank_e[(2*c+1)*64+:64] : bank_e[(2*c)*64+:64];
      assign job_private[c] = pinned_slot ? bank_private[2*c+1] : bank_private[2*c];
      assign bank_state[c*8+:8] = {
        shadow[c], slot_state[(2*c+1)*3+:3], 1'b0, slot_state[(2*c)*3+:3]
      };
    end
  endgenerate

endmodule
