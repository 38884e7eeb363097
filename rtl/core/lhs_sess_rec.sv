// =============================================================================
// lhs_sess_rec.sv
// Records, memory result slot and credit of one row
// =============================================================================

`include "lhs_assert.svh"

module lhs_sess_rec
  import lhs_pkg::*;
  import lhs_dma_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Session
  input logic                   clear_i,
  input sess_kind_e             kind_i,
  input launch_e                launch_i,
  input logic       [TAG_W-1:0] tag_i,
  input status_e                status_i,
  input logic                   record_i,
  input logic                   link_up_i,

  // Engine words of the session
  input logic        result_i,
  input logic        mem_result_i,
  input logic        repair_i,
  input logic [63:0] payload_i,

  // Memory results still to come
  input logic                   expect_i,
  input logic [MEM_COUNT_W-1:0] expect_count_i,
  input logic                   lost_i,

  output logic [2:0] result_cnt_o,
  output logic       results_arrived_o,

  // Records towards the log
  output logic      rec_pend_o,
  output sess_rec_t rec_o,
  input  logic      rec_load_i,
  input  logic      rec_accept_i,
  output logic      accepted_o,

  // Result credit towards the engine
  output logic mem_cred_pend_o,
  input  logic mem_cred_wr_i
);

  // ===========================================================================
  // Kept fields
  // ===========================================================================

  // The row fills the tag, partition, kind and launch kind of a record
  // itself, and the reserved fields are 0, so only the other fields of the
  // engine's words are kept.
  localparam lhs_record_t LOGIC_KEEP = '{
      signature: '1,
      flush_chain: '1,
      windows: '1,
      fail_window: '1,
      stalls: '1,
      throttles: '1,
      cycles: '1,
      patterns: '1,
      launch: LAUNCH_LOC,
      flush_run: 1'b1,
      flush_pass: 1'b1,
      pass: 1'b1,
      status: status_e'('1),
      default: '0
  };

  // Word 3 of a memory session holds its RESULT word whole
  localparam lhs_mem_record_t MEM_KEEP = '{
      fail_bits: '1,
      repair: '1,
      bad_spares: '1,
      reruns: '1,
      fail_background: background_e'('1),
      fail_op: '1,
      fail_element: '1,
      fail_addr: '1,
      fail_count: '1,
      index: '1,
      outcome: mem_outcome_e'('1),
      id: '1,
      kind: KIND_LOGIC,
      default: '0
  };

  localparam int unsigned RESULT_WORD = 3;
  localparam int unsigned MEM_BEATS = 3;

  // ===========================================================================
  // State
  // ===========================================================================

  logic [RECORD_BEATS-1:0][63:0] words_q, words_d;
  logic [2:0] result_cnt_q, result_cnt_d;
  logic [1:0] beat_q, beat_d;
  logic full_q, full_d;
  logic [MEM_COUNT_W-1:0] tested_q, tested_d;
  logic [MEM_COUNT_W-1:0] repaired_q, repaired_d;
  logic [MEM_COUNT_W-1:0] unrepairable_q, unrepairable_d;
  logic [MEM_COUNT_W-1:0] failed_q, failed_d;
  logic not_pass_valid_q, not_pass_valid_d;
  logic [MEM_IDX_W-1:0] first_not_pass_q, first_not_pass_d;
  logic unverified_valid_q, unverified_valid_d;
  logic [MEM_IDX_W-1:0] unverified_index_q, unverified_index_d;
  lhs_repair_t unverified_q, unverified_d;
  logic known_q, known_d;
  logic [MEM_COUNT_W-1:0] expected_q, expected_d;
  logic lost_q, lost_d;
  logic loaded_q, loaded_d;
  logic accepted_q, accepted_d;
  logic cred_pend_q, cred_pend_d;
  logic                                  take;
  logic                                  last_beat;
  logic                                  results_done;

  logic                                  memory;
  lhs_mem_record_t                       held;
  repair_msg_t                           repair_msg;
  logic            [RECORD_BEATS*64-1:0] keep;

  // The log taking a memory record frees the slot, which the engine learns
  // from one more credit. Any other record taken is the session's own.
  assign memory     = (kind_i == KIND_MEMORY);
  assign take       = rec_accept_i && full_q;
  assign last_beat  = mem_result_i && (beat_q == 2'(MEM_BEATS));
  assign held       = lhs_mem_record_t'({64'd0, words_q[MEM_BEATS-1:0]});
  assign repair_msg = repair_msg_t'(payload_i);
  assign keep       = memory ? {64'hFFFF_FFFF_FFFF_FFFF, MEM_KEEP[MEM_BEATS*64-1:0]} : LOGIC_KEEP;

  // ===========================================================================
  // Next state
  // ===========================================================================

  always_comb begin
    words_d            = words_q;
    result_cnt_d       = result_cnt_q;
    beat_d             = beat_q;
    full_d             = full_q;
    tested_d           = tested_q;
    repaired_d         = repaired_q;
    unrepairable_d     = unrepairable_q;
    failed_d           = failed_q;
    not_pass_valid_d   = not_pass_valid_q;
    first_not_pass_d   = first_not_pass_q;
    unverified_valid_d = unverified_valid_q;
    unverified_index_d = unverified_index_q;
    unverified_d       = unverified_q;
    known_d            = known_q;
    expected_d         = expected_q;
    lost_d             = lost_q;
    loaded_d           = (loaded_q || rec_load_i) && !take;
    accepted_d         = accepted_q || (rec_accept_i && !full_q);
    cred_pend_d        = (cred_pend_q && !mem_cred_wr_i) || take;

    // A logic session keeps four RESULT words, a memory session one. A word
    // past those leaves the count above, so DONE reports it.
    if (result_i) begin
      if (memory && result_cnt_q == '0) begin
        words_d[RESULT_WORD] = payload_i;
      end else if (!memory && result_cnt_q < 3'(RESULT_WORDS)) begin
        words_d[result_cnt_q[1:0]] = payload_i;
      end
      if (result_cnt_q <= 3'(RESULT_WORDS)) begin
        result_cnt_d = result_cnt_q + 3'd1;
      end
    end

    // Memory result slot, beat 3 reserved. The kept repair word goes only
    // with the last beat, because a result cut short by a link fall is
    // dropped and its memory still runs on that word.
    if (mem_result_i) begin
      if (beat_q < 2'(MEM_BEATS)) begin
        words_d[beat_q] = payload_i;
      end
      if (last_beat) begin
        beat_d = '0;
        full_d = 1'b1;
        if (unverified_valid_q && held.index == unverified_index_q) begin
          unverified_valid_d = 1'b0;
        end
      end else begin
        beat_d = beat_q + 2'd1;
      end
    end

    if (repair_i) begin
      unverified_valid_d = 1'b1;
      unverified_index_d = repair_msg.index;
      unverified_d       = repair_msg.word;
    end

    if (take) begin
      full_d   = 1'b0;
      tested_d = tested_q + MEM_COUNT_W'(1);
      unique case (held.outcome)
        MEM_REPAIRED:     repaired_d = repaired_q + MEM_COUNT_W'(1);
        MEM_UNREPAIRABLE: unrepairable_d = unrepairable_q + MEM_COUNT_W'(1);
        MEM_FAIL:         failed_d = failed_q + MEM_COUNT_W'(1);
        default: begin
        end
      endcase
      if (held.outcome != MEM_PASS && !not_pass_valid_q) begin
        not_pass_valid_d = 1'b1;
        first_not_pass_d = held.index;
      end
    end

    if (expect_i) begin
      known_d    = 1'b1;
      expected_d = expect_count_i;
    end

    // After a link loss only a complete result is still written
    if (lost_i) begin
      lost_d = 1'b1;
      beat_d = '0;
    end

    // Nothing is sent on a link that is down
    if (!link_up_i) begin
      cred_pend_d = 1'b0;
    end

    if (clear_i) begin
      loaded_d           = 1'b0;
      accepted_d         = 1'b0;
      cred_pend_d        = 1'b0;
      words_d            = '0;
      result_cnt_d       = '0;
      beat_d             = '0;
      full_d             = 1'b0;
      tested_d           = '0;
      repaired_d         = '0;
      unrepairable_d     = '0;
      failed_d           = '0;
      not_pass_valid_d   = 1'b0;
      first_not_pass_d   = '0;
      unverified_valid_d = 1'b0;
      unverified_index_d = '0;
      unverified_d       = '0;
      known_d            = 1'b0;
      expected_d         = '0;
      lost_d             = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q            <= '0;
      result_cnt_q       <= '0;
      beat_q             <= '0;
      full_q             <= 1'b0;
      tested_q           <= '0;
      repaired_q         <= '0;
      unrepairable_q     <= '0;
      failed_q           <= '0;
      not_pass_valid_q   <= 1'b0;
      first_not_pass_q   <= '0;
      unverified_valid_q <= 1'b0;
      unverified_index_q <= '0;
      unverified_q       <= '0;
      known_q            <= 1'b0;
      expected_q         <= '0;
      lost_q             <= 1'b0;
      loaded_q           <= 1'b0;
      accepted_q         <= 1'b0;
      cred_pend_q        <= 1'b0;
    end else begin
      words_q            <= words_d & keep;
      result_cnt_q       <= result_cnt_d;
      beat_q             <= beat_d;
      full_q             <= full_d;
      tested_q           <= tested_d;
      repaired_q         <= repaired_d;
      unrepairable_q     <= unrepairable_d;
      failed_q           <= failed_d;
      not_pass_valid_q   <= not_pass_valid_d;
      first_not_pass_q   <= first_not_pass_d;
      unverified_valid_q <= unverified_valid_d;
      unverified_index_q <= unverified_index_d;
      unverified_q       <= unverified_d;
      known_q            <= known_d;
      expected_q         <= expected_d;
      lost_q             <= lost_d;
      loaded_q           <= loaded_d;
      accepted_q         <= accepted_d;
      cred_pend_q        <= cred_pend_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign result_cnt_o = result_cnt_q;
  assign accepted_o = accepted_q;
  assign mem_cred_pend_o = cred_pend_q;

  // Every counted result arrived, and every one taken by the log. A result
  // arrives only into an empty slot, so the results taken and the one held
  // count every whole result.
  assign results_arrived_o = lost_q || (known_q && (tested_q + MEM_COUNT_W'(full_q) >= expected_q));
  assign results_done = !full_q && (lost_q || (known_q && (tested_q >= expected_q)));

  // A held memory result goes ahead of the session record, which waits for
  // every result counted at the session's end.
  assign rec_pend_o = !loaded_q && !accepted_q
                   && (full_q || (record_i && (!memory || results_done)));

  // The command's launch kind goes into beat 0 of a logic record whatever its
  // status, so the session table reads it from there for every record.
  lhs_record_t logic_words;

  always_comb begin
    logic_words            = lhs_record_t'(words_q);
    logic_words.launch     = launch_i;
    rec_o                  = '0;
    rec_o.kind             = kind_i;
    rec_o.session          = !full_q;
    rec_o.status           = status_i;
    rec_o.tag              = tag_i;
    rec_o.tested           = tested_q;
    rec_o.repaired         = repaired_q;
    rec_o.unrepairable     = unrepairable_q;
    rec_o.failed           = failed_q;
    rec_o.not_pass_valid   = not_pass_valid_q;
    rec_o.first_not_pass   = first_not_pass_q;
    rec_o.unverified_valid = unverified_valid_q;
    rec_o.words            = memory ? words_q : logic_words;
    if (unverified_valid_q) begin
      rec_o.unverified_index = unverified_index_q;
      rec_o.unverified       = unverified_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_slot_has_room, mem_result_i |-> !full_q, clk_i, rst_ni)
  `LHS_ASSERT(a_accept_loaded, rec_accept_i |-> loaded_q, clk_i, rst_ni)
  `LHS_ASSERT(a_load_pending, rec_load_i |-> rec_pend_o, clk_i, rst_ni)
  `LHS_ASSERT(a_memory_only, (mem_result_i || repair_i || full_q) |-> memory, clk_i, rst_ni)
  `LHS_ASSERT(a_one_credit, take |-> !cred_pend_q, clk_i, rst_ni)
  `LHS_ASSERT(a_record_stable, (loaded_q && !full_q) |=> ($stable(rec_o) || $past(clear_i)), clk_i,
              rst_ni)
  `LHS_ASSERT(a_mem_record_stable, (loaded_q && full_q) |=> $stable(words_q[MEM_BEATS-1:0]), clk_i,
              rst_ni)
  `LHS_ASSERT(a_no_result_after_loss, mem_result_i |-> !lost_q, clk_i, rst_ni)
  `LHS_ASSERT(a_one_result_in_slot, (beat_q != '0) |-> !full_q, clk_i, rst_ni)
  `LHS_ASSERT(a_unverified_kept,
              (unverified_valid_q && !unverified_valid_d) |-> (clear_i || last_beat), clk_i, rst_ni)

endmodule
