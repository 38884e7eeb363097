// =============================================================================
// lhs_sess_check.sv
// Descriptor fetch, check and configuration slots
// =============================================================================

`include "lhs_assert.svh"

module lhs_sess_check
  import lhs_pkg::*;
#(
  parameter int unsigned NUM_SLOTS = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // Rows
  input  logic         [NUM_PART-1:0]                 fetch_req_i,
  input  logic         [NUM_PART-1:0][AXI_ADDR_W-1:0] fetch_addr_i,
  input  toggle_mode_e [NUM_PART-1:0]                 mode_i,
  input  logic         [NUM_PART-1:0][     TAG_W-1:0] tag_i,
  input  logic         [NUM_PART-1:0]                 row_admitted_i,
  input  logic         [NUM_PART-1:0]                 row_starting_i,
  input  logic         [NUM_PART-1:0]                 reads_idle_i,
  output logic         [NUM_PART-1:0]                 fetch_issued_o,
  output logic         [NUM_PART-1:0]                 slot_owned_o,

  // Check result, one row per cycle
  output logic [NUM_PART-1:0] chk_done_o,
  output logic                chk_ok_o,
  output logic                chk_err_o,
  output logic [         8:0] chk_mask_beats_o,

  // Configuration words towards the links
  input  logic [NUM_PART-1:0] cfg_ready_i,
  output logic [NUM_PART-1:0] cfg_valid_o,
  output logic [        63:0] cfg_word_o,

  // Descriptor reads
  output logic                  desc_req_o,
  output logic [    PART_W-1:0] desc_req_part_o,
  output logic [AXI_ADDR_W-1:0] desc_req_addr_o,
  input  logic                  desc_req_ready_i,
  input  logic                  desc_valid_i,
  input  logic [    PART_W-1:0] desc_part_i,
  input  logic [          63:0] desc_word_i,
  input  logic [           2:0] desc_index_i,
  input  logic                  desc_err_i,

  // Stream start
  output logic                  stream_start_o,
  output logic [    PART_W-1:0] stream_part_o,
  output logic [     TAG_W-1:0] stream_tag_o,
  output logic [AXI_ADDR_W-1:0] stream_seed_addr_o,
  output logic [          21:0] stream_seed_words_o,
  output logic [AXI_ADDR_W-1:0] stream_mask_addr_o,
  output logic [           8:0] stream_mask_beats_o,
  output logic [AXI_ADDR_W-1:0] stream_exp_addr_o,
  output logic [          21:0] stream_exp_words_o
);

  localparam int unsigned SLOT_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int unsigned PART_SPAN = 1 << PART_W;
  localparam int unsigned WORD_W = $clog2(CONFIG_WORDS + 1);
  localparam int unsigned WORD_SPAN = 1 << WORD_W;

  // The slot arrays are read with unguarded slot indices, so every index value
  // must name a slot.
  if (NUM_SLOTS != (1 << SLOT_W)) begin : g_bad_num_slots
    $error("lhs_sess_check: NUM_SLOTS must be a power of two");
  end

  typedef enum logic [1:0] {
    SLOT_FREE  = 2'd0,
    SLOT_FETCH = 2'd1,
    SLOT_CHECK = 2'd2,
    SLOT_PUSH  = 2'd3
  } slot_state_e;

  // ===========================================================================
  // Per-partition inputs
  // ===========================================================================

  // Partition numbers index these copies, which read zero past the last
  // partition. A read of the ports themselves would be unknown there.
  logic         [PART_SPAN-1:0][AXI_ADDR_W-1:0] fetch_addr;
  toggle_mode_e [PART_SPAN-1:0]                 mode;
  logic         [PART_SPAN-1:0][     TAG_W-1:0] tag;
  logic         [PART_SPAN-1:0]                 row_admitted;
  logic         [PART_SPAN-1:0]                 row_starting;
  logic         [PART_SPAN-1:0]                 reads_idle;
  logic         [PART_SPAN-1:0]                 cfg_ready;

  always_comb begin
    fetch_addr                 = '0;
    fetch_addr[NUM_PART-1:0]   = fetch_addr_i;
    mode                       = '{default: TOGGLE_PLAIN};
    mode[NUM_PART-1:0]         = mode_i;
    tag                        = '0;
    tag[NUM_PART-1:0]          = tag_i;
    row_admitted               = '0;
    row_admitted[NUM_PART-1:0] = row_admitted_i;
    row_starting               = '0;
    row_starting[NUM_PART-1:0] = row_starting_i;
    reads_idle                 = '0;
    reads_idle[NUM_PART-1:0]   = reads_idle_i;
    cfg_ready                  = '0;
    cfg_ready[NUM_PART-1:0]    = cfg_ready_i;
  end

  // ===========================================================================
  // Slot storage
  // ===========================================================================

  slot_state_e  [NUM_SLOTS-1:0]                         slot_state_q;
  logic         [NUM_SLOTS-1:0]                         slot_accepted_q;
  logic         [NUM_SLOTS-1:0][      PART_W-1:0]       slot_part_q;
  toggle_mode_e [NUM_SLOTS-1:0]                         slot_mode_q;
  logic         [NUM_SLOTS-1:0][CONFIG_WORDS-1:0][63:0] slot_word_q;
  logic         [NUM_SLOTS-1:0]                         slot_bad_q;
  logic         [NUM_SLOTS-1:0]                         slot_err_q;
  logic         [NUM_SLOTS-1:0][      WORD_W-1:0]       slot_push_idx_q;
  logic         [NUM_SLOTS-1:0][            21:0]       slot_seed_words_q;
  logic         [NUM_SLOTS-1:0][             8:0]       slot_mask_beats_q;
  logic         [NUM_SLOTS-1:0][            21:0]       slot_exp_words_q;
  logic         [NUM_SLOTS-1:0][  AXI_ADDR_W-1:0]       slot_seed_addr_q;
  logic         [NUM_SLOTS-1:0][  AXI_ADDR_W-1:0]       slot_mask_addr_q;
  logic         [NUM_SLOTS-1:0][  AXI_ADDR_W-1:0]       slot_exp_addr_q;

  logic         [NUM_SLOTS-1:0]                         slot_free;
  logic                                                 any_free;
  logic         [   SLOT_W-1:0]                         free_idx;

  always_comb begin
    any_free = 1'b0;
    free_idx = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      slot_free[s] = (slot_state_q[s] == SLOT_FREE);
      if (slot_free[s]) begin
        any_free = 1'b1;
        free_idx = SLOT_W'(s);
      end
    end
  end

  always_comb begin
    slot_owned_o = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_state_q[s] != SLOT_FREE) begin
        slot_owned_o[slot_part_q[s]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Descriptor request
  // ===========================================================================

  logic                  req_valid_q;
  logic [    PART_W-1:0] req_part_q;
  logic [AXI_ADDR_W-1:0] req_addr_q;
  logic [    SLOT_W-1:0] req_slot_q;
  logic                  req_free;
  logic                  issue;
  logic                  fetch_arb_valid;
  logic [  NUM_PART-1:0] fetch_grant;
  logic [    PART_W-1:0] fetch_idx;

  assign req_free = !req_valid_q || desc_req_ready_i;
  assign issue    = req_free && any_free && fetch_arb_valid;

  lhs_sess_arb #(
    .N    (NUM_PART),
    .IDX_W(PART_W)
  ) u_fetch_arb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (fetch_req_i),
    .take_i (issue),
    .valid_o(fetch_arb_valid),
    .grant_o(fetch_grant),
    .index_o(fetch_idx)
  );

  assign fetch_issued_o = issue ? fetch_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_part_q  <= '0;
      req_addr_q  <= '0;
      req_slot_q  <= '0;
    end else if (req_free) begin
      req_valid_q <= issue;
      if (issue) begin
        req_part_q <= fetch_idx;
        req_addr_q <= fetch_addr[fetch_idx];
        req_slot_q <= free_idx;
      end
    end
  end

  assign desc_req_o      = req_valid_q;
  assign desc_req_part_o = req_part_q;
  assign desc_req_addr_o = req_addr_q;

  // ===========================================================================
  // Beat check
  // ===========================================================================

  logic     [NUM_SLOTS-1:0] beat_hit;
  logic     [   SLOT_W-1:0] beat_slot;
  desc_w0_t                 sel_w0;
  desc_w0_t                 beat_w0;
  desc_w1_t                 beat_w1;
  desc_w3_t                 beat_w3;
  desc_w5_t                 beat_w5;
  desc_w6_t                 beat_w6;
  logic                     beat_bad;
  logic     [         21:0] beat_seed_words;
  logic     [          8:0] beat_mask_beats;
  logic     [         21:0] beat_exp_words;
  logic     [         21:0] window_round;
  logic                     beat_last;

  always_comb begin
    beat_hit  = '0;
    beat_slot = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_state_q[s] == SLOT_FETCH && slot_part_q[s] == desc_part_i) begin
        beat_hit[s] = desc_valid_i;
        beat_slot   = SLOT_W'(s);
      end
    end
  end

  assign sel_w0  = desc_w0_t'(slot_word_q[beat_slot][0]);
  assign beat_w0 = desc_w0_t'(desc_word_i);
  assign beat_w1 = desc_w1_t'(desc_word_i);
  assign beat_w3 = desc_w3_t'(desc_word_i);
  assign beat_w5 = desc_w5_t'(desc_word_i);
  assign beat_w6 = desc_w6_t'(desc_word_i);

  always_comb begin
    beat_bad = 1'b0;
    unique case (desc_index_i)
      3'd0: begin
        beat_bad = (beat_w0.magic != DESC_MAGIC)
                || (beat_w0.chain_len == '0)
                || (beat_w0.chain_len > CHAIN_LEN_W'(MAX_CHAIN_LEN))
                || (beat_w0.pattern_count == '0)
                || (beat_w0.pattern_count > PATTERN_W'(MAX_PATTERNS))
                || (beat_w0.window_exp > WINDOW_EXP_W'(WINDOW_EXP_MAX))
                || (beat_w0.mask_mode == mask_mode_e'(2'd3))
                || ((beat_w0.mask_mode == MASK_MEMORY)
                    && ((beat_w0.mask_count == '0)
                        || (beat_w0.mask_count > MASK_COUNT_W'(MASK_DEPTH))));
      end
      3'd1:    beat_bad = (beat_w1.reserved != '0);
      3'd2:    beat_bad = (desc_word_i == '0);
      3'd3: begin
        beat_bad = (beat_w3.reserved != '0)
                || ((slot_mode_q[beat_slot] != TOGGLE_PLAIN) && (beat_w3.weight_seed == '0));
      end
      3'd4:    beat_bad = (sel_w0.mask_mode == MASK_PRPG) && (desc_word_i == '0);
      3'd5: begin
        beat_bad = (sel_w0.reseed && (beat_w5.seed_addr[2:0] != '0))
                || ((sel_w0.mask_mode == MASK_MEMORY) && (beat_w5.mask_addr[2:0] != '0));
      end
      3'd6:    beat_bad = (beat_w6.reserved != '0) || (beat_w6.expect_addr[2:0] != '0);
      default: beat_bad = (desc_word_i != '0);
    endcase
  end

  // Stream lengths from word 0
  assign window_round    = (22'd1 << beat_w0.window_exp) - 22'd1;
  assign beat_exp_words  = (22'(beat_w0.pattern_count) + window_round) >> beat_w0.window_exp;
  assign beat_mask_beats = (beat_w0.mask_mode == MASK_MEMORY) ? {beat_w0.mask_count, 2'b00} : '0;

  always_comb begin
    beat_seed_words = '0;
    if (beat_w0.reseed) begin
      beat_seed_words = (beat_w0.mask_mode == MASK_PRPG) ? {beat_w0.pattern_count, 1'b0}
                                                         : 22'(beat_w0.pattern_count);
    end
  end

  assign beat_last = (desc_index_i == 3'(DESC_WORDS - 1));

  // ===========================================================================
  // Check result
  // ===========================================================================

  logic              done_valid_q;
  logic [SLOT_W-1:0] done_slot_q;
  logic [PART_W-1:0] done_part_q;
  logic              done_live;
  logic              done_ok;

  assign done_live = done_valid_q && row_admitted[done_part_q];
  assign done_ok   = !slot_bad_q[done_slot_q] && !slot_err_q[done_slot_q];

  always_comb begin
    chk_done_o = '0;
    if (done_live) begin
      chk_done_o[done_part_q] = 1'b1;
    end
  end

  assign chk_ok_o         = done_ok;
  assign chk_err_o        = slot_err_q[done_slot_q];
  assign chk_mask_beats_o = slot_mask_beats_q[done_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_slot_q  <= '0;
      done_part_q  <= '0;
    end else begin
      done_valid_q <= (beat_hit != '0) && beat_last;
      done_slot_q  <= beat_slot;
      done_part_q  <= desc_part_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_start_o      <= 1'b0;
      stream_part_o       <= '0;
      stream_tag_o        <= '0;
      stream_seed_addr_o  <= '0;
      stream_seed_words_o <= '0;
      stream_mask_addr_o  <= '0;
      stream_mask_beats_o <= '0;
      stream_exp_addr_o   <= '0;
      stream_exp_words_o  <= '0;
    end else begin
      stream_start_o <= done_live && done_ok;
      if (done_live && done_ok) begin
        stream_part_o       <= done_part_q;
        stream_tag_o        <= tag[done_part_q];
        stream_seed_addr_o  <= slot_seed_addr_q[done_slot_q];
        stream_seed_words_o <= slot_seed_words_q[done_slot_q];
        stream_mask_addr_o  <= slot_mask_addr_q[done_slot_q];
        stream_mask_beats_o <= slot_mask_beats_q[done_slot_q];
        stream_exp_addr_o   <= slot_exp_addr_q[done_slot_q];
        stream_exp_words_o  <= slot_exp_words_q[done_slot_q];
      end
    end
  end

  // ===========================================================================
  // Configuration push
  // ===========================================================================

  logic [NUM_SLOTS-1:0]       push_req;
  logic [NUM_SLOTS-1:0]       push_grant;
  logic [   SLOT_W-1:0]       push_idx;
  logic                       push_valid;
  logic [   WORD_W-1:0]       push_word;
  logic [WORD_SPAN-1:0][63:0] push_words;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      push_req[s] = (slot_state_q[s] == SLOT_PUSH) && row_starting[slot_part_q[s]]
                 && cfg_ready[slot_part_q[s]];
    end
  end

  lhs_sess_arb #(
    .N    (NUM_SLOTS),
    .IDX_W(SLOT_W)
  ) u_push_arb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (push_req),
    .take_i (push_valid),
    .valid_o(push_valid),
    .grant_o(push_grant),
    .index_o(push_idx)
  );

  always_comb begin
    cfg_valid_o = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (push_grant[s]) begin
        cfg_valid_o[slot_part_q[s]] = 1'b1;
      end
    end
  end

  // The word index of a finished slot stays at CONFIG_WORDS, and the arbiter
  // points at slot 0 while idle, so the copy reads zero past the last word.
  assign push_word  = slot_push_idx_q[push_idx];
  assign push_words = (WORD_SPAN * 64)'(slot_word_q[push_idx]);
  assign cfg_word_o = push_words[push_word];

  // ===========================================================================
  // Slot state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q      <= '{default: SLOT_FREE};
      slot_accepted_q   <= '0;
      slot_part_q       <= '0;
      slot_mode_q       <= '{default: TOGGLE_PLAIN};
      slot_bad_q        <= '0;
      slot_err_q        <= '0;
      slot_push_idx_q   <= '0;
      slot_seed_words_q <= '0;
      slot_mask_beats_q <= '0;
      slot_exp_words_q  <= '0;
      slot_seed_addr_q  <= '0;
      slot_mask_addr_q  <= '0;
      slot_exp_addr_q   <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        unique case (slot_state_q[s])
          SLOT_FREE: begin
            if (issue && free_idx == SLOT_W'(s)) begin
              slot_state_q[s]    <= SLOT_FETCH;
              slot_accepted_q[s] <= 1'b0;
              slot_part_q[s]     <= fetch_idx;
              slot_mode_q[s]     <= mode[fetch_idx];
              slot_bad_q[s]      <= 1'b0;
              slot_err_q[s]      <= 1'b0;
              slot_push_idx_q[s] <= '0;
            end
          end

          SLOT_FETCH: begin
            if (req_valid_q && desc_req_ready_i && req_slot_q == SLOT_W'(s)) begin
              slot_accepted_q[s] <= 1'b1;
            end
            if (beat_hit[s]) begin
              slot_bad_q[s] <= slot_bad_q[s] || beat_bad;
              slot_err_q[s] <= slot_err_q[s] || desc_err_i;
              if (desc_index_i == 3'd0) begin
                slot_seed_words_q[s] <= beat_seed_words;
                slot_mask_beats_q[s] <= beat_mask_beats;
                slot_exp_words_q[s]  <= beat_exp_words;
              end
              if (desc_index_i == 3'd5) begin
                slot_seed_addr_q[s] <= beat_w5.seed_addr;
                slot_mask_addr_q[s] <= beat_w5.mask_addr;
              end
              if (desc_index_i == 3'd6) begin
                slot_exp_addr_q[s] <= beat_w6.expect_addr;
              end
              if (beat_last) begin
                slot_state_q[s] <= SLOT_CHECK;
              end
            end else if (slot_accepted_q[s] && !row_admitted[slot_part_q[s]]
                         && reads_idle[slot_part_q[s]]) begin
              // The session ended and its descriptor read was dropped.
              slot_state_q[s] <= SLOT_FREE;
            end
          end

          SLOT_CHECK: begin
            slot_state_q[s] <= (done_live && done_ok && done_slot_q == SLOT_W'(s)) ? SLOT_PUSH : SLOT_FREE;
          end

          default: begin
            if (!row_starting[slot_part_q[s]]) begin
              slot_state_q[s] <= SLOT_FREE;
            end else if (push_valid && push_idx == SLOT_W'(s)) begin
              slot_push_idx_q[s] <= slot_push_idx_q[s] + WORD_W'(1);
              if (slot_push_idx_q[s] == WORD_W'(CONFIG_WORDS - 1)) begin
                slot_state_q[s] <= SLOT_FREE;
              end
            end
          end
        endcase
      end
    end
  end

  // Configuration words carry no control state and are not reset.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (beat_hit[s] && desc_index_i < 3'(CONFIG_WORDS)) begin
        slot_word_q[s][desc_index_i] <= desc_word_i;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_desc_req_stable, (desc_req_o && !desc_req_ready_i) |=> (desc_req_o && $stable
                                 (desc_req_part_o) && $stable(desc_req_addr_o)), clk_i, rst_ni)
  `LHS_ASSERT(a_beat_has_slot, desc_valid_i |-> $onehot(beat_hit), clk_i, rst_ni)
  `LHS_ASSERT(a_check_follows_last, done_valid_q |-> (slot_state_q[done_slot_q] == SLOT_CHECK),
              clk_i, rst_ni)
  `LHS_ASSERT(a_done_part_range, done_valid_q |-> (done_part_q < PART_W'(NUM_PART)), clk_i, rst_ni)

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_range
    `LHS_ASSERT(a_slot_part_range, slot_part_q[s] < PART_W'(NUM_PART), clk_i, rst_ni)
    `LHS_ASSERT(a_push_word_range,
                (slot_state_q[s] == SLOT_PUSH) |-> (slot_push_idx_q[s] < WORD_W'(CONFIG_WORDS)),
                clk_i, rst_ni)
  end

`ifndef SYNTHESIS
  logic slot_shared;

  always_comb begin
    slot_shared = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int t = s + 1; t < NUM_SLOTS; t++) begin
        if (slot_state_q[s] != SLOT_FREE && slot_state_q[t] != SLOT_FREE
            && slot_part_q[s] == slot_part_q[t]) begin
          slot_shared = 1'b1;
        end
      end
    end
  end

  `LHS_ASSERT(a_one_slot_per_part, !slot_shared, clk_i, rst_ni)
`endif

endmodule
