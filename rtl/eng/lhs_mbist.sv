// =============================================================================
// lhs_mbist.sv
// Memory BIST engine unit and its sequencer
// =============================================================================

`include "lhs_assert.svh"

module lhs_mbist
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Session configuration
  input  lhs_mbist_cfg_t                   cfg_i,
  input  logic                             load_i,
  input  logic                             entry_wr_valid_i,
  input  logic           [     SEED_W-1:0] entry_wr_data_i,
  input  logic                             run_i,
  input  logic                             stop_i,
  output logic                             done_o,
  output logic           [MEM_COUNT_W-1:0] results_o,

  // Rate
  input  rate_t rate_i,
  input  logic  rate_wait_i,
  output rate_t rate_o,
  output logic  apply_o,

  // Seed memory
  output logic                   ram_req_o,
  output logic                   ram_we_o,
  output logic [SEED_ADDR_W-1:0] ram_addr_o,
  output logic [     SEED_W-1:0] ram_wdata_o,
  input  logic [     SEED_W-1:0] ram_rdata_i,

  // Memory port, before the sequencer gate
  output logic                  mem_en_o,
  output logic [ MEM_IDX_W-1:0] mem_id_o,
  output logic [MEM_ADDR_W-1:0] mem_addr_o,
  output logic                  mem_we_o,
  output logic                  mem_re_o,
  output logic [MEM_DATA_W-1:0] mem_wdata_o,
  input  logic [MEM_DATA_W-1:0] mem_rdata_i,

  // Repair port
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
  input  logic        rep_busy_i,

  // Memory results
  input  logic                    credit_i,
  input  logic [MEM_CREDIT_W-1:0] credit_count_i,
  output logic                    res_valid_o,
  output logic [   PAYLOAD_W-1:0] res_data_o,
  input  logic                    res_ready_i,
  output logic                    res_pending_o,

  // Debug segment bits 223:176
  output logic [MBIST_DBG_W-1:0] dbg_o
);

  typedef enum logic [2:0] {
    PHASE_IDLE     = 3'd0,
    PHASE_LOAD     = 3'd1,
    PHASE_FIRST    = 3'd2,
    PHASE_ANALYSIS = 3'd3,
    PHASE_VERIFY   = 3'd4,
    PHASE_RESULT   = 3'd5,
    PHASE_DONE     = 3'd6
  } phase_e;

  localparam int unsigned ENTRY_WORDS = MDESC_ENTRY_WORDS * MEM_MAX;
  localparam int unsigned ENTRY_COUNT_W = $clog2(ENTRY_WORDS + 1);

  // ===========================================================================
  // Registers
  // ===========================================================================

  mbist_state_e                       state_q;
  mbist_state_e                       state_d;
  logic         [      MEM_IDX_W-1:0] index_q;
  logic         [  RESULT_WORD_W-1:0] word_q;
  logic         [    MEM_COUNT_W-1:0] results_q;
  logic         [  ENTRY_COUNT_W-1:0] entry_count_q;
  mem_outcome_e                       last_outcome_q;

  // Memory entry
  logic         [      MEM_IDX_W-1:0] id_q;
  logic         [MEM_ADDR_BITS_W-1:0] addr_bits_q;
  logic         [    MEM_WIDTH_W-1:0] width_q;
  logic         [ MEM_COL_LOG2_W-1:0] col_mux_log2_q;
  logic         [  SPARE_COUNT_W-1:0] spare_rows_q;
  logic         [  SPARE_COUNT_W-1:0] spare_ios_q;
  logic         [      MEM_LAT_W-1:0] latency_q;
  logic         [     MEM_ADDR_W-1:0] addr_mask_q;
  logic         [     MEM_DATA_W-1:0] width_mask_q;
  lhs_repair_t                        prior_q;

  // Decodes of the next state
  logic                               in_pass_q;
  logic                               start_q;
  logic                               init_q;
  logic                               analyze_q;
  logic                               counting_q;
  logic                               fail_past_q;

  // ===========================================================================
  // Units
  // ===========================================================================

  logic                               testing;
  logic                               halt;
  logic                               hold;
  logic                               en;
  logic                               quiet;
  logic                               cmp_busy;
  logic                               rd_flip;
  logic                               rd_alt;
  logic         [    MARCH_IDX_W-1:0] rd_elem;
  logic         [ MARCH_OP_IDX_W-1:0] rd_op;
  background_e                        rd_bg;
  logic         [     MEM_ADDR_W-1:0] step_addr;
  logic         [    MARCH_IDX_W-1:0] step_elem;

  logic                               fail;
  logic         [     MEM_ADDR_W-1:0] fail_addr;
  logic         [     MEM_ADDR_W-1:0] fail_row;
  logic         [     MEM_DATA_W-1:0] fail_bits;
  logic         [    MARCH_IDX_W-1:0] fail_elem;
  logic         [ MARCH_OP_IDX_W-1:0] fail_op;
  background_e                        fail_bg;

  logic                               bira_fail;
  logic                               bira_idle;
  logic                               bira_found;
  lhs_repair_t                        bira_word;
  logic         [   SPARE_MASK_W-1:0] bad;

  logic                               verify;
  logic                               first_run;
  logic                               pass_fail;
  logic                               to_result;
  logic                               no_repair;
  mem_outcome_e                       outcome;
  logic         [   FAIL_COUNT_W-1:0] fail_count;
  logic         [         SEED_W-1:0] beat;

  rate_t                              rate_in_force;
  logic                               drained;
  logic                               write_word;
  logic                               last_word;
  logic                               last_memory;
  mdesc_entry_t                       entry;

  assign testing = (state_q != MBIST_DONE) && (state_q != MBIST_STOPPED);
  assign halt    = stop_i || (state_q == MBIST_STOPPED) || (state_q == MBIST_IDLE);
  assign hold    = !run_i || rate_in_force.pause;
  assign en      = run_i && testing && !stop_i;

  lhs_mbist_march u_march (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .elem_i        (cfg_i.elem),
    .elements_i    (cfg_i.elements),
    .backgrounds_i (cfg_i.backgrounds),
    .order_i       (cfg_i.order),
    .addr_mask_i   (addr_mask_q),
    .col_mux_log2_i(col_mux_log2_q),
    .width_mask_i  (width_mask_q),
    .start_i       (start_q),
    .halt_i        (halt),
    .run_i         (run_i),
    .en_i          (en),
    .id_i          (id_q),
    .quiet_o       (quiet),
    .rate_i        (rate_i),
    .rate_wait_i   (rate_wait_i),
    .rate_o        (rate_in_force),
    .apply_o       (apply_o),
    .cmp_busy_i    (cmp_busy),
    .mem_en_o      (mem_en_o),
    .mem_id_o      (mem_id_o),
    .mem_addr_o    (mem_addr_o),
    .mem_we_o      (mem_we_o),
    .mem_re_o      (mem_re_o),
    .mem_wdata_o   (mem_wdata_o),
    .rd_flip_o     (rd_flip),
    .rd_alt_o      (rd_alt),
    .rd_elem_o     (rd_elem),
    .rd_op_o       (rd_op),
    .rd_bg_o       (rd_bg),
    .step_addr_o   (step_addr),
    .step_elem_o   (step_elem)
  );

  assign rate_o = rate_in_force;

  lhs_mbist_cmp u_cmp (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .latency_i     (latency_q),
    .col_mux_log2_i(col_mux_log2_q),
    .width_mask_i  (width_mask_q),
    .flush_i       (halt),
    .rd_i          (mem_re_o),
    .rd_flip_i     (rd_flip),
    .rd_alt_i      (rd_alt),
    .rd_addr_i     (mem_addr_o),
    .rd_elem_i     (rd_elem),
    .rd_op_i       (rd_op),
    .rd_bg_i       (rd_bg),
    .mem_rdata_i   (mem_rdata_i),
    .busy_o        (cmp_busy),
    .fail_o        (fail),
    .fail_addr_o   (fail_addr),
    .fail_row_o    (fail_row),
    .fail_bits_o   (fail_bits),
    .fail_elem_o   (fail_elem),
    .fail_op_o     (fail_op),
    .fail_bg_o     (fail_bg)
  );

  // Only the runs of the first pass feed the analysis
  assign bira_fail = fail && analyze_q;

  lhs_bira u_bira (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .init_i      (init_q),
    .prior_i     (prior_q),
    .spare_rows_i(spare_rows_q),
    .spare_ios_i (spare_ios_q),
    .bad_i       (bad),
    .fail_valid_i(bira_fail),
    .fail_row_i  (fail_row),
    .fail_bits_i (fail_bits),
    .idle_o      (bira_idle),
    .found_o     (bira_found),
    .word_o      (bira_word)
  );

  // ===========================================================================
  // Seed memory access
  // ===========================================================================

  logic                   entry_write;
  logic [SEED_ADDR_W-1:0] entry_addr;
  logic                   own_req;
  logic                   own_gnt;
  logic                   own_we;
  logic [SEED_ADDR_W-1:0] own_addr;
  logic                   send_req;
  logic                   send_gnt;
  logic [SEED_ADDR_W-1:0] send_addr;

  // Entry words arrive before START and never wait, so they come first. The
  // unit's own entry reads and result writes come next, and the sender takes
  // the cycles left over.
  assign entry_write = entry_wr_valid_i
                     && (load_i || (entry_count_q < ENTRY_COUNT_W'(ENTRY_WORDS)));
  assign entry_addr = SEED_ADDR_W'(MEM_ENTRY_BASE) + (load_i ? '0 : SEED_ADDR_W'(entry_count_q));

  assign own_req     = ((state_q == MBIST_ENTRY0) && !hold) || (state_q == MBIST_ENTRY1)
                     || (state_q == MBIST_RESULT);
  assign own_gnt = own_req && !entry_write;
  assign own_we = (state_q == MBIST_RESULT);
  assign send_gnt = send_req && !entry_write && !own_req;

  always_comb begin
    unique case (state_q)
      MBIST_ENTRY0: own_addr = SEED_ADDR_W'(MEM_ENTRY_BASE) + SEED_ADDR_W'({index_q, 1'b0});
      MBIST_ENTRY1: own_addr = SEED_ADDR_W'(MEM_ENTRY_BASE) + SEED_ADDR_W'({index_q, 1'b1});
      default:      own_addr = SEED_ADDR_W'(MEM_RESULT_BASE) + SEED_ADDR_W'({index_q, word_q});
    endcase
  end

  assign ram_req_o   = entry_write || own_gnt || send_gnt;
  assign ram_we_o    = entry_write || (own_gnt && own_we);
  assign ram_addr_o  = entry_write ? entry_addr : (own_req ? own_addr : send_addr);

  // Entry words never meet a result write (a_no_entry_write_in_access), so
  // the write data follows the state rather than the late entry valid
  assign ram_wdata_o = own_we ? beat : entry_wr_data_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_count_q <= '0;
    end else if (load_i) begin
      entry_count_q <= entry_write ? ENTRY_COUNT_W'(1) : '0;
    end else if (entry_write) begin
      entry_count_q <= entry_count_q + 1'b1;
    end
  end

  // ===========================================================================
  // Repair flow and memory result
  // ===========================================================================

  lhs_mbist_rep u_rep (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .state_i        (state_q),
    .load_i         (load_i),
    .en_i           (en),
    .hold_i         (hold),
    .halt_i         (halt),
    .drained_i      (drained),
    .counting_i     (counting_q),
    .repair_i       (cfg_i.repair),
    .verify_o       (verify),
    .first_run_o    (first_run),
    .pass_fail_o    (pass_fail),
    .to_result_o    (to_result),
    .no_repair_o    (no_repair),
    .outcome_o      (outcome),
    .fail_count_o   (fail_count),
    .id_i           (id_q),
    .index_i        (index_q),
    .prior_i        (prior_q),
    .entry_prior_i  (lhs_repair_t'(ram_rdata_i[REPAIR_W-1:0])),
    .word_i         (word_q),
    .fail_i         (fail),
    .fail_addr_i    (fail_addr),
    .fail_row_i     (fail_row),
    .fail_bits_i    (fail_bits),
    .fail_elem_i    (fail_elem),
    .fail_op_i      (fail_op),
    .fail_bg_i      (fail_bg),
    .bira_idle_i    (bira_idle),
    .bira_found_i   (bira_found),
    .bira_word_i    (bira_word),
    .bad_o          (bad),
    .rep_we_o       (rep_we_o),
    .rep_id_o       (rep_id_o),
    .rep_data_o     (rep_data_o),
    .rep_new_o      (rep_new_o),
    .rep_verified_o (rep_verified_o),
    .rep_msg_valid_o(rep_msg_valid_o),
    .rep_msg_o      (rep_msg_o),
    .rep_msg_ready_i(rep_msg_ready_i),
    .rep_msg_freed_i(rep_msg_freed_i),
    .beat_o         (beat)
  );

  lhs_mbist_res u_res (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .load_i        (load_i),
    .results_i     (results_q),
    .credit_i      (credit_i),
    .credit_count_i(credit_count_i),
    .rd_req_o      (send_req),
    .rd_addr_o     (send_addr),
    .rd_gnt_i      (send_gnt),
    .rd_data_i     (ram_rdata_i),
    .res_valid_o   (res_valid_o),
    .res_data_o    (res_data_o),
    .res_ready_i   (res_ready_i),
    .res_pending_o (res_pending_o)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  assign drained     = quiet && !cmp_busy && !fail && !fail_past_q;
  assign write_word  = (state_q == MBIST_RESULT) && own_gnt;
  assign last_word   = write_word && (word_q == RESULT_WORD_W'(RESULT_WORDS - 1));
  assign last_memory = ({1'b0, index_q} + 1'b1) >= cfg_i.count;
  assign entry       = mdesc_entry_t'(ram_rdata_i);

  always_comb begin
    state_d = state_q;

    unique case (state_q)
      MBIST_IDLE: begin
        if (!hold) begin
          state_d = (cfg_i.count == '0) ? MBIST_DONE : MBIST_ENTRY0;
        end
      end

      MBIST_ENTRY0: begin
        if (own_gnt) begin
          state_d = MBIST_ENTRY1;
        end
      end

      MBIST_ENTRY1: begin
        state_d = own_gnt ? MBIST_ENTRY2 : MBIST_ENTRY0;
      end

      MBIST_ENTRY2: begin
        state_d = MBIST_LOAD;
      end

      MBIST_LOAD: begin
        if (en && !hold) begin
          state_d = MBIST_WRITE;
        end
      end

      // The port takes the word a few edges later, once the synchronized
      // engine reset has shown that no reset struck its capture
      MBIST_WRITE: begin
        if (!rep_we_o && !rep_busy_i) begin
          state_d = to_result ? MBIST_RESULT : MBIST_START;
        end
      end

      MBIST_START: begin
        state_d = MBIST_PASS;
      end

      MBIST_PASS: begin
        if (drained) begin
          if (!verify) begin
            state_d = MBIST_ANALYZE;
          end else if (!pass_fail) begin
            state_d = MBIST_RESULT;
          end else begin
            state_d = MBIST_LOAD;
          end
        end
      end

      MBIST_ANALYZE: begin
        if (bira_idle) begin
          state_d = (!pass_fail || !cfg_i.repair || no_repair) ? MBIST_RESULT : MBIST_MSG;
        end
      end

      MBIST_MSG: begin
        if (rep_msg_valid_o && rep_msg_ready_i) begin
          state_d = MBIST_SENT;
        end
      end

      // The new word waits until the central side has read its message
      MBIST_SENT: begin
        if (rep_msg_freed_i) begin
          state_d = MBIST_LOAD;
        end
      end

      MBIST_RESULT: begin
        if (last_word) begin
          state_d = last_memory ? MBIST_DONE : MBIST_ENTRY0;
        end
      end

      default: begin
        state_d = state_q;
      end
    endcase

    if (stop_i && (state_q != MBIST_DONE)) begin
      state_d = MBIST_STOPPED;
    end
    if (load_i) begin
      state_d = MBIST_IDLE;
    end
  end

  // Decodes of the next state, so the wide loads that follow a pass start or
  // a fail have a register at their root. The verify and first-run flags
  // never change on the way into START or PASS, so they are read as they are.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= MBIST_IDLE;
      in_pass_q   <= 1'b0;
      start_q     <= 1'b0;
      init_q      <= 1'b0;
      analyze_q   <= 1'b0;
      counting_q  <= 1'b0;
      fail_past_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      in_pass_q   <= (state_d == MBIST_PASS);
      start_q     <= (state_d == MBIST_START);
      init_q      <= (state_d == MBIST_START) && !verify;
      analyze_q   <= (state_d == MBIST_PASS) && !verify;
      counting_q  <= (state_d == MBIST_PASS) && !verify && first_run;
      fail_past_q <= fail;
    end
  end

  // ===========================================================================
  // Memory under test
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q        <= '0;
      word_q         <= '0;
      results_q      <= '0;
      id_q           <= '0;
      addr_bits_q    <= '0;
      width_q        <= '0;
      col_mux_log2_q <= '0;
      spare_rows_q   <= '0;
      spare_ios_q    <= '0;
      latency_q      <= MEM_LAT_W'(1);
      addr_mask_q    <= '0;
      width_mask_q   <= '0;
      prior_q        <= '0;
      last_outcome_q <= MEM_PASS;
    end else if (load_i) begin
      index_q        <= '0;
      word_q         <= '0;
      results_q      <= '0;
      last_outcome_q <= MEM_PASS;
    end else begin
      if (state_q == MBIST_ENTRY1) begin
        id_q           <= entry.id;
        addr_bits_q    <= entry.addr_bits;
        width_q        <= entry.width;
        col_mux_log2_q <= entry.col_mux_log2;
        spare_rows_q   <= entry.spare_rows;
        spare_ios_q    <= entry.spare_ios;
        latency_q      <= entry.latency;
      end

      if (state_q == MBIST_ENTRY2) begin
        prior_q <= lhs_repair_t'(ram_rdata_i[REPAIR_W-1:0]);
        for (int b = 0; b < MEM_ADDR_W; b++) begin
          addr_mask_q[b] <= (MEM_ADDR_BITS_W'(b) < addr_bits_q);
        end
        for (int b = 0; b < MEM_DATA_W; b++) begin
          width_mask_q[b] <= (MEM_WIDTH_W'(b) < width_q);
        end
      end

      if (write_word) begin
        word_q <= word_q + 1'b1;
      end
      if (last_word) begin
        results_q      <= results_q + 1'b1;
        last_outcome_q <= outcome;
        if (!last_memory) begin
          index_q <= index_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Status and debug
  // ===========================================================================

  phase_e phase;

  always_comb begin
    unique case (state_q)
      MBIST_ENTRY0, MBIST_ENTRY1, MBIST_ENTRY2, MBIST_LOAD, MBIST_WRITE, MBIST_MSG, MBIST_SENT:
      phase = PHASE_LOAD;
      MBIST_START, MBIST_PASS: phase = verify ? PHASE_VERIFY : PHASE_FIRST;
      MBIST_ANALYZE: phase = PHASE_ANALYSIS;
      MBIST_RESULT: phase = PHASE_RESULT;
      MBIST_DONE: phase = PHASE_DONE;
      default: phase = PHASE_IDLE;
    endcase
  end

  assign done_o    = (state_q == MBIST_DONE);
  assign results_o = results_q;

  assign dbg_o     = {3'd0, last_outcome_q, phase, fail_count, step_addr, 1'b0, step_elem, index_q};

  // Reserved entry bits, zero after the descriptor check
  logic unused_entry;

  assign unused_entry = ^{entry.reserved, entry.reserved_b, entry.reserved_c, entry.reserved_d,
                          entry.reserved_e, entry.reserved_f, entry.reserved_g};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT_I(a_no_we_and_re, !(mem_we_o && mem_re_o), clk_i, rst_ni)
  `LHS_ASSERT_I(
      a_port_zero_without_en,
      mem_en_o || !(mem_we_o || mem_re_o || (|mem_addr_o) || (|mem_wdata_o) || (|mem_id_o)), clk_i,
      rst_ni)
  `LHS_ASSERT_I(a_repair_write_alone, !rep_we_o || (mem_en_o && !mem_we_o && !mem_re_o), clk_i,
                rst_ni)
  `LHS_ASSERT(a_no_entry_write_in_access, entry_wr_valid_i |-> !own_req, clk_i, rst_ni)
  `LHS_ASSERT_I(a_fails_in_pass, !fail || (state_q == MBIST_PASS), clk_i, rst_ni)
  `LHS_ASSERT_I(a_in_pass_decode, in_pass_q == (state_q == MBIST_PASS), clk_i, rst_ni)
  `LHS_ASSERT_I(a_start_decode, start_q == (state_q == MBIST_START), clk_i, rst_ni)
  `LHS_ASSERT_I(a_init_decode, init_q == ((state_q == MBIST_START) && !verify), clk_i, rst_ni)
  `LHS_ASSERT_I(a_analyze_decode, analyze_q == (in_pass_q && !verify), clk_i, rst_ni)
  `LHS_ASSERT_I(a_counting_decode, counting_q == (analyze_q && first_run), clk_i, rst_ni)
  `LHS_ASSERT_I(a_results_bounded,
                !testing || (state_q == MBIST_IDLE) || (results_q < cfg_i.count), clk_i, rst_ni)
  `LHS_ASSERT(a_done_stable, done_o && !load_i |=> done_o, clk_i, rst_ni)
  `LHS_ASSERT(a_port_takes_write, rep_we_o && !stop_i |=> rep_busy_i, clk_i, rst_ni)
  `LHS_ASSERT(a_stop_quiets_port, stop_i |=> !mem_en_o && !mem_we_o && !mem_re_o && !rep_we_o,
              clk_i, rst_ni)

endmodule
