// =============================================================================
// lhs_mbist_rep.sv
// Repair flow and memory result of the memory BIST
// =============================================================================

`include "lhs_assert.svh"

module lhs_mbist_rep
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Sequencer
  input  mbist_state_e                    state_i,
  input  logic                            load_i,
  input  logic                            en_i,
  input  logic                            hold_i,
  input  logic                            halt_i,
  input  logic                            drained_i,
  input  logic                            counting_i,
  input  logic                            repair_i,
  output logic                            verify_o,
  output logic                            first_run_o,
  output logic                            pass_fail_o,
  output logic                            to_result_o,
  output logic                            no_repair_o,
  output mem_outcome_e                    outcome_o,
  output logic         [FAIL_COUNT_W-1:0] fail_count_o,

  // Memory under test
  input logic        [    MEM_IDX_W-1:0] id_i,
  input logic        [    MEM_IDX_W-1:0] index_i,
  input lhs_repair_t                     prior_i,
  input lhs_repair_t                     entry_prior_i,
  input logic        [RESULT_WORD_W-1:0] word_i,

  // Compared reads
  input logic                             fail_i,
  input logic        [    MEM_ADDR_W-1:0] fail_addr_i,
  input logic        [    MEM_ADDR_W-1:0] fail_row_i,
  input logic        [    MEM_DATA_W-1:0] fail_bits_i,
  input logic        [   MARCH_IDX_W-1:0] fail_elem_i,
  input logic        [MARCH_OP_IDX_W-1:0] fail_op_i,
  input background_e                      fail_bg_i,

  // Repair analysis
  input  logic                           bira_idle_i,
  input  logic                           bira_found_i,
  input  lhs_repair_t                    bira_word_i,
  output logic        [SPARE_MASK_W-1:0] bad_o,

  // Repair port, and whether the word written is new or verified
  output logic                        rep_we_o,
  output logic        [MEM_IDX_W-1:0] rep_id_o,
  output lhs_repair_t                 rep_data_o,
  output logic                        rep_new_o,
  output logic                        rep_verified_o,

  // REPAIR message
  output logic        rep_msg_valid_o,
  output repair_msg_t rep_msg_o,
  input  logic        rep_msg_ready_i,
  input  logic        rep_msg_freed_i,

  // Result word for the seed memory
  output logic [SEED_W-1:0] beat_o
);

  // What follows a repair load
  typedef enum logic [1:0] {
    NEXT_FIRST  = 2'd0,
    NEXT_VERIFY = 2'd1,
    NEXT_RESULT = 2'd2
  } after_load_e;

  localparam int unsigned RERUN_W = 3;

  // ===========================================================================
  // Registers
  // ===========================================================================

  lhs_repair_t                       new_word_q;
  lhs_repair_t                       load_word_q;
  lhs_repair_t                       loaded_word_q;
  after_load_e                       after_q;
  logic                              verify_q;
  logic                              first_run_q;
  logic                              pass_fail_q;
  logic         [  SPARE_MASK_W-1:0] marked_q;
  logic                              prior_fail_q;
  logic         [  SPARE_MASK_W-1:0] bad_q;
  logic         [       RERUN_W-1:0] reruns_q;
  mem_outcome_e                      outcome_q;

  logic         [  FAIL_COUNT_W-1:0] fail_count_q;
  logic                              first_open_q;
  logic         [    MEM_ADDR_W-1:0] first_addr_q;
  logic         [   MARCH_IDX_W-1:0] first_elem_q;
  logic         [MARCH_OP_IDX_W-1:0] first_op_q;
  background_e                       first_bg_q;
  logic         [    MEM_DATA_W-1:0] first_bits_q;

  logic                              rep_we_q;
  logic         [     MEM_IDX_W-1:0] rep_id_q;
  lhs_repair_t                       rep_data_q;
  logic                              rep_new_q;
  logic                              verified_q;
  logic                              msg_valid_q;
  repair_msg_t                       msg_q;

  logic                              no_repair;

  assign no_repair = !bira_found_i || (bira_word_i == prior_i);

  // ===========================================================================
  // Verify fails
  // ===========================================================================

  // A verify fail in a row of the new word is in that spare row, because the
  // spare row wins over a spare IO. Only outside those rows do the failing
  // bits fall in the word's spare IOs. Spares that PRIOR assigned stay put.
  logic [MEM_SPARES_MAX-1:0] row_hit;
  logic [MEM_SPARES_MAX-1:0] io_hit;
  logic [MEM_SPARES_MAX-1:0] prior_row;
  logic [MEM_SPARES_MAX-1:0] prior_io;
  logic [  SPARE_MASK_W-1:0] marks;
  logic                      marks_prior;
  logic                      new_bad;

  always_comb begin
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      row_hit[n]   = new_word_q.row[n].valid && (fail_row_i == new_word_q.row[n].row);
      io_hit[n]    = new_word_q.io[n].valid && fail_bits_i[new_word_q.io[n].bit_index];
      prior_row[n] = prior_i.row[n].valid;
      prior_io[n]  = prior_i.io[n].valid;
    end
    if (|row_hit) begin
      marks       = {{MEM_SPARES_MAX{1'b0}}, row_hit & ~prior_row};
      marks_prior = |(row_hit & prior_row);
    end else begin
      marks       = {io_hit & ~prior_io, {MEM_SPARES_MAX{1'b0}}};
      marks_prior = |(io_hit & prior_io);
    end
  end

  assign new_bad = (marked_q & ~bad_q) != '0;

  // ===========================================================================
  // Repair flow
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_word_q    <= '0;
      load_word_q   <= '0;
      loaded_word_q <= '0;
      after_q       <= NEXT_FIRST;
      verify_q      <= 1'b0;
      first_run_q   <= 1'b0;
      pass_fail_q   <= 1'b0;
      marked_q      <= '0;
      prior_fail_q  <= 1'b0;
      bad_q         <= '0;
      reruns_q      <= '0;
      outcome_q     <= MEM_PASS;
    end else begin
      unique case (state_i)
        MBIST_ENTRY1: begin
          verify_q    <= 1'b0;
          first_run_q <= 1'b1;
          bad_q       <= '0;
          reruns_q    <= '0;
          outcome_q   <= MEM_PASS;
          after_q     <= NEXT_FIRST;
        end

        MBIST_ENTRY2: begin
          load_word_q   <= entry_prior_i;
          loaded_word_q <= entry_prior_i;
        end

        MBIST_LOAD: begin
          if (en_i && !hold_i) begin
            loaded_word_q <= load_word_q;
          end
        end

        MBIST_START: begin
          pass_fail_q  <= 1'b0;
          marked_q     <= '0;
          prior_fail_q <= 1'b0;
        end

        MBIST_PASS: begin
          if (fail_i) begin
            pass_fail_q <= 1'b1;
            if (verify_q) begin
              marked_q     <= marked_q | marks;
              prior_fail_q <= prior_fail_q || marks_prior;
            end
          end

          // End of a verify pass: repaired, rerun without the bad spares, or
          // back to PRIOR
          if (drained_i && verify_q) begin
            if (!pass_fail_q) begin
              outcome_q <= MEM_REPAIRED;
            end else begin
              load_word_q <= prior_i;
              bad_q       <= bad_q | marked_q;
              if (new_bad && !prior_fail_q) begin
                reruns_q <= (reruns_q == '1) ? reruns_q : reruns_q + 1'b1;
                verify_q <= 1'b0;
                after_q  <= NEXT_FIRST;
              end else begin
                outcome_q <= MEM_UNREPAIRABLE;
                after_q   <= NEXT_RESULT;
              end
            end
          end
        end

        MBIST_ANALYZE: begin
          if (bira_idle_i) begin
            first_run_q <= 1'b0;
            if (!pass_fail_q) begin
              outcome_q <= MEM_PASS;
            end else if (!repair_i) begin
              outcome_q <= MEM_FAIL;
            end else if (no_repair) begin
              outcome_q <= MEM_UNREPAIRABLE;
            end else begin
              verify_q <= 1'b1;
              after_q  <= NEXT_VERIFY;
            end
          end

          // The words follow the analysis in every cycle, to keep the compare
          // with PRIOR off their enables. Only a verify pass reads the new
          // word, and ENTRY2 reloads the load word before any other repair.
          new_word_q  <= bira_word_i;
          load_word_q <= bira_word_i;
        end

        default: begin
        end
      endcase
    end
  end

  // ===========================================================================
  // First fail and fail count
  // ===========================================================================

  logic count_fail;

  assign count_fail = fail_i && counting_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_count_q <= '0;
      first_open_q <= 1'b1;
      first_addr_q <= '0;
      first_elem_q <= '0;
      first_op_q   <= '0;
      first_bg_q   <= BG_SOLID;
      first_bits_q <= '0;
    end else if (state_i == MBIST_ENTRY1) begin
      fail_count_q <= '0;
      first_open_q <= 1'b1;
      first_addr_q <= '0;
      first_elem_q <= '0;
      first_op_q   <= '0;
      first_bg_q   <= BG_SOLID;
      first_bits_q <= '0;
    end else if (count_fail) begin
      first_open_q <= 1'b0;
      if (fail_count_q != '1) begin
        fail_count_q <= fail_count_q + 1'b1;
      end
      if (first_open_q) begin
        first_addr_q <= fail_addr_i;
        first_elem_q <= fail_elem_i;
        first_op_q   <= fail_op_i;
        first_bg_q   <= fail_bg_i;
        first_bits_q <= fail_bits_i;
      end
    end
  end

  // ===========================================================================
  // Repair port and message
  // ===========================================================================

  logic rep_write;
  logic new_word;
  logic verified;
  logic to_msg;

  // The step from ANALYZE to MSG is written without the abort and reload
  // terms of the state decode, which the branch below applies first
  assign rep_write = (state_i == MBIST_LOAD) && en_i && !hold_i;
  assign new_word = (after_q == NEXT_VERIFY);
  assign verified = (state_i == MBIST_PASS) && drained_i && verify_q && !pass_fail_q;
  assign to_msg    = (state_i == MBIST_ANALYZE) && bira_idle_i && pass_fail_q && repair_i
                   && !no_repair;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_we_q    <= 1'b0;
      rep_id_q    <= '0;
      rep_data_q  <= '0;
      rep_new_q   <= 1'b0;
      verified_q  <= 1'b0;
      msg_valid_q <= 1'b0;
      msg_q       <= '0;
    end else begin
      rep_we_q   <= rep_write;
      rep_id_q   <= rep_write ? id_i : '0;
      rep_data_q <= rep_write ? load_word_q : '0;
      rep_new_q  <= rep_write && new_word;
      verified_q <= verified;

      // The message is dropped by an abort, since its word is never loaded
      if (halt_i || load_i || (msg_valid_q && rep_msg_ready_i)) begin
        msg_valid_q <= 1'b0;
      end else if (to_msg) begin
        msg_valid_q <= 1'b1;
      end

      // The payload is read only while valid, which ANALYZE never is, so it
      // is loaded there without the compare with PRIOR (a_no_msg_in_analysis)
      if (state_i == MBIST_ANALYZE) begin
        msg_q <= '{reserved: '0, index: index_i, word: bira_word_i};
      end
    end
  end

  // ===========================================================================
  // Memory result
  // ===========================================================================

  lhs_mem_record_t                                record;
  logic            [RESULT_WORDS-1:0][SEED_W-1:0] beats;

  always_comb begin
    record                 = '0;
    record.id              = id_i;
    record.outcome         = outcome_q;
    record.index           = index_i;
    record.fail_count      = fail_count_q;
    record.fail_addr       = first_addr_q;
    record.fail_element    = first_elem_q;
    record.fail_op         = first_op_q;
    record.fail_background = first_bg_q;
    record.reruns          = reruns_q;
    record.bad_spares      = bad_q;
    record.repair          = loaded_word_q;
    record.fail_bits       = first_bits_q;
  end

  assign beats           = record;
  assign beat_o          = beats[word_i];

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign verify_o        = verify_q;
  assign first_run_o     = first_run_q;
  assign pass_fail_o     = pass_fail_q;
  assign to_result_o     = (after_q == NEXT_RESULT);
  assign no_repair_o     = no_repair;
  assign outcome_o       = outcome_q;
  assign fail_count_o    = fail_count_q;
  assign bad_o           = bad_q;
  assign rep_we_o        = rep_we_q;
  assign rep_id_o        = rep_id_q;
  assign rep_data_o      = rep_data_q;
  assign rep_new_o       = rep_new_q;
  assign rep_verified_o  = verified_q;
  assign rep_msg_valid_o = msg_valid_q;
  assign rep_msg_o       = msg_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_msg_held,
              msg_valid_q && !rep_msg_ready_i && !halt_i && !load_i |=> msg_valid_q && $stable
              (msg_q), clk_i, rst_ni)
  `LHS_ASSERT_I(a_no_msg_in_analysis, !msg_valid_q || (state_i != MBIST_ANALYZE), clk_i, rst_ni)
  `LHS_ASSERT(a_fail_count_saturates,
              (fail_count_q == '1) && (state_i != MBIST_ENTRY1) && !load_i |=> fail_count_q == '1,
              clk_i, rst_ni)
  `LHS_ASSERT_I(a_first_open_decode, first_open_q == (fail_count_q == '0), clk_i, rst_ni)
  `LHS_ASSERT_I(a_new_word_after_read, !rep_write || !new_word || rep_msg_freed_i, clk_i, rst_ni)
  `LHS_ASSERT_I(a_new_word_decode, !rep_write || (new_word == (load_word_q != prior_i)), clk_i,
                rst_ni)
  `LHS_ASSERT_I(a_new_with_write, !rep_new_q || rep_we_q, clk_i, rst_ni)
  `LHS_ASSERT(a_verified_pulse, verified_q |=> !verified_q, clk_i, rst_ni)
  `LHS_ASSERT_I(a_repair_zero_between, rep_we_q || (!(|rep_id_q) && (rep_data_q == '0)), clk_i,
                rst_ni)

  // At most one memory holds a new word that is not verified, and only while
  // it is under test
`ifndef SYNTHESIS
  logic unverified_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unverified_q <= 1'b0;
    end else if (load_i || verified_q || (rep_we_q && !rep_new_q)) begin
      unverified_q <= 1'b0;
    end else if (rep_new_q) begin
      unverified_q <= 1'b1;
    end
  end

  `LHS_ASSERT_I(a_one_unverified, !rep_new_q || !unverified_q, clk_i, rst_ni)
  `LHS_ASSERT_I(a_verified_word_new, !verified_q || unverified_q, clk_i, rst_ni)
  `LHS_ASSERT_I(a_next_memory_verified, (state_i != MBIST_ENTRY1) || !unverified_q, clk_i, rst_ni)
`endif

endmodule
