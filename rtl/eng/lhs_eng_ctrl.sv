// =============================================================================
// lhs_eng_ctrl.sv
// Engine session, pattern and shift sequencer
// =============================================================================

`include "lhs_assert.svh"

module lhs_eng_ctrl
  import lhs_pkg::*;
#(
  parameter int unsigned PART = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // Configuration and control events from the link end
  input lhs_eng_cfg_t             cfg_i,
  input logic                     link_up_i,
  input logic                     start_i,
  input logic                     start_ok_i,
  input logic         [TAG_W-1:0] start_tag_i,
  input sess_kind_e               start_kind_i,
  input logic                     rate_set_i,
  input rate_msg_t                rate_msg_i,
  input logic                     abort_i,
  input logic                     release_i,

  // Session state for the link end
  output logic                   live_o,
  output logic                   abortable_o,
  output logic       [TAG_W-1:0] tag_o,
  output logic       [SEQ_W-1:0] epoch_o,
  output logic                   session_end_o,
  output sess_kind_e             kind_o,

  // Partition sequencer, as seen through the synchronizer
  input  iso_state_e iso_state_i,
  input  logic       iso_held_i,
  input  logic       iso_timeout_i,
  input  logic       iso_por_i,
  output logic       run_req_o,
  output logic       abort_req_o,
  output logic       release_req_o,

  // Clock controller
  output logic                   occ_enable_o,
  output rate_t                  rate_req_o,
  output logic                   op_valid_o,
  output logic                   op_capture_o,
  output logic                   op_launch_o,
  input  logic                   take_i,
  input  logic                   period_end_i,
  input  logic                   occ_busy_i,
  input  logic                   apply_i,
  input  rate_t                  rate_in_force_i,
  input  logic                   occ_pause_i,
  input  logic  [NUM_GROUPS-1:0] shift_en_i,
  input  logic  [NUM_CHAINS-1:0] chain_out_i,

  // Memory BIST unit
  output logic                   mem_run_o,
  output logic                   mem_stop_o,
  output logic                   mem_start_o,
  output logic                   abort_o,
  input  logic                   mem_done_i,
  input  logic [MEM_COUNT_W-1:0] mem_results_i,

  // Stimulus
  output logic pattern_o,
  output logic stim_step_o,
  input  logic seed_ready_i,
  output logic flush_active_o,
  output logic flush_bit_o,

  // Response
  output logic                 unload_o,
  output logic                 resp_step_o,
  output logic                 pattern_done_o,
  output logic                 last_o,
  output logic                 mask_seed_load_o,
  input  logic                 window_full_i,
  input  logic                 compared_all_i,
  input  logic                 fail_i,
  input  logic [PATTERN_W-1:0] fail_window_i,
  input  logic [PATTERN_W-1:0] windows_i,
  input  logic [   MISR_W-1:0] misr_i,

  // Reports
  output logic                          loaded_o,
  output logic                          stall_o,
  output logic                          aborted_req_o,
  output status_e                       aborted_status_o,
  output logic                          aborted_no_effect_o,
  output logic                          report_req_o,
  output lhs_record_t                   record_o,
  output logic        [           63:0] mem_beat_o,
  output logic        [MEM_COUNT_W-1:0] results_o,
  input  logic                          report_done_i,

  // Debug view
  output logic [          3:0] state_o,
  output logic [PATTERN_W-1:0] pattern_count_o,
  output logic                 stalled_o
);

  // ===========================================================================
  // States
  // ===========================================================================

  typedef enum logic [3:0] {
    C_IDLE       = 4'd0,
    C_ISO        = 4'd1,
    C_ARM        = 4'd2,
    C_ARM2       = 4'd3,
    C_LOAD       = 4'd4,
    C_CAPT       = 4'd5,
    C_WINDOW     = 4'd6,
    C_TAIL       = 4'd7,
    C_COMPARE    = 4'd8,
    C_RELEASE    = 4'd9,
    C_REPORT     = 4'd10,
    C_ABORT      = 4'd11,
    C_ABORT_SEND = 4'd12,
    C_MEM        = 4'd13
  } ctrl_state_e;

  localparam int unsigned SETTLE_W = 2;
  localparam rate_t RATE_PAUSED = '{pause: 1'b1, div: DIV_W'(DIV_MAX)};

  ctrl_state_e                   state_q;
  ctrl_state_e                   state_d;
  logic        [      TAG_W-1:0] tag_q;
  logic        [      SEQ_W-1:0] epoch_q;
  sess_kind_e                    kind_q;
  logic                          mem_run_q;
  rate_t                         rate_req_q;
  logic                          self_pause_q;
  logic                          granted_q;
  logic                          running_q;
  status_e                       abort_status_q;
  status_e                       abort_status_d;
  logic                          run_req_q;
  logic                          abort_req_q;
  logic                          release_q;
  logic                          start_bad_q;

  // Block being shifted
  logic        [CHAIN_LEN_W-1:0] shift_q;
  logic        [CHAIN_LEN_W-1:0] shift_last_q;
  logic                          last_shift_q;
  logic                          last_running_q;
  logic                          blk_load_q;
  logic                          blk_unload_q;
  logic                          blk_flush_q;
  logic                          blk_final_q;
  logic                          op_valid_q;
  logic                          op_capture_q;

  // Patterns and windows
  logic        [  PATTERN_W-1:0] pattern_q;
  logic                          all_done_q;
  logic        [  PATTERN_W-1:0] window_mask_q;
  logic                          window_close_q;
  logic                          pattern_done_q;
  logic                          last_q;
  logic        [   SETTLE_W-1:0] settle_q;

  logic                          abortable;
  logic                          abort_now;
  logic                          block_end;
  logic                          arm_final;
  logic                          arm_closes;
  logic                          arm_blocked;
  logic                          arm_paused;
  logic                          arm_go;
  logic                          self_pause;
  logic                          stall_active;
  logic                          ready_go;

  // Once testing has ended (the final compare, or the memory BIST unit done)
  // the partition is being returned, so an abort no longer touches it and the
  // session ends with DONE.
  assign abortable = (state_q != C_IDLE) && (state_q != C_RELEASE) && (state_q != C_REPORT)
                  && (state_q != C_ABORT) && (state_q != C_ABORT_SEND);

  // ===========================================================================
  // Abort causes
  // ===========================================================================

  always_comb begin
    abort_now      = 1'b0;
    abort_status_d = abort_status_q;
    if (abortable) begin
      if (!link_up_i) begin
        abort_now      = 1'b1;
        abort_status_d = STATUS_CENTRAL_RESET;
      end else if (iso_held_i) begin
        abort_now      = 1'b1;
        abort_status_d = iso_timeout_i ? STATUS_QUIESCE_TIMEOUT : STATUS_INVALID_STATE;
      end else if (iso_por_i) begin
        // Caught here in every state, because IDLE, QUIESCE and CLAMP are
        // normal while the engine waits for READY
        abort_now      = 1'b1;
        abort_status_d = STATUS_INVALID_STATE;
      end else if ((state_q != C_ISO) && (iso_state_i != ISO_READY)) begin
        // The partition left READY on its own
        abort_now      = 1'b1;
        abort_status_d = STATUS_INVALID_STATE;
      end else if (abort_i) begin
        abort_now      = 1'b1;
        abort_status_d = STATUS_SOFTWARE_ABORT;
      end else if (start_i) begin
        abort_now      = 1'b1;
        abort_status_d = STATUS_INVALID_STATE;
      end
    end
  end

  // ===========================================================================
  // Pattern boundary
  // ===========================================================================

  assign arm_final = all_done_q;
  assign arm_closes = arm_final || window_close_q;
  assign arm_blocked = (!arm_final && cfg_i.reseed && !seed_ready_i)
                    || (arm_closes && window_full_i);
  // ARM is reached in logic sessions only, so the pause comes straight from
  // the clock controller. Taken through the select by session kind, it would
  // sit in front of the pattern take and the 64-bit mask seed load.
  assign arm_paused = rate_req_q.pause || occ_pause_i;
  assign arm_go = (state_q == C_ARM) && !arm_paused && !arm_blocked;

  // The end of the last period of a block
  assign block_end = period_end_i && last_running_q;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  assign ready_go = (iso_state_i == ISO_READY) && granted_q;

  always_comb begin
    state_d = state_q;

    unique case (state_q)
      C_IDLE: begin
        if (start_i) begin
          state_d = start_ok_i ? C_ISO : C_ABORT_SEND;
        end
      end

      C_ISO: begin
        if (ready_go) begin
          if (kind_q == KIND_MEMORY) begin
            state_d = C_MEM;
          end else begin
            state_d = cfg_i.flush ? C_ARM2 : C_ARM;
          end
        end
      end

      C_MEM: begin
        if (mem_done_i) begin
          state_d = C_RELEASE;
        end
      end

      C_ARM: begin
        if (arm_go) begin
          state_d = C_ARM2;
        end
      end

      C_ARM2: begin
        state_d = C_LOAD;
      end

      C_LOAD: begin
        if (take_i && last_shift_q) begin
          state_d = blk_load_q ? C_CAPT : C_TAIL;
        end
      end

      C_CAPT: begin
        if (take_i) begin
          state_d = C_WINDOW;
        end
      end

      C_WINDOW: begin
        if (!occ_busy_i) begin
          state_d = C_ARM;
        end
      end

      C_TAIL: begin
        if (block_end) begin
          state_d = blk_final_q ? C_COMPARE : C_ARM;
        end
      end

      C_COMPARE: begin
        if ((settle_q == '1) && compared_all_i) begin
          state_d = C_RELEASE;
        end
      end

      C_RELEASE: begin
        if (iso_state_i == ISO_IDLE) begin
          state_d = C_REPORT;
        end
      end

      C_REPORT: begin
        if (report_done_i) begin
          state_d = C_IDLE;
        end
      end

      C_ABORT: begin
        if (iso_held_i || !run_req_q) begin
          state_d = C_ABORT_SEND;
        end
      end

      C_ABORT_SEND: begin
        if (report_done_i) begin
          state_d = C_IDLE;
        end
      end

      default: begin
        state_d = C_IDLE;
      end
    endcase

    if (abort_now) begin
      state_d = C_ABORT;
    end
  end

  // ===========================================================================
  // Session registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= C_IDLE;
      tag_q          <= '0;
      epoch_q        <= '0;
      kind_q         <= KIND_LOGIC;
      mem_run_q      <= 1'b0;
      rate_req_q     <= RATE_PAUSED;
      self_pause_q   <= 1'b0;
      granted_q      <= 1'b0;
      running_q      <= 1'b0;
      abort_status_q <= STATUS_INVALID_STATE;
      run_req_q      <= 1'b0;
      abort_req_q    <= 1'b0;
      release_q      <= 1'b0;
      start_bad_q    <= 1'b0;
    end else begin
      state_q        <= state_d;
      abort_status_q <= abort_status_d;

      // Session start
      if ((state_q == C_IDLE) && start_i) begin
        tag_q          <= start_tag_i;
        kind_q         <= start_kind_i;
        epoch_q        <= '0;
        rate_req_q     <= RATE_PAUSED;
        self_pause_q   <= 1'b0;
        granted_q      <= 1'b0;
        abort_status_q <= STATUS_INVALID_STATE;
        start_bad_q    <= !start_ok_i;
      end

      // Rate requests from the central side
      if (rate_set_i) begin
        rate_req_q   <= rate_msg_i.rate;
        self_pause_q <= 1'b0;
        if (rate_msg_i.start) begin
          granted_q <= 1'b1;
        end
      end

      // Stall longer than one shift period
      if (self_pause) begin
        epoch_q      <= epoch_q + 1'b1;
        rate_req_q   <= RATE_PAUSED;
        self_pause_q <= 1'b1;
      end

      // Partition requests
      run_req_q   <= (state_d == C_ISO) || (state_d == C_ARM) || (state_d == C_ARM2)
                  || (state_d == C_LOAD) || (state_d == C_CAPT) || (state_d == C_WINDOW)
                  || (state_d == C_TAIL) || (state_d == C_COMPARE) || (state_d == C_MEM)
                  || ((state_d == C_ABORT) && run_req_q);
      abort_req_q <= (state_d == C_ABORT) && run_req_q;
      running_q   <= (state_d == C_ARM) || (state_d == C_ARM2) || (state_d == C_LOAD)
                  || (state_d == C_CAPT) || (state_d == C_WINDOW) || (state_d == C_TAIL);
      mem_run_q <= (state_d == C_MEM);

      if (release_i && (state_q == C_IDLE) && iso_held_i) begin
        release_q <= 1'b1;
      end else if (!iso_held_i || (state_q != C_IDLE)) begin
        release_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Shift block
  // ===========================================================================

  logic start_flush;

  assign start_flush = (state_q == C_ISO) && ready_go && (kind_q == KIND_LOGIC) && cfg_i.flush
                    && !abort_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q        <= '0;
      shift_last_q   <= '0;
      last_shift_q   <= 1'b0;
      last_running_q <= 1'b0;
      blk_load_q     <= 1'b0;
      blk_unload_q   <= 1'b0;
      blk_flush_q    <= 1'b0;
      blk_final_q    <= 1'b0;
      op_valid_q     <= 1'b0;
      op_capture_q   <= 1'b0;
    end else begin
      last_shift_q <= (shift_q == shift_last_q);

      // The flush length loads in every cycle of the isolation wait, when no
      // shift runs, so the flush start does not steer the adder
      if (state_q == C_ISO) begin
        shift_last_q <= cfg_i.chain_len + CHAIN_LEN_W'(3);
      end else if (arm_go) begin
        shift_last_q <= cfg_i.chain_len - 1'b1;
      end

      if (start_flush) begin
        shift_q      <= '0;
        blk_load_q   <= 1'b0;
        blk_unload_q <= 1'b0;
        blk_flush_q  <= 1'b1;
        blk_final_q  <= 1'b0;
      end else if (arm_go) begin
        shift_q      <= '0;
        blk_load_q   <= !arm_final;
        blk_unload_q <= (pattern_q != '0);
        blk_flush_q  <= 1'b0;
        blk_final_q  <= arm_final;
      end else if (take_i && !op_capture_q) begin
        shift_q <= shift_q + 1'b1;
      end

      if (take_i && !op_capture_q) begin
        last_running_q <= last_shift_q;
      end else if (period_end_i) begin
        last_running_q <= 1'b0;
      end

      if (state_q == C_ARM2) begin
        op_valid_q   <= 1'b1;
        op_capture_q <= 1'b0;
      end else if (take_i && op_capture_q) begin
        op_valid_q   <= 1'b0;
        op_capture_q <= 1'b0;
      end else if (take_i && last_shift_q) begin
        op_valid_q   <= blk_load_q;
        op_capture_q <= blk_load_q;
      end

      if (abort_now || (state_q == C_ABORT)) begin
        op_valid_q     <= 1'b0;
        op_capture_q   <= 1'b0;
        last_running_q <= 1'b0;
        blk_unload_q   <= 1'b0;
      end

      // The flush select is kept through the abort edge and drops with the
      // enables one edge later, because the chain inputs would otherwise fall
      // back to the stimulus while a group can still shift.
      if (state_q == C_ABORT) begin
        blk_flush_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Pattern counter and windows
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pattern_q      <= '0;
      all_done_q     <= 1'b0;
      window_mask_q  <= '0;
      window_close_q <= 1'b0;
      pattern_done_q <= 1'b0;
      last_q         <= 1'b0;
      settle_q       <= '0;
    end else begin
      if ((state_q == C_IDLE) && start_i) begin
        pattern_q <= '0;
      end else if ((state_q == C_CAPT) && take_i) begin
        pattern_q <= pattern_q + 1'b1;
      end

      window_mask_q  <= ~({PATTERN_W{1'b1}} << cfg_i.window_exp);
      all_done_q     <= (pattern_q == cfg_i.pattern_count);
      window_close_q <= (pattern_q != '0) && ((pattern_q & window_mask_q) == '0);

      pattern_done_q <= block_end && blk_unload_q;
      last_q         <= block_end && blk_final_q;

      if (state_q != C_COMPARE) begin
        settle_q <= '0;
      end else if (settle_q != '1) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Flush check
  // ===========================================================================

  logic       flush_bit;
  logic       flush_pass;
  logic [7:0] flush_chain;

  lhs_eng_flush u_flush (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (start_flush),
    .active_i   (blk_flush_q),
    .take_i     (take_i),
    .shift_i    (shift_q),
    .chain_len_i(cfg_i.chain_len),
    .shift_en_i (shift_en_i),
    .chain_out_i(chain_out_i),
    .flush_bit_o(flush_bit),
    .pass_o     (flush_pass),
    .chain_o    (flush_chain)
  );

  // ===========================================================================
  // Counters and records
  // ===========================================================================

  logic testing_end;

  // Testing ends with the final unload, or when the memory BIST unit is done
  assign testing_end = (block_end && blk_final_q) || ((state_q == C_MEM) && mem_done_i);

  lhs_eng_record #(
    .PART(PART)
  ) u_record (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        ((state_q == C_IDLE) && start_i),
    .grant_i        (rate_set_i && rate_msg_i.start && !granted_q),
    .end_i          (testing_end),
    .abort_i        (abort_now),
    .arm_i          (state_q == C_ARM),
    .arm_blocked_i  (arm_blocked),
    .arm_paused_i   (arm_paused),
    .self_paused_i  (self_pause_q),
    .rate_req_i     (rate_req_q),
    .apply_i        (apply_i),
    .rate_in_force_i(rate_in_force_i),
    .self_pause_o   (self_pause),
    .stalled_o      (stall_active),
    .flush_run_i    (cfg_i.flush),
    .flush_pass_i   (flush_pass),
    .flush_chain_i  (flush_chain),
    .fail_i         (fail_i),
    .fail_window_i  (fail_window_i),
    .windows_i      (windows_i),
    .patterns_i     (pattern_q),
    .misr_i         (misr_i),
    .tag_i          (tag_q),
    .record_o       (record_o),
    .mem_beat_o     (mem_beat_o)
  );

  // ===========================================================================
  // Registered state decodes
  // ===========================================================================

  // The link's up arbitration and down dispatch read these decodes. They are
  // taken from state_d one cycle ahead, so the state decode stays off the
  // credit adders and the message load enables.
  logic live_q;
  logic abortable_q;
  logic aborted_req_q;
  logic report_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= 1'b0;
      abortable_q   <= 1'b0;
      aborted_req_q <= 1'b0;
      report_req_q  <= 1'b0;
    end else begin
      live_q <= (state_d != C_IDLE);
      abortable_q   <= (state_d != C_IDLE) && (state_d != C_RELEASE) && (state_d != C_REPORT)
                    && (state_d != C_ABORT) && (state_d != C_ABORT_SEND);
      aborted_req_q <= (state_d == C_ABORT_SEND);
      report_req_q <= (state_d == C_REPORT);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign live_o = live_q;
  assign abortable_o = abortable_q;
  assign tag_o = tag_q;
  assign epoch_o = epoch_q;
  assign session_end_o = ((state_q == C_REPORT) || (state_q == C_ABORT_SEND)) && report_done_i;
  assign kind_o = kind_q;

  assign run_req_o = run_req_q;
  assign abort_req_o = abort_req_q;
  assign release_req_o = release_q;

  assign occ_enable_o = running_q;
  assign rate_req_o = rate_req_q;
  assign op_valid_o = op_valid_q;
  assign op_capture_o = op_capture_q;

  // In a LOS session the last shift period of a load is its launch period
  assign op_launch_o = (cfg_i.launch == LAUNCH_LOS) && blk_load_q && last_shift_q;

  assign pattern_o = arm_go && !arm_final;
  assign stim_step_o = take_i && !op_capture_q && blk_load_q;
  assign flush_active_o = blk_flush_q;
  assign flush_bit_o = flush_bit;

  assign unload_o = blk_unload_q;
  assign resp_step_o = period_end_i && !blk_flush_q;
  assign pattern_done_o = pattern_done_q;
  assign last_o = last_q;
  assign mask_seed_load_o = (state_q == C_ARM2) && blk_load_q;

  // A memory session stops at the abort edge. A START refused with no
  // effect never stops the unit, whose configuration may still start.
  assign mem_run_o = mem_run_q;
  assign mem_stop_o = (kind_q == KIND_MEMORY) && (abort_now || (state_q == C_ABORT));

  // Events for the unverified-repair flag. The engine's own reset is no
  // abort here, because it clears the sequencer instead.
  assign mem_start_o = (state_q == C_IDLE) && start_i && start_ok_i && (start_kind_i == KIND_MEMORY);
  assign abort_o = abort_now;

  assign loaded_o = (state_q == C_CAPT) && take_i && (pattern_q == '0);
  assign stall_o = self_pause;
  assign aborted_req_o = aborted_req_q;
  assign aborted_status_o = abort_status_q;
  assign aborted_no_effect_o = start_bad_q;
  assign report_req_o = report_req_q;
  assign results_o = ((kind_q == KIND_MEMORY) && !start_bad_q) ? mem_results_i : '0;

  assign state_o = state_q;
  assign pattern_count_o = pattern_q;
  assign stalled_o = stall_active;

  // Configuration and message fields used elsewhere
  logic unused_fields;

  assign unused_fields = ^{cfg_i.mask_seed, cfg_i.weight_seed, cfg_i.prpg_seed,
                           cfg_i.dead_after, cfg_i.dead_before, cfg_i.order,
                           cfg_i.mask_count, cfg_i.mask_mode, cfg_i.mode,
                           rate_msg_i.reserved, rate_msg_i.no_effect, rate_msg_i.epoch,
                           rate_msg_i.seq};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_no_op_before_ready, op_valid_q |-> run_req_q, clk_i, rst_ni)
  `LHS_ASSERT(a_take_needs_op, take_i |-> op_valid_q, clk_i, rst_ni)
  `LHS_ASSERT(a_shift_bounded, take_i && !op_capture_q |-> shift_q <= shift_last_q, clk_i, rst_ni)
  `LHS_ASSERT(a_patterns_bounded, pattern_q <= cfg_i.pattern_count || state_q == C_IDLE, clk_i,
              rst_ni)
  `LHS_ASSERT(a_one_request, !(run_req_q && release_q), clk_i, rst_ni)
  `LHS_ASSERT(a_start_after_grant, running_q |-> granted_q, clk_i, rst_ni)
  `LHS_ASSERT(a_live_decode, live_q == (state_q != C_IDLE), clk_i, rst_ni)
  `LHS_ASSERT(a_abortable_decode, abortable_q == abortable, clk_i, rst_ni)
  `LHS_ASSERT(a_report_decode, report_req_q == (state_q == C_REPORT), clk_i, rst_ni)
  `LHS_ASSERT(a_aborted_decode, aborted_req_q == (state_q == C_ABORT_SEND), clk_i, rst_ni)
  `LHS_ASSERT(a_flush_start, start_flush == ((state_q == C_ISO) && (state_d == C_ARM2)), clk_i,
              rst_ni)

  // Power-on reset of the sequencer under a live session
  `LHS_ASSERT(a_por_aborts, abortable && iso_por_i |=> state_q == C_ABORT, clk_i, rst_ni)
  `LHS_ASSERT(a_por_status,
              abortable && link_up_i && iso_por_i |=> abort_status_q == STATUS_INVALID_STATE,
              clk_i, rst_ni)
  `LHS_ASSERT(a_por_no_grant, iso_por_i |-> (state_d != C_ARM) && (state_d != C_ARM2), clk_i,
              rst_ni)

  // Memory session
  `LHS_ASSERT(a_mem_kind, (state_q == C_MEM) |-> kind_q == KIND_MEMORY, clk_i, rst_ni)
  `LHS_ASSERT(a_arm_kind, (state_q == C_ARM) |-> kind_q == KIND_LOGIC, clk_i, rst_ni)
  `LHS_ASSERT(a_arm_pause, (state_q == C_ARM) |-> occ_pause_i == rate_in_force_i.pause, clk_i,
              rst_ni)
  `LHS_ASSERT(a_logic_kind, running_q || blk_flush_q |-> kind_q == KIND_LOGIC, clk_i, rst_ni)
  `LHS_ASSERT(a_mem_run_after_grant, mem_run_q |-> granted_q && run_req_q, clk_i, rst_ni)
  `LHS_ASSERT(a_mem_run_decode, mem_run_q == (state_q == C_MEM), clk_i, rst_ni)
  `LHS_ASSERT(a_mem_no_stall, kind_q == KIND_MEMORY |-> !self_pause && !loaded_o, clk_i, rst_ni)
  `LHS_ASSERT(a_mem_stop_ends, mem_stop_o |=> !mem_run_q, clk_i, rst_ni)

  // Launch-off-shift. The capture is queued when the launch edge comes, and
  // every stall and self-pause waits at the pattern boundary, where the
  // clock controller has ended the window.
  `LHS_ASSERT(
      a_launch_capture_ready,
      (cfg_i.launch == LAUNCH_LOS) && block_end && blk_load_q && running_q |-> op_valid_q && op_capture_q && take_i,
      clk_i, rst_ni)
  `LHS_ASSERT(a_boundary_outside_window, (state_q == C_ARM) |-> !occ_busy_i, clk_i, rst_ni)
  `LHS_ASSERT(a_stall_at_boundary,
              self_pause || (arm_blocked && (state_q == C_ARM)) |-> !occ_busy_i && !op_valid_q,
              clk_i, rst_ni)
  `LHS_ASSERT(a_launch_logic, op_launch_o |-> kind_q == KIND_LOGIC, clk_i, rst_ni)

endmodule
