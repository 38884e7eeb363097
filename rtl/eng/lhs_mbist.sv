// =============================================================================
// lhs_mbist.sv
// Memory BIST engine unit with repair flow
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
  input  logic           [           63:0] entry_wr_data_i,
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
  output logic [           63:0] ram_wdata_o,
  input  logic [           63:0] ram_rdata_i,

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

  // REPAIR message
  output logic        rep_msg_valid_o,
  output repair_msg_t rep_msg_o,
  input  logic        rep_msg_ready_i,

  // Memory results
  input  logic        credit_i,
  input  logic [ 7:0] credit_count_i,
  output logic        res_valid_o,
  output logic [63:0] res_data_o,
  input  logic        res_ready_i,
  output logic        res_pending_o,

  // Debug segment bits 223:176
  output logic [47:0] dbg_o
);

  // ===========================================================================
  // States
  // ===========================================================================

  typedef enum logic [3:0] {
    S_IDLE    = 4'd0,
    S_ENTRY0  = 4'd1,
    S_ENTRY1  = 4'd2,
    S_ENTRY2  = 4'd3,
    S_LOAD    = 4'd4,
    S_START   = 4'd5,
    S_PASS    = 4'd6,
    S_ANALYZE = 4'd7,
    S_MSG     = 4'd8,
    S_RESULT  = 4'd9,
    S_DONE    = 4'd10,
    S_STOPPED = 4'd11
  } state_e;

  // What follows a repair load
  typedef enum logic [1:0] {
    NEXT_FIRST  = 2'd0,
    NEXT_VERIFY = 2'd1,
    NEXT_RESULT = 2'd2
  } after_load_e;

  typedef enum logic [2:0] {
    PHASE_IDLE     = 3'd0,
    PHASE_LOAD     = 3'd1,
    PHASE_FIRST    = 3'd2,
    PHASE_ANALYSIS = 3'd3,
    PHASE_VERIFY   = 3'd4,
    PHASE_RESULT   = 3'd5,
    PHASE_DONE     = 3'd6
  } phase_e;

  localparam int unsigned ENTRY_COUNT_W = 6;
  localparam int unsigned ENTRY_WORDS = MDESC_ENTRY_WORDS * MEM_MAX;
  localparam int unsigned WORD_W = 2;
  localparam int unsigned RERUN_W = 3;

  // ===========================================================================
  // Registers
  // ===========================================================================

  state_e                             state_q;
  state_e                             state_d;
  logic         [      MEM_IDX_W-1:0] index_q;
  logic         [         WORD_W-1:0] word_q;
  logic         [    MEM_COUNT_W-1:0] results_q;
  logic         [  ENTRY_COUNT_W-1:0] entry_count_q;

  // Memory entry
  logic         [      MEM_IDX_W-1:0] id_q;
  logic         [MEM_ADDR_BITS_W-1:0] addr_bits_q;
  logic         [    MEM_WIDTH_W-1:0] width_q;
  logic         [                1:0] col_mux_log2_q;
  logic         [                1:0] spare_rows_q;
  logic         [                1:0] spare_ios_q;
  logic         [      MEM_LAT_W-1:0] latency_q;
  logic         [     MEM_ADDR_W-1:0] addr_mask_q;
  logic         [     MEM_DATA_W-1:0] width_mask_q;
  lhs_repair_t                        prior_q;

  // Repair flow
  lhs_repair_t                        new_word_q;
  lhs_repair_t                        load_word_q;
  lhs_repair_t                        loaded_word_q;
  after_load_e                        after_q;
  logic                               verify_q;
  logic                               first_run_q;
  logic                               pass_fail_q;
  logic         [   SPARE_MASK_W-1:0] marked_q;
  logic                               prior_fail_q;
  logic         [   SPARE_MASK_W-1:0] bad_q;
  logic         [        RERUN_W-1:0] reruns_q;
  mem_outcome_e                       outcome_q;
  mem_outcome_e                       last_outcome_q;
  logic                               fail_past_q;
  logic                               in_pass_q;
  logic                               start_q;
  logic                               init_q;
  logic                               analyze_q;
  logic                               counting_q;

  // First pass fails
  logic         [   FAIL_COUNT_W-1:0] fail_count_q;
  logic                               first_open_q;
  logic         [     MEM_ADDR_W-1:0] first_addr_q;
  logic         [    MARCH_IDX_W-1:0] first_elem_q;
  logic         [ MARCH_OP_IDX_W-1:0] first_op_q;
  background_e                        first_bg_q;
  logic         [     MEM_DATA_W-1:0] first_bits_q;

  // Repair port and message
  logic                               rep_we_q;
  logic         [      MEM_IDX_W-1:0] rep_id_q;
  lhs_repair_t                        rep_data_q;
  logic                               msg_valid_q;
  repair_msg_t                        msg_q;

  // ===========================================================================
  // Units
  // ===========================================================================

  logic                               testing;
  logic                               halt;
  logic                               hold;
  logic                               en;
  logic                               pass_start;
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

  logic                               bira_init;
  logic                               bira_fail;
  logic                               bira_idle;
  logic                               bira_found;
  lhs_repair_t                        bira_word;

  rate_t                              rate_in_force;

  assign testing    = (state_q != S_DONE) && (state_q != S_STOPPED);
  assign halt       = stop_i || (state_q == S_STOPPED) || (state_q == S_IDLE);
  assign hold       = !run_i || rate_in_force.pause;
  assign en         = run_i && testing && !stop_i;
  assign pass_start = start_q;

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
    .start_i       (pass_start),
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
  assign bira_init = init_q;
  assign bira_fail = fail && analyze_q;

  lhs_bira u_bira (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .init_i      (bira_init),
    .prior_i     (prior_q),
    .spare_rows_i(spare_rows_q),
    .spare_ios_i (spare_ios_q),
    .bad_i       (bad_q),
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
  logic [           63:0] beat;

  // Entry words arrive before START and never wait, so they come first. The
  // unit's own entry reads and result writes come next, and the sender takes
  // the cycles left over.
  assign entry_write = entry_wr_valid_i
                     && (load_i || (entry_count_q < ENTRY_COUNT_W'(ENTRY_WORDS)));
  assign entry_addr = SEED_ADDR_W'(MEM_ENTRY_BASE) + (load_i ? '0 : SEED_ADDR_W'(entry_count_q));

  assign own_req     = ((state_q == S_ENTRY0) && !hold) || (state_q == S_ENTRY1)
                     || (state_q == S_RESULT);
  assign own_gnt = own_req && !entry_write;
  assign own_we = (state_q == S_RESULT);
  assign send_gnt = send_req && !entry_write && !own_req;

  always_comb begin
    unique case (state_q)
      S_ENTRY0: own_addr = SEED_ADDR_W'(MEM_ENTRY_BASE) + SEED_ADDR_W'({index_q, 1'b0});
      S_ENTRY1: own_addr = SEED_ADDR_W'(MEM_ENTRY_BASE) + SEED_ADDR_W'({index_q, 1'b1});
      default:  own_addr = SEED_ADDR_W'(MEM_RESULT_BASE) + SEED_ADDR_W'({index_q, word_q});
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
  // Memory result
  // ===========================================================================

  lhs_mem_record_t                          record;
  logic            [RESULT_WORDS-1:0][63:0] beats;

  always_comb begin
    record                 = '0;
    record.id              = id_q;
    record.outcome         = outcome_q;
    record.index           = index_q;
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

  assign beats = record;
  assign beat  = beats[word_q];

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

  always_comb begin
    for (int n = 0; n < MEM_SPARES_MAX; n++) begin
      row_hit[n]   = new_word_q.row[n].valid && (fail_row == new_word_q.row[n].row);
      io_hit[n]    = new_word_q.io[n].valid && fail_bits[new_word_q.io[n].bit_index];
      prior_row[n] = prior_q.row[n].valid;
      prior_io[n]  = prior_q.io[n].valid;
    end
    if (|row_hit) begin
      marks       = {{MEM_SPARES_MAX{1'b0}}, row_hit & ~prior_row};
      marks_prior = |(row_hit & prior_row);
    end else begin
      marks       = {io_hit & ~prior_io, {MEM_SPARES_MAX{1'b0}}};
      marks_prior = |(io_hit & prior_io);
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic         drained;
  logic         new_bad;
  logic         no_repair;
  logic         write_word;
  logic         last_word;
  logic         last_memory;
  mdesc_entry_t entry;

  assign drained     = quiet && !cmp_busy && !fail && !fail_past_q;
  assign new_bad     = (marked_q & ~bad_q) != '0;
  assign no_repair   = !bira_found || (bira_word == prior_q);
  assign write_word  = (state_q == S_RESULT) && own_gnt;
  assign last_word   = write_word && (word_q == WORD_W'(RESULT_WORDS - 1));
  assign last_memory = ({1'b0, index_q} + 1'b1) >= cfg_i.count;
  assign entry       = mdesc_entry_t'(ram_rdata_i);

  always_comb begin
    state_d = state_q;

    unique case (state_q)
      S_IDLE: begin
        if (!hold) begin
          state_d = (cfg_i.count == '0) ? S_DONE : S_ENTRY0;
        end
      end

      S_ENTRY0: begin
        if (own_gnt) begin
          state_d = S_ENTRY1;
        end
      end

      S_ENTRY1: begin
        state_d = own_gnt ? S_ENTRY2 : S_ENTRY0;
      end

      S_ENTRY2: begin
        state_d = S_LOAD;
      end

      S_LOAD: begin
        if (en && !hold) begin
          state_d = (after_q == NEXT_RESULT) ? S_RESULT : S_START;
        end
      end

      S_START: begin
        state_d = S_PASS;
      end

      S_PASS: begin
        if (drained) begin
          if (!verify_q) begin
            state_d = S_ANALYZE;
          end else if (!pass_fail_q) begin
            state_d = S_RESULT;
          end else begin
            state_d = S_LOAD;
          end
        end
      end

      S_ANALYZE: begin
        if (bira_idle) begin
          state_d = (!pass_fail_q || !cfg_i.repair || no_repair) ? S_RESULT : S_MSG;
        end
      end

      S_MSG: begin
        if (msg_valid_q && rep_msg_ready_i) begin
          state_d = S_LOAD;
        end
      end

      S_RESULT: begin
        if (last_word) begin
          state_d = last_memory ? S_DONE : S_ENTRY0;
        end
      end

      default: begin
        state_d = state_q;
      end
    endcase

    if (stop_i && (state_q != S_DONE)) begin
      state_d = S_STOPPED;
    end
    if (load_i) begin
      state_d = S_IDLE;
    end
  end

  // Decodes of the next state, so the wide loads that follow a pass start or
  // a fail have a register at their root. The verify and first-run flags
  // never change on the way into START or PASS, so they are read as they are.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= S_IDLE;
      in_pass_q  <= 1'b0;
      start_q    <= 1'b0;
      init_q     <= 1'b0;
      analyze_q  <= 1'b0;
      counting_q <= 1'b0;
    end else begin
      state_q    <= state_d;
      in_pass_q  <= (state_d == S_PASS);
      start_q    <= (state_d == S_START);
      init_q     <= (state_d == S_START) && !verify_q;
      analyze_q  <= (state_d == S_PASS) && !verify_q;
      counting_q <= (state_d == S_PASS) && !verify_q && first_run_q;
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
      if (state_q == S_ENTRY1) begin
        id_q           <= entry.id;
        addr_bits_q    <= entry.addr_bits;
        width_q        <= entry.width;
        col_mux_log2_q <= entry.col_mux_log2;
        spare_rows_q   <= entry.spare_rows;
        spare_ios_q    <= entry.spare_ios;
        latency_q      <= entry.latency;
      end

      if (state_q == S_ENTRY2) begin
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
        last_outcome_q <= outcome_q;
        if (!last_memory) begin
          index_q <= index_q + 1'b1;
        end
      end
    end
  end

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
      fail_past_q   <= 1'b0;
    end else begin
      fail_past_q <= fail;

      unique case (state_q)
        S_ENTRY1: begin
          verify_q    <= 1'b0;
          first_run_q <= 1'b1;
          bad_q       <= '0;
          reruns_q    <= '0;
          outcome_q   <= MEM_PASS;
          after_q     <= NEXT_FIRST;
        end

        S_ENTRY2: begin
          load_word_q   <= lhs_repair_t'(ram_rdata_i[REPAIR_W-1:0]);
          loaded_word_q <= lhs_repair_t'(ram_rdata_i[REPAIR_W-1:0]);
        end

        S_LOAD: begin
          if (en && !hold) begin
            loaded_word_q <= load_word_q;
          end
        end

        S_START: begin
          pass_fail_q  <= 1'b0;
          marked_q     <= '0;
          prior_fail_q <= 1'b0;
        end

        S_PASS: begin
          if (fail) begin
            pass_fail_q <= 1'b1;
            if (verify_q) begin
              marked_q     <= marked_q | marks;
              prior_fail_q <= prior_fail_q || marks_prior;
            end
          end

          // End of a verify pass: repaired, rerun without the bad spares, or
          // back to PRIOR
          if (drained && verify_q) begin
            if (!pass_fail_q) begin
              outcome_q <= MEM_REPAIRED;
            end else begin
              load_word_q <= prior_q;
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

        S_ANALYZE: begin
          if (bira_idle) begin
            first_run_q <= 1'b0;
            if (!pass_fail_q) begin
              outcome_q <= MEM_PASS;
            end else if (!cfg_i.repair) begin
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
          new_word_q  <= bira_word;
          load_word_q <= bira_word;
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

  assign count_fail = fail && counting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_count_q <= '0;
      first_open_q <= 1'b1;
      first_addr_q <= '0;
      first_elem_q <= '0;
      first_op_q   <= '0;
      first_bg_q   <= BG_SOLID;
      first_bits_q <= '0;
    end else if (state_q == S_ENTRY1) begin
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
        first_addr_q <= fail_addr;
        first_elem_q <= fail_elem;
        first_op_q   <= fail_op;
        first_bg_q   <= fail_bg;
        first_bits_q <= fail_bits;
      end
    end
  end

  // ===========================================================================
  // Repair port and message
  // ===========================================================================

  logic rep_write;
  logic to_msg;

  // The step from ANALYZE to MSG is written without the abort and reload
  // terms of the state decode, which the branch below applies first
  assign rep_write = (state_q == S_LOAD) && en && !hold;
  assign to_msg = (state_q == S_ANALYZE) && bira_idle && pass_fail_q && cfg_i.repair && !no_repair;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_we_q    <= 1'b0;
      rep_id_q    <= '0;
      rep_data_q  <= '0;
      msg_valid_q <= 1'b0;
      msg_q       <= '0;
    end else begin
      rep_we_q   <= rep_write;
      rep_id_q   <= rep_write ? id_q : '0;
      rep_data_q <= rep_write ? load_word_q : '0;

      // The message is dropped by an abort, since its word is never loaded
      if (halt || load_i || (msg_valid_q && rep_msg_ready_i)) begin
        msg_valid_q <= 1'b0;
      end else if (to_msg) begin
        msg_valid_q <= 1'b1;
      end

      // The payload is read only while valid, which ANALYZE never is, so it
      // is loaded there without the compare with PRIOR (a_no_msg_in_analysis)
      if (state_q == S_ANALYZE) begin
        msg_q <= '{reserved: '0, index: index_q, word: bira_word};
      end
    end
  end

  assign rep_we_o        = rep_we_q;
  assign rep_id_o        = rep_id_q;
  assign rep_data_o      = rep_data_q;
  assign rep_msg_valid_o = msg_valid_q;
  assign rep_msg_o       = msg_q;

  // ===========================================================================
  // Status and debug
  // ===========================================================================

  phase_e phase;

  always_comb begin
    unique case (state_q)
      S_ENTRY0, S_ENTRY1, S_ENTRY2, S_LOAD, S_MSG: phase = PHASE_LOAD;
      S_START, S_PASS:                             phase = verify_q ? PHASE_VERIFY : PHASE_FIRST;
      S_ANALYZE:                                   phase = PHASE_ANALYSIS;
      S_RESULT:                                    phase = PHASE_RESULT;
      S_DONE:                                      phase = PHASE_DONE;
      default:                                     phase = PHASE_IDLE;
    endcase
  end

  assign done_o = (state_q == S_DONE);
  assign results_o = results_q;

  assign dbg_o = {3'd0, last_outcome_q, phase, fail_count_q, step_addr, 1'b0, step_elem, index_q};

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
  `LHS_ASSERT_I(a_repair_zero_between, rep_we_o || (!(|rep_id_o) && (rep_data_o == '0)), clk_i,
                rst_ni)
  `LHS_ASSERT(
      a_msg_held, msg_valid_q && !rep_msg_ready_i && !halt && !load_i |=> msg_valid_q && $stable
                  (msg_q), clk_i, rst_ni)
  `LHS_ASSERT(a_fail_count_saturates,
              (fail_count_q == '1) && (state_q != S_ENTRY1) && !load_i |=> fail_count_q == '1,
              clk_i, rst_ni)
  `LHS_ASSERT(a_no_entry_write_in_access, entry_wr_valid_i |-> !own_req, clk_i, rst_ni)
  `LHS_ASSERT_I(a_fails_in_pass, !fail || (state_q == S_PASS), clk_i, rst_ni)
  `LHS_ASSERT_I(a_in_pass_decode, in_pass_q == (state_q == S_PASS), clk_i, rst_ni)
  `LHS_ASSERT_I(a_start_decode, start_q == (state_q == S_START), clk_i, rst_ni)
  `LHS_ASSERT_I(a_init_decode, init_q == ((state_q == S_START) && !verify_q), clk_i, rst_ni)
  `LHS_ASSERT_I(a_analyze_decode, analyze_q == (in_pass_q && !verify_q), clk_i, rst_ni)
  `LHS_ASSERT_I(a_counting_decode, counting_q == (analyze_q && first_run_q), clk_i, rst_ni)
  `LHS_ASSERT_I(a_first_open_decode, first_open_q == (fail_count_q == '0), clk_i, rst_ni)
  `LHS_ASSERT_I(a_results_bounded, !testing || (state_q == S_IDLE) || (results_q < cfg_i.count),
                clk_i, rst_ni)
  `LHS_ASSERT(a_done_stable, done_o && !load_i |=> done_o, clk_i, rst_ni)
  `LHS_ASSERT_I(a_no_msg_in_analysis, !msg_valid_q || (state_q != S_ANALYZE), clk_i, rst_ni)
  `LHS_ASSERT(a_stop_quiets_port, stop_i |=> !mem_en_o && !mem_we_o && !mem_re_o && !rep_we_o,
              clk_i, rst_ni)

endmodule
