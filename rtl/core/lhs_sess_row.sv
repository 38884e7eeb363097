// =============================================================================
// lhs_sess_row.sv
// Session-table row for one partition
// =============================================================================

`include "lhs_assert.svh"

module lhs_sess_row
  import lhs_pkg::*;
  import lhs_dma_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Admission and rates
  input  logic                  admit_i,
  input  lhs_cmd_t              admit_cmd_i,
  input  logic                  rate_req_i,
  input  rate_msg_t             rate_msg_i,
  output logic                  rate_ready_o,
  output logic                  iso_ready_o,
  output logic                  rate_done_o,
  output rate_msg_t             rate_done_msg_o,
  output logic                  stall_o,
  output logic      [SEQ_W-1:0] stall_epoch_o,
  output logic                  loaded_o,
  output logic                  end_o,

  // Scheduler and registers
  output logic             row_idle_o,
  output logic             active_o,
  input  logic             sw_abort_i,
  input  logic             sw_release_i,
  output lhs_part_status_t part_status_o,
  output logic             unverified_o,

  // Descriptor check
  output logic                          fetch_req_o,
  output logic         [AXI_ADDR_W-1:0] fetch_addr_o,
  output toggle_mode_e                  mode_o,
  output launch_e                       launch_o,
  output sess_kind_e                    kind_o,
  output logic         [     TAG_W-1:0] tag_o,
  output logic                          admitted_o,
  output logic                          starting_o,
  input  logic                          fetch_issued_i,
  input  logic                          slot_owned_i,
  input  logic                          chk_done_i,
  input  logic                          chk_ok_i,
  input  logic                          chk_err_i,
  input  logic         [           8:0] chk_mask_beats_i,
  input  logic                          cfg_valid_i,
  input  logic         [          63:0] cfg_word_i,
  input  logic                          cfg_last_i,
  output logic                          cfg_ready_o,

  // Memory streams
  input  logic            data_valid_i,
  input  lhs_msg_t        data_msg_i,
  output logic            data_room_o,
  input  logic            mask_done_i,
  input  logic            read_err_i,
  input  logic            reads_idle_i,
  output logic     [15:0] seed_cred_o,
  output logic     [15:0] exp_cred_o,
  input  logic            seed_take_i,
  input  logic            exp_take_i,
  output logic            stop_pend_o,
  input  logic            stop_take_i,

  // Records
  output logic      rec_pend_o,
  output sess_rec_t rec_o,
  input  logic      rec_load_i,
  input  logic      rec_accept_i,

  // Events
  output logic ev_bad_desc_o,
  output logic ev_axi_err_o,
  output logic ev_engine_reset_o,
  output logic ev_link_down_o,
  output logic ev_timeout_o,
  output logic ev_invalid_o,

  // Link
  output link_fwd_t down_fwd_o,
  input  link_bwd_t down_bwd_i,
  input  link_fwd_t up_fwd_i,
  output link_bwd_t up_bwd_o
);

  // ===========================================================================
  // State
  // ===========================================================================

  row_state_e state_q, state_d;
  logic [TAG_W-1:0] tag_q, tag_d;
  lhs_cmd_t cmd_q, cmd_d;
  logic bad_addr_q, bad_addr_d;
  logic fetch_issued_q, fetch_issued_d;
  logic start_req_q, start_req_d;
  logic start_sent_q, start_sent_d;
  logic abort_pend_q, abort_pend_d;
  status_e abort_status_q, abort_status_d;
  logic release_pend_q, release_pend_d;
  logic rate_pend_q, rate_pend_d;
  rate_msg_t rate_msg_q, rate_msg_d;
  logic paused_q, paused_d;
  logic [DIV_W-1:0] div_q, div_d;
  logic held_q, held_d;
  logic known_q, known_d;
  iso_state_e iso_q, iso_d;
  logic cfg_done_q, cfg_done_d;
  logic [8:0] mask_cnt_q, mask_cnt_d;
  logic [8:0] mask_beats_q, mask_beats_d;
  status_e status_q, status_d;
  logic stop_pend_q, stop_pend_d;
  logic              link_up_q;

  // ===========================================================================
  // Link
  // ===========================================================================

  logic              link_up;
  logic              up_valid;
  lhs_msg_t          up_msg;
  logic              abort_wr;
  logic              rate_wr;
  logic              start_wr;
  logic              release_wr;
  logic              mem_cred_wr;
  logic              mem_cred_pend;
  logic              link_cfg_ready;
  logic              link_room;
  logic              data_wr;
  launch_e           launch;
  start_msg_t        start_msg;
  logic       [63:0] start_payload;
  logic       [63:0] abort_payload;

  always_comb begin
    start_msg            = '0;
    start_msg.mode       = cmd_q.mode;
    start_msg.target_div = cmd_q.target_div;
    start_msg.kind       = cmd_q.kind;
    start_msg.launch     = launch;
  end

  assign start_payload = start_msg;
  assign abort_payload = {60'd0, abort_status_q};

  lhs_sess_link u_link (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .tag_i          (tag_q),
    .abort_pend_i   (abort_pend_q),
    .abort_payload_i(abort_payload),
    .abort_wr_o     (abort_wr),
    .rate_pend_i    (rate_pend_q),
    .rate_msg_i     (rate_msg_q),
    .rate_wr_o      (rate_wr),
    .start_pend_i   (start_req_q),
    .start_payload_i(start_payload),
    .start_wr_o     (start_wr),
    .release_pend_i (release_pend_q),
    .release_wr_o   (release_wr),
    .mem_cred_pend_i(mem_cred_pend),
    .mem_cred_wr_o  (mem_cred_wr),
    .cfg_valid_i    (cfg_valid_i),
    .cfg_word_i     (cfg_word_i),
    .cfg_ready_o    (link_cfg_ready),
    .data_valid_i   (data_wr),
    .data_msg_i     (data_msg_i),
    .data_room_o    (link_room),
    .up_valid_o     (up_valid),
    .up_msg_o       (up_msg),
    .link_up_o      (link_up),
    .down_fwd_o     (down_fwd_o),
    .down_bwd_i     (down_bwd_i),
    .up_fwd_i       (up_fwd_i),
    .up_bwd_o       (up_bwd_o)
  );

  // ===========================================================================
  // Row conditions
  // ===========================================================================

  logic active;
  logic memory;
  logic start_done;
  logic streaming;
  logic cfg_complete;
  logic mask_complete;

  // A memory session streams no data, so its START waits only for the last
  // descriptor entry word.
  assign active        = (state_q == ROW_ADMITTED) || (state_q == ROW_STARTING)
                      || (state_q == ROW_RUNNING)  || (state_q == ROW_ENDING);
  assign memory = (cmd_q.kind == KIND_MEMORY);
  assign launch = memory ? LAUNCH_LOC : cmd_q.launch;
  assign start_done = start_sent_q || start_wr;
  assign cfg_complete = cfg_done_q;
  assign mask_complete = memory || ((mask_cnt_q == mask_beats_q) && mask_done_i);
  assign streaming = ((state_q == ROW_STARTING) && cfg_complete) || (state_q == ROW_RUNNING);

  // ===========================================================================
  // Engine messages
  // ===========================================================================

  logic      msg_tagged;
  logic      msg_live;
  logic      up_rate_done;
  logic      up_stall;
  logic      up_seed_cred;
  logic      up_exp_cred;
  logic      up_iso;
  logic      up_iso_ready;
  logic      up_result;
  logic      up_done;
  logic      up_aborted_any;
  logic      up_aborted;
  logic      up_loaded;
  logic      msg_results;
  logic      up_mem_result;
  logic      up_repair;
  iso_msg_t  iso_msg;
  rate_msg_t up_rate;
  status_e   engine_status;
  logic      aborted_no_effect;

  assign iso_msg = iso_msg_t'(up_msg.payload);
  assign up_rate = rate_msg_t'(up_msg.payload);
  assign engine_status = status_e'(up_msg.payload[3:0]);
  assign aborted_no_effect = up_msg.payload[4];

  assign msg_tagged = up_valid && (up_msg.tag == tag_q) && active;
  assign msg_live = msg_tagged && start_sent_q;
  assign up_rate_done = msg_live && (up_msg.kind == UP_RATE_DONE);
  assign up_stall = msg_live && (up_msg.kind == UP_STALL);
  assign up_seed_cred = msg_tagged && (up_msg.kind == UP_SEED_CRED);
  assign up_exp_cred = msg_tagged && (up_msg.kind == UP_EXP_CRED);
  assign up_result = msg_live && (up_msg.kind == UP_RESULT);
  assign up_done = msg_live && (up_msg.kind == UP_DONE);
  assign up_aborted = msg_live && (up_msg.kind == UP_ABORTED);
  assign up_loaded = msg_live && (up_msg.kind == UP_LOADED);
  assign up_iso = up_valid && (up_msg.kind == UP_ISO_STATUS);
  assign up_aborted_any = up_valid && (up_msg.kind == UP_ABORTED);
  assign up_iso_ready   = up_iso && msg_live && (state_q == ROW_STARTING)
                       && (iso_msg.state == ISO_READY);

  // Memory results and repair words are taken from START until the last
  // result counted at the session's end has arrived, or the link falls.
  logic rec_results_arrived;

  assign msg_results   = up_valid && (up_msg.tag == tag_q) && memory && start_sent_q && link_up
                      && (active || ((state_q == ROW_RECORD) && !rec_results_arrived));
  assign up_mem_result = msg_results && (up_msg.kind == UP_MEM_RESULT);
  assign up_repair = msg_results && (up_msg.kind == UP_REPAIR);

  // ===========================================================================
  // Session end
  // ===========================================================================

  logic        [2:0] result_cnt;
  lhs_record_t       result_record;
  status_e           done_status;
  logic              abort_cause;
  status_e           cause_status;
  logic              end_now;
  logic              end_lost;
  status_e           end_status;
  logic              go_ending;
  logic              rec_link_lost;

  assign result_record = lhs_record_t'(rec_o.words);

  // A memory session's PASS stands until its results are counted, when the
  // record turns it to FAIL if a memory was not PASS or REPAIRED.
  always_comb begin
    done_status = STATUS_INVALID_STATE;
    if (memory) begin
      if (result_cnt == 3'd1) begin
        done_status = STATUS_PASS;
      end
    end else if (result_cnt == 3'(RESULT_WORDS)
        && (result_record.status == STATUS_PASS || result_record.status == STATUS_FAIL)) begin
      done_status = result_record.status;
    end
  end

  assign abort_cause  = (state_q == ROW_ADMITTED || state_q == ROW_STARTING || state_q == ROW_RUNNING)
                     && (sw_abort_i || read_err_i);
  assign cause_status = read_err_i ? STATUS_AXI_ERROR : STATUS_SOFTWARE_ABORT;

  always_comb begin
    end_now    = 1'b0;
    end_lost   = 1'b0;
    end_status = STATUS_INVALID_STATE;
    if (active && !link_up) begin
      end_now    = 1'b1;
      end_lost   = 1'b1;
      end_status = STATUS_ENGINE_RESET;
    end else if (up_done) begin
      end_now    = 1'b1;
      end_status = done_status;
    end else if (up_aborted) begin
      end_now    = 1'b1;
      end_status = (state_q == ROW_ENDING) ? abort_status_q : engine_status;
    end else if (state_q == ROW_ADMITTED && bad_addr_q) begin
      end_now    = 1'b1;
      end_status = STATUS_BAD_DESCRIPTOR;
    end else if (chk_done_i && !chk_ok_i) begin
      end_now    = 1'b1;
      end_status = chk_err_i ? STATUS_AXI_ERROR : STATUS_BAD_DESCRIPTOR;
    end else if (abort_cause && !start_done) begin
      end_now    = 1'b1;
      end_status = cause_status;
    end
  end

  assign go_ending = !end_now && abort_cause && start_done;

  // A memory session whose link falls while results are still to come. A
  // result that has arrived and waits for the log is still written, so the
  // session keeps the status of its end.
  assign rec_link_lost = (state_q == ROW_RECORD) && memory && !rec_results_arrived && link_up_q
                      && !link_up;

  // ===========================================================================
  // Credits, records and result slot
  // ===========================================================================

  logic                   rec_accepted;
  logic [MEM_COUNT_W-1:0] expect_count;

  lhs_sess_cred u_cred (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    ((state_q == ROW_IDLE) && admit_i),
    .drop_i     (end_now),
    .seed_i     (up_seed_cred),
    .exp_i      (up_exp_cred),
    .count_i    (up_msg.payload[15:0]),
    .seed_take_i(seed_take_i),
    .exp_take_i (exp_take_i),
    .seed_cred_o(seed_cred_o),
    .exp_cred_o (exp_cred_o)
  );

  // DONE and ABORTED of a memory session give the number of its results.
  // A session that ends before START has none.
  assign expect_count = (up_done || up_aborted) ? up_msg.payload[MEM_RESULTS_LSB+:MEM_COUNT_W] : '0;

  lhs_sess_rec u_rec (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          ((state_q == ROW_IDLE) && admit_i),
    .kind_i           (cmd_q.kind),
    .launch_i         (launch),
    .tag_i            (tag_q),
    .status_i         (status_q),
    .record_i         (state_q == ROW_RECORD),
    .link_up_i        (link_up),
    .result_i         (up_result),
    .mem_result_i     (up_mem_result),
    .repair_i         (up_repair),
    .payload_i        (up_msg.payload),
    .expect_i         (end_now && memory && !end_lost),
    .expect_count_i   (expect_count),
    .lost_i           ((end_lost && memory) || rec_link_lost),
    .result_cnt_o     (result_cnt),
    .results_arrived_o(rec_results_arrived),
    .rec_pend_o       (rec_pend_o),
    .rec_o            (rec_o),
    .rec_load_i       (rec_load_i),
    .rec_accept_i     (rec_accept_i),
    .accepted_o       (rec_accepted),
    .mem_cred_pend_o  (mem_cred_pend),
    .mem_cred_wr_i    (mem_cred_wr)
  );

  // ===========================================================================
  // Next state
  // ===========================================================================

  logic rate_local;
  logic rate_forward;

  assign rate_local   = rate_req_i && active && !end_now && !go_ending && (state_q != ROW_ENDING)
                     && !start_done;
  assign rate_forward = rate_req_i && active && !end_now && !go_ending && (state_q != ROW_ENDING)
                     && start_done;

  assign data_wr = data_valid_i && streaming && (data_msg_i.tag == tag_q);

  always_comb begin
    state_d        = state_q;
    tag_d          = tag_q;
    cmd_d          = cmd_q;
    bad_addr_d     = bad_addr_q;
    fetch_issued_d = fetch_issued_q || fetch_issued_i;
    start_req_d    = start_req_q && !start_wr;
    start_sent_d   = start_sent_q || start_wr;
    abort_pend_d   = abort_pend_q && !abort_wr;
    abort_status_d = abort_status_q;
    release_pend_d = release_pend_q && !release_wr;
    rate_pend_d    = rate_pend_q && !rate_wr;
    rate_msg_d     = rate_msg_q;
    paused_d       = paused_q;
    div_d          = div_q;
    held_d         = held_q;
    known_d        = known_q;
    iso_d          = iso_q;
    cfg_done_d     = cfg_done_q || (cfg_valid_i && cfg_ready_o && cfg_last_i);
    mask_cnt_d     = mask_cnt_q + 9'((data_wr && link_room && data_msg_i.kind == DN_MASK) ? 1 : 0);
    mask_beats_d   = mask_beats_q;
    status_d       = status_q;
    stop_pend_d    = stop_pend_q && !stop_take_i;

    // Partition state from the engine, whatever the tag
    if (up_iso) begin
      held_d  = iso_msg.held;
      iso_d   = iso_msg.state;
      known_d = 1'b1;
    end
    if (up_aborted_any && !aborted_no_effect) begin
      held_d = 1'b1;
    end

    // Rates
    if (rate_local) begin
      paused_d = rate_msg_i.rate.pause;
      if (rate_msg_i.rate.pause) begin
        start_req_d = 1'b0;
      end
    end
    if (rate_forward) begin
      rate_pend_d = 1'b1;
      rate_msg_d  = rate_msg_i;
    end
    if (up_rate_done && !up_rate.no_effect) begin
      paused_d = up_rate.rate.pause;
      if (!up_rate.rate.pause) begin
        div_d = up_rate.rate.div;
      end
    end
    if (up_stall) begin
      paused_d = 1'b1;
    end

    // Software release of a held partition
    if (sw_release_i && held_q && !active && link_up) begin
      release_pend_d = 1'b1;
    end

    // Row sequence
    unique case (state_q)
      ROW_IDLE: begin
        if (admit_i) begin
          state_d        = ROW_ADMITTED;
          tag_d          = tag_q + TAG_W'(1);
          cmd_d          = admit_cmd_i;
          bad_addr_d     = (admit_cmd_i.desc_addr[5:0] != '0);
          fetch_issued_d = 1'b0;
          start_req_d    = 1'b0;
          start_sent_d   = 1'b0;
          abort_pend_d   = 1'b0;
          rate_pend_d    = 1'b0;
          paused_d       = 1'b0;
          div_d          = DIV_W'(DIV_MAX);
          cfg_done_d     = 1'b0;
          mask_cnt_d     = '0;
          mask_beats_d   = '0;
        end
      end

      ROW_ADMITTED: begin
        if (chk_done_i && chk_ok_i && !end_now) begin
          state_d      = ROW_STARTING;
          mask_beats_d = chk_mask_beats_i;
        end
      end

      ROW_STARTING: begin
        if (!start_req_q && !start_sent_q && cfg_complete && mask_complete && !paused_d
            && !end_now && !go_ending) begin
          start_req_d = 1'b1;
        end
        if (up_iso_ready) begin
          state_d = ROW_RUNNING;
        end
      end

      ROW_RECORD: begin
        if (rec_accepted && reads_idle_i && !stop_pend_q && !slot_owned_i && !mem_cred_pend) begin
          state_d = ROW_IDLE;
        end
        if (rec_link_lost) begin
          status_d = STATUS_ENGINE_RESET;
        end
      end

      default: begin
      end
    endcase

    if (go_ending) begin
      state_d        = ROW_ENDING;
      abort_pend_d   = 1'b1;
      abort_status_d = cause_status;
      rate_pend_d    = 1'b0;
    end

    if (end_now) begin
      state_d      = ROW_RECORD;
      status_d     = end_status;
      start_req_d  = 1'b0;
      abort_pend_d = 1'b0;
      rate_pend_d  = 1'b0;
      stop_pend_d  = 1'b1;
    end

    // Nothing is sent on a link that is down.
    if (!link_up) begin
      known_d        = 1'b0;
      release_pend_d = 1'b0;
      rate_pend_d    = 1'b0;
      start_req_d    = 1'b0;
      abort_pend_d   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ROW_IDLE;
      tag_q          <= '0;
      cmd_q          <= '0;
      bad_addr_q     <= 1'b0;
      fetch_issued_q <= 1'b0;
      start_req_q    <= 1'b0;
      start_sent_q   <= 1'b0;
      abort_pend_q   <= 1'b0;
      abort_status_q <= STATUS_SOFTWARE_ABORT;
      release_pend_q <= 1'b0;
      rate_pend_q    <= 1'b0;
      rate_msg_q     <= '0;
      paused_q       <= 1'b0;
      div_q          <= '0;
      held_q         <= 1'b0;
      known_q        <= 1'b0;
      iso_q          <= ISO_IDLE;
      cfg_done_q     <= 1'b0;
      mask_cnt_q     <= '0;
      mask_beats_q   <= '0;
      status_q       <= STATUS_PASS;
      stop_pend_q    <= 1'b0;
      link_up_q      <= 1'b0;
    end else begin
      state_q        <= state_d;
      tag_q          <= tag_d;
      cmd_q          <= cmd_d;
      bad_addr_q     <= bad_addr_d;
      fetch_issued_q <= fetch_issued_d;
      start_req_q    <= start_req_d;
      start_sent_q   <= start_sent_d;
      abort_pend_q   <= abort_pend_d;
      abort_status_q <= abort_status_d;
      release_pend_q <= release_pend_d;
      rate_pend_q    <= rate_pend_d;
      rate_msg_q     <= rate_msg_d;
      paused_q       <= paused_d;
      div_q          <= div_d;
      held_q         <= held_d;
      known_q        <= known_d;
      iso_q          <= iso_d;
      cfg_done_q     <= cfg_done_d;
      mask_cnt_q     <= mask_cnt_d;
      mask_beats_q   <= mask_beats_d;
      status_q       <= status_d;
      stop_pend_q    <= stop_pend_d;
      link_up_q      <= link_up;
    end
  end

  // ===========================================================================
  // Outputs towards the token manager and registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iso_ready_o       <= 1'b0;
      rate_done_o       <= 1'b0;
      rate_done_msg_o   <= '0;
      stall_o           <= 1'b0;
      stall_epoch_o     <= '0;
      loaded_o          <= 1'b0;
      end_o             <= 1'b0;
      ev_bad_desc_o     <= 1'b0;
      ev_axi_err_o      <= 1'b0;
      ev_engine_reset_o <= 1'b0;
      ev_link_down_o    <= 1'b0;
      ev_timeout_o      <= 1'b0;
      ev_invalid_o      <= 1'b0;
      unverified_o      <= 1'b0;
    end else begin
      iso_ready_o       <= up_iso_ready && !end_now;
      rate_done_o       <= (up_rate_done && !end_now) || rate_local;
      rate_done_msg_o   <= rate_local ? rate_msg_i : up_rate;
      stall_o           <= up_stall && !end_now;
      stall_epoch_o     <= up_msg.payload[SEQ_W-1:0];
      loaded_o          <= up_loaded && !end_now;
      end_o             <= end_now;
      ev_bad_desc_o     <= end_now && (end_status == STATUS_BAD_DESCRIPTOR);
      ev_axi_err_o      <= end_now && (end_status == STATUS_AXI_ERROR);
      ev_engine_reset_o <= (end_now && (end_status == STATUS_ENGINE_RESET)) || rec_link_lost;
      ev_link_down_o    <= link_up_q && !link_up;
      ev_timeout_o      <= end_now && (end_status == STATUS_QUIESCE_TIMEOUT);
      ev_invalid_o      <= end_now && (end_status == STATUS_INVALID_STATE);
      unverified_o      <= up_iso && iso_msg.unverified;
    end
  end

  assign rate_ready_o = !rate_pend_q;
  assign active_o     = active;
  assign row_idle_o   = (state_q == ROW_IDLE) && known_q && !held_q && link_up_q;

  // ===========================================================================
  // Outputs towards the descriptor check and memory streams
  // ===========================================================================

  assign fetch_req_o  = (state_q == ROW_ADMITTED) && !fetch_issued_q && !bad_addr_q;
  assign fetch_addr_o = cmd_q.desc_addr;
  assign mode_o       = cmd_q.mode;
  assign launch_o     = launch;
  assign kind_o       = cmd_q.kind;
  assign tag_o        = tag_q;
  // A check that ends in the cycle of an abort or a link fall starts nothing.
  assign admitted_o   = (state_q == ROW_ADMITTED) && link_up && !abort_cause;
  assign starting_o   = (state_q == ROW_STARTING);
  assign cfg_ready_o  = link_cfg_ready && (state_q == ROW_STARTING) && !cfg_complete;

  // Words of other sessions and words after the end are taken and dropped.
  assign data_room_o  = streaming ? link_room : !((state_q == ROW_STARTING) && !cfg_complete);

  assign stop_pend_o  = stop_pend_q;

  // ===========================================================================
  // Readback
  // ===========================================================================

  always_comb begin
    part_status_o         = '0;
    part_status_o.div     = div_q;
    part_status_o.paused  = paused_q;
    part_status_o.link_up = link_up_q;
    part_status_o.tag     = tag_q;
    part_status_o.iso     = iso_q;
    part_status_o.held    = held_q;
    part_status_o.row     = state_q;
    part_status_o.kind    = cmd_q.kind;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_admit_idle, admit_i |-> (state_q == ROW_IDLE), clk_i, rst_ni)
  `LHS_ASSERT(a_rate_ready, rate_req_i |-> rate_ready_o, clk_i, rst_ni)
  `LHS_ASSERT(a_start_after_cfg_mask,
              start_wr |-> (cfg_complete && (memory || mask_cnt_q == mask_beats_q)), clk_i, rst_ni)
  `LHS_ASSERT(a_start_once, start_wr |-> !start_sent_q, clk_i, rst_ni)
  `LHS_ASSERT(a_cfg_in_starting, cfg_last_i && cfg_valid_i |-> (state_q == ROW_STARTING), clk_i,
              rst_ni)
  `LHS_ASSERT(a_mask_bound,
              mask_cnt_q <= mask_beats_q || state_q == ROW_IDLE || state_q == ROW_ADMITTED, clk_i,
              rst_ni)
  `LHS_ASSERT(a_end_from_active, end_now |-> active, clk_i, rst_ni)
  `LHS_ASSERT(a_idle_quiet, (state_q == ROW_IDLE) |-> !(start_req_q || abort_pend_q || rate_pend_q),
              clk_i, rst_ni)
  `LHS_ASSERT(a_idle_needs_reads, (state_q == ROW_RECORD && state_d == ROW_IDLE) |-> reads_idle_i,
              clk_i, rst_ni)

endmodule
