// =============================================================================
// lhs_eng_link.sv
// Engine link end, message decode and report arbitration
// =============================================================================

`include "lhs_assert.svh"

module lhs_eng_link
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Link halves
  input  link_fwd_t down_fwd_i,
  output link_bwd_t down_bwd_o,
  output link_fwd_t up_fwd_o,
  input  link_bwd_t up_bwd_i,
  output logic      link_up_o,

  // Session configuration
  output lhs_eng_cfg_t   cfg_o,
  output lhs_mbist_cfg_t mbist_cfg_o,
  output sess_kind_e     cfg_kind_o,
  output logic           cfg_active_o,
  output logic           load_o,

  // Control events to the sequencer
  output logic                  start_o,
  output logic                  start_ok_o,
  output logic      [TAG_W-1:0] start_tag_o,
  output logic                  rate_set_o,
  output rate_msg_t             rate_msg_o,
  output logic                  abort_o,
  output logic                  release_o,

  // Sequencer state used for decode
  input logic             live_i,
  input logic             abortable_i,
  input logic [TAG_W-1:0] live_tag_i,
  input logic [SEQ_W-1:0] epoch_i,
  input logic             session_end_i,

  // Rate in force
  input  logic  apply_i,
  input  rate_t apply_rate_i,
  input  rate_t rate_in_force_i,
  output logic  rate_wait_o,

  // Data to the datapath
  output logic        seed_wr_valid_o,
  output logic [63:0] seed_wr_data_o,
  input  logic        seed_wr_ready_i,
  output logic        mask_wr_valid_o,
  output logic [63:0] mask_wr_data_o,
  output logic        exp_wr_valid_o,
  output logic [63:0] exp_wr_data_o,
  input  logic        seed_credit_i,
  input  logic        exp_credit_i,

  // Memory BIST unit
  output logic                    mbist_load_o,
  output logic                    entry_wr_valid_o,
  output logic [            63:0] entry_wr_data_o,
  output logic                    mbist_open_o,
  output logic                    mem_credit_o,
  output logic [MEM_CREDIT_W-1:0] mem_credit_count_o,
  input  logic                    rep_msg_valid_i,
  input  logic [            63:0] rep_msg_i,
  output logic                    rep_msg_ready_o,
  output logic                    rep_msg_freed_o,
  input  logic                    res_valid_i,
  input  logic [            63:0] res_data_i,
  output logic                    res_ready_o,

  // Reports from the sequencer
  input  iso_msg_t                      iso_status_i,
  input  logic                          loaded_i,
  input  logic                          stall_i,
  input  logic                          aborted_req_i,
  input  status_e                       aborted_status_i,
  input  logic                          aborted_no_effect_i,
  input  logic                          report_req_i,
  input  sess_kind_e                    report_kind_i,
  input  lhs_record_t                   record_i,
  input  logic        [           63:0] mem_beat_i,
  input  logic        [MEM_COUNT_W-1:0] results_i,
  output logic                          report_done_o
);

  function automatic logic [LINK_PTR_W-1:0] gray_to_bin(input logic [LINK_PTR_W-1:0] gray);
    logic [LINK_PTR_W-1:0] bin;
    bin[LINK_PTR_W-1] = gray[LINK_PTR_W-1];
    for (int i = LINK_PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // ===========================================================================
  // Link halves
  // ===========================================================================

  logic     down_valid;
  lhs_msg_t down_data;
  logic     down_ready;
  logic     down_up;
  logic     up_valid;
  lhs_msg_t up_data;
  logic     up_ready;
  logic     up_up;

  lhs_link_fifo_rd u_down (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rd_valid_o(down_valid),
    .rd_data_o (down_data),
    .rd_ready_i(down_ready),
    .link_up_o (down_up),
    .fwd_i     (down_fwd_i),
    .bwd_o     (down_bwd_o)
  );

  lhs_link_fifo_wr u_up (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_valid_i(up_valid),
    .wr_data_i (up_data),
    .wr_ready_o(up_ready),
    .link_up_o (up_up),
    .fwd_o     (up_fwd_o),
    .bwd_i     (up_bwd_i)
  );

  logic link_up_q;
  logic link_rise;
  logic link_fall;
  logic link_up;

  assign link_up   = down_up && up_up;
  assign link_rise = link_up && !link_up_q;
  assign link_fall = !link_up && link_up_q;
  assign link_up_o = link_up_q;

  // ===========================================================================
  // Receive register
  // ===========================================================================

  logic     msg_valid_q;
  logic     msg_valid_d;
  lhs_msg_t msg_q;
  logic     msg_live;
  logic     msg_live_q;
  logic     dispatch;
  logic     load_q;
  logic     load_d;

  assign down_ready  = !msg_valid_q || dispatch;
  assign msg_valid_d = down_ready ? (down_valid && link_up) : msg_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_valid_q <= 1'b0;
      msg_q       <= '0;
      link_up_q   <= 1'b0;
    end else begin
      link_up_q   <= link_up;
      msg_valid_q <= msg_valid_d;
      if (down_ready) begin
        msg_q <= down_data;
      end
    end
  end

  // ===========================================================================
  // Decode
  // ===========================================================================

  localparam int unsigned CONF_DEPTH = 4;
  localparam int unsigned CONF_PTR_W = 2;
  localparam int unsigned NOEFF_W = 2;

  dn_kind_e                 kind;
  rate_msg_t                set_rate;
  logic                     is_config;
  logic                     data_tag_ok;
  logic                     logic_tag_ok;
  logic                     conf_full;
  logic       [NOEFF_W-1:0] noeff_q;
  logic                     noeff_full;
  logic                     rate_live;
  logic                     abort_hit;
  logic                     cfg_done;
  logic                     cfg_renew;
  logic       [  TAG_W-1:0] cfg_tag;
  sess_kind_e               cfg_kind;
  logic                     mbist_open;

  // The message after the last CONFIG word waits one cycle, so that the
  // datapath load never meets a data write of the new session. The live flag
  // is registered from the next state, because every strobe to the engine
  // starts from it and the load pulse already drives the whole datapath.
  assign msg_live     = msg_live_q;
  assign kind         = dn_kind_e'(msg_q.kind);
  assign set_rate     = rate_msg_t'(msg_q.payload);
  assign is_config    = msg_live && (kind == DN_CONFIG);
  assign noeff_full   = (noeff_q == '1);
  assign rate_live    = live_i && (set_rate.epoch == epoch_i) && (msg_q.tag == live_tag_i);
  assign abort_hit    = abortable_i && (msg_q.tag == live_tag_i);

  // Logic session streams are taken only by a logic configuration
  assign logic_tag_ok = data_tag_ok && (cfg_kind == KIND_LOGIC);

  always_comb begin
    dispatch = !load_q;
    unique case (kind)
      DN_SEED:     dispatch = !load_q && (seed_wr_ready_i || !logic_tag_ok);
      DN_SET_RATE: dispatch = !load_q && !conf_full;
      DN_ABORT:    dispatch = !load_q && (abort_hit || !noeff_full);
      default:     dispatch = !load_q;
    endcase
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================


  lhs_eng_conf u_conf (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .config_i        (is_config),
    .start_i         (start_o),
    .abort_i         (msg_live && (kind == DN_ABORT) && dispatch),
    .tag_i           (msg_q.tag),
    .payload_i       (msg_q.payload),
    .live_i          (live_i),
    .link_fall_i     (link_fall),
    .session_end_i   (session_end_i),
    .cfg_o           (cfg_o),
    .mbist_cfg_o     (mbist_cfg_o),
    .kind_o          (cfg_kind),
    .tag_o           (cfg_tag),
    .busy_o          (cfg_active_o),
    .done_o          (cfg_done),
    .tag_ok_o        (data_tag_ok),
    .renew_o         (cfg_renew),
    .load_next_o     (load_d),
    .start_ok_o      (start_ok_o),
    .mbist_load_o    (mbist_load_o),
    .entry_wr_valid_o(entry_wr_valid_o),
    .entry_wr_data_o (entry_wr_data_o),
    .mbist_open_o    (mbist_open)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q     <= 1'b0;
      msg_live_q <= 1'b0;
    end else begin
      load_q     <= load_d;
      msg_live_q <= msg_valid_d && !load_d;
    end
  end

  assign cfg_kind_o = cfg_kind;
  assign load_o = load_q;
  assign mbist_open_o = mbist_open;

  // ===========================================================================
  // Events and data
  // ===========================================================================

  assign start_o = msg_live && (kind == DN_START);
  assign start_tag_o = msg_q.tag;
  assign rate_set_o = msg_live && (kind == DN_SET_RATE) && dispatch && rate_live;
  assign rate_msg_o = set_rate;
  assign abort_o = msg_live && (kind == DN_ABORT) && abort_hit;
  assign release_o = msg_live && (kind == DN_RELEASE);

  assign seed_wr_valid_o = msg_live && (kind == DN_SEED) && logic_tag_ok;
  assign seed_wr_data_o = msg_q.payload;
  assign mask_wr_valid_o = msg_live && (kind == DN_MASK) && logic_tag_ok && !live_i;
  assign mask_wr_data_o = msg_q.payload;
  assign exp_wr_valid_o = msg_live && (kind == DN_EXPECTED) && logic_tag_ok;
  assign exp_wr_data_o = msg_q.payload;

  // Memory result credits follow the results, after DONE or ABORTED too
  assign mem_credit_o = msg_live && (kind == DN_MEM_CRED) && mbist_open && (msg_q.tag == cfg_tag);
  assign mem_credit_count_o = msg_q.payload[MEM_CREDIT_W-1:0];

  // ===========================================================================
  // Rate confirmations
  // ===========================================================================

  // Confirmations leave in arrival order. An entry that waits for its rate to
  // be applied blocks the ones behind it.
  typedef struct packed {
    logic             wait_apply;
    logic [TAG_W-1:0] tag;
    rate_msg_t        msg;
  } conf_entry_t;

  conf_entry_t [CONF_DEPTH-1:0] conf_q;
  logic        [  CONF_PTR_W:0] conf_count_q;
  logic        [CONF_PTR_W-1:0] conf_head_q;
  logic        [CONF_PTR_W-1:0] conf_tail;
  logic                         conf_push;
  logic                         conf_pop;
  conf_entry_t                  conf_new;
  logic                         conf_ready;

  assign conf_full  = (conf_count_q == (CONF_PTR_W + 1)'(CONF_DEPTH));
  assign conf_tail  = conf_head_q + conf_count_q[CONF_PTR_W-1:0];
  assign conf_push  = msg_live && (kind == DN_SET_RATE) && !conf_full;
  assign conf_ready = (conf_count_q != '0) && !conf_q[conf_head_q].wait_apply;

  always_comb begin
    conf_new               = '0;
    conf_new.tag           = msg_q.tag;
    conf_new.msg           = set_rate;
    conf_new.msg.reserved  = '0;
    conf_new.msg.no_effect = !rate_live;
    conf_new.msg.rate      = rate_in_force_i;
    conf_new.wait_apply    = rate_live;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conf_q       <= '0;
      conf_count_q <= '0;
      conf_head_q  <= '0;
    end else if (link_fall) begin
      conf_count_q <= '0;
      conf_head_q  <= '0;
      for (int unsigned i = 0; i < CONF_DEPTH; i++) begin
        conf_q[i].wait_apply <= 1'b0;
      end
    end else begin
      if (apply_i) begin
        for (int unsigned i = 0; i < CONF_DEPTH; i++) begin
          if (conf_q[i].wait_apply) begin
            conf_q[i].wait_apply <= 1'b0;
            conf_q[i].msg.rate   <= apply_rate_i;
          end
        end
      end
      if (conf_push) begin
        conf_q[conf_tail] <= conf_new;
      end
      if (conf_pop) begin
        conf_head_q <= conf_head_q + 1'b1;
      end
      conf_count_q <= conf_count_q + (CONF_PTR_W + 1)'(conf_push) - (CONF_PTR_W + 1)'(conf_pop);
    end
  end

  // A rate change waits for its rate point while any entry waits. Entries
  // not in the queue never wait, because a link fall clears them too.
  always_comb begin
    rate_wait_o = 1'b0;
    for (int unsigned i = 0; i < CONF_DEPTH; i++) begin
      rate_wait_o = rate_wait_o || conf_q[i].wait_apply;
    end
  end

  // ===========================================================================
  // Partition status reports
  // ===========================================================================

  // Every change is queued so that no intermediate state is lost
  localparam int unsigned ISO_DEPTH = 4;
  localparam int unsigned ISO_PTR_W = 2;

  typedef struct packed {
    logic       unverified;
    logic       live;
    logic       held;
    logic       timeout;
    logic       engine_reset;
    iso_state_e state;
  } iso_entry_t;

  iso_entry_t                 iso_now;
  iso_entry_t                 iso_last_q;
  iso_entry_t [ISO_DEPTH-1:0] iso_q;
  logic       [  ISO_PTR_W:0] iso_count_q;
  logic       [ISO_PTR_W-1:0] iso_head_q;
  logic       [ISO_PTR_W-1:0] iso_tail;
  logic                       iso_push;
  logic                       iso_pop;
  logic                       iso_full;

  assign iso_now = '{
          unverified: iso_status_i.unverified,
          live: iso_status_i.live,
          held: iso_status_i.held,
          timeout: iso_status_i.timeout,
          engine_reset: iso_status_i.engine_reset,
          state: iso_status_i.state
      };
  assign iso_full = (iso_count_q == (ISO_PTR_W + 1)'(ISO_DEPTH));
  assign iso_tail = iso_head_q + iso_count_q[ISO_PTR_W-1:0];
  assign iso_push = link_up && ((iso_now != iso_last_q) || link_rise
                 || (msg_live && (kind == DN_RELEASE)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iso_q       <= '0;
      iso_last_q  <= '0;
      iso_count_q <= '0;
      iso_head_q  <= '0;
    end else if (!link_up) begin
      iso_last_q  <= iso_now;
      iso_count_q <= '0;
      iso_head_q  <= '0;
    end else begin
      iso_last_q <= iso_now;
      // A full queue keeps the newest state in its last entry
      if (iso_push) begin
        if (iso_full && !iso_pop) begin
          iso_q[iso_head_q+ISO_PTR_W'(ISO_DEPTH-1)] <= iso_now;
        end else begin
          iso_q[iso_tail] <= iso_now;
        end
      end
      if (iso_pop) begin
        iso_head_q <= iso_head_q + 1'b1;
      end
      iso_count_q <= iso_count_q + (ISO_PTR_W + 1)'(iso_push && (!iso_full || iso_pop))
                   - (ISO_PTR_W + 1)'(iso_pop);
    end
  end

  // ===========================================================================
  // Pending reports
  // ===========================================================================

  localparam int unsigned CRED_W = 16;

  logic [NOEFF_W-1:0] noeff_d;
  logic [  TAG_W-1:0] noeff_tag_q;
  logic               loaded_q;
  logic               stall_q;
  logic [ CRED_W-1:0] seed_cred_q;
  logic [ CRED_W-1:0] exp_cred_q;
  logic [        2:0] beat_q;
  logic               aborted_sent;
  logic               done_sent;
  logic               rep_pop;
  logic               res_pop;
  logic               noeff_push;
  logic               noeff_pop;
  logic               loaded_pop;
  logic               stall_pop;
  logic               seed_pop;
  logic               exp_pop;
  logic               beat_pop;

  assign noeff_push = msg_live && (kind == DN_ABORT) && !abort_hit && !noeff_full;
  assign noeff_d    = noeff_q + NOEFF_W'(noeff_push) - NOEFF_W'(noeff_pop);

  // Credits are counted only for a loaded configuration, and a new one drops
  // what is left, because the credits leave under the configuration's tag.
  // A credit seen while words are loaded or in the load cycle is from the
  // previous contents of the seed ring or signature buffer.
  logic credit_open;
  logic credit_drop;
  logic seed_credit;
  logic exp_credit;

  assign credit_open = cfg_done && !load_q;
  assign credit_drop = cfg_renew;
  assign seed_credit = seed_credit_i && credit_open;
  assign exp_credit  = exp_credit_i && credit_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noeff_q     <= '0;
      noeff_tag_q <= '0;
      loaded_q    <= 1'b0;
      stall_q     <= 1'b0;
      seed_cred_q <= '0;
      exp_cred_q  <= '0;
      beat_q      <= '0;
    end else if (!link_up) begin
      noeff_q     <= '0;
      loaded_q    <= 1'b0;
      stall_q     <= 1'b0;
      seed_cred_q <= '0;
      exp_cred_q  <= '0;
      beat_q      <= '0;
    end else begin
      noeff_q <= noeff_d;
      if (noeff_push) begin
        noeff_tag_q <= msg_q.tag;
      end
      loaded_q    <= (loaded_q && !loaded_pop) || loaded_i;
      stall_q     <= (stall_q && !stall_pop) || stall_i;
      seed_cred_q <= seed_pop ? CRED_W'(seed_credit) : seed_cred_q + CRED_W'(seed_credit);
      exp_cred_q  <= exp_pop ? CRED_W'(exp_credit) : exp_cred_q + CRED_W'(exp_credit);
      if (done_sent) begin
        beat_q <= '0;
      end else if (beat_pop) begin
        beat_q <= beat_q + 1'b1;
      end
      if (credit_drop) begin
        seed_cred_q <= '0;
        exp_cred_q  <= '0;
      end
    end
  end

  // ===========================================================================
  // Up arbitration
  // ===========================================================================

  logic       [RESULT_WORDS-1:0][63:0] record_beats;
  iso_msg_t                            iso_payload;
  iso_entry_t                          iso_head;

  assign record_beats = record_i;
  assign iso_head     = iso_q[iso_head_q];

  always_comb begin
    iso_payload              = '0;
    iso_payload.unverified   = iso_head.unverified;
    iso_payload.live         = iso_head.live;
    iso_payload.held         = iso_head.held;
    iso_payload.timeout      = iso_head.timeout;
    iso_payload.engine_reset = iso_head.engine_reset;
    iso_payload.state        = iso_head.state;
  end

  // A memory session reports one RESULT word, beat 1 of its session record
  logic [ 2:0] report_words;
  logic [63:0] report_beat;

  assign report_words = (report_kind_i == KIND_MEMORY) ? 3'd1 : 3'(RESULT_WORDS);
  assign report_beat  = (report_kind_i == KIND_MEMORY) ? mem_beat_i : record_beats[beat_q[1:0]];

  always_comb begin
    up_valid     = 1'b0;
    up_data      = '0;
    up_data.tag  = live_tag_i;
    aborted_sent = 1'b0;
    done_sent    = 1'b0;
    rep_pop      = 1'b0;
    res_pop      = 1'b0;
    noeff_pop    = 1'b0;
    conf_pop     = 1'b0;
    iso_pop      = 1'b0;
    stall_pop    = 1'b0;
    loaded_pop   = 1'b0;
    beat_pop     = 1'b0;
    seed_pop     = 1'b0;
    exp_pop      = 1'b0;

    if (aborted_req_i) begin
      up_valid = 1'b1;
      up_data.kind = UP_ABORTED;
      up_data.payload = {59'd0, aborted_no_effect_i, aborted_status_i};
      up_data.payload[MEM_RESULTS_LSB+:MEM_COUNT_W] = results_i;
      aborted_sent = up_ready;
    end else if ((noeff_q != '0) && (!live_i || abortable_i)) begin
      up_valid        = 1'b1;
      up_data.kind    = UP_ABORTED;
      up_data.tag     = noeff_tag_q;
      up_data.payload = {59'd0, 1'b1, STATUS_SOFTWARE_ABORT};
      noeff_pop       = up_ready;
    end else if (conf_ready) begin
      up_valid        = 1'b1;
      up_data.kind    = UP_RATE_DONE;
      up_data.tag     = conf_q[conf_head_q].tag;
      up_data.payload = conf_q[conf_head_q].msg;
      conf_pop        = up_ready;
    end else if (iso_count_q != '0) begin
      up_valid        = 1'b1;
      up_data.kind    = UP_ISO_STATUS;
      up_data.payload = iso_payload;
      iso_pop         = up_ready;
    end else if (rep_msg_valid_i && abortable_i) begin
      up_valid        = 1'b1;
      up_data.kind    = UP_REPAIR;
      up_data.payload = rep_msg_i;
      rep_pop         = up_ready;
    end else if (stall_q) begin
      up_valid        = 1'b1;
      up_data.kind    = UP_STALL;
      up_data.payload = {56'd0, epoch_i};
      stall_pop       = up_ready;
    end else if (loaded_q) begin
      up_valid     = 1'b1;
      up_data.kind = UP_LOADED;
      loaded_pop   = up_ready;
    end else if (report_req_i) begin
      up_valid = 1'b1;
      if (beat_q == report_words) begin
        up_data.kind                                  = UP_DONE;
        up_data.payload[MEM_RESULTS_LSB+:MEM_COUNT_W] = results_i;
        done_sent                                     = up_ready;
      end else begin
        up_data.kind    = UP_RESULT;
        up_data.payload = report_beat;
        beat_pop        = up_ready;
      end
    end else if (res_valid_i && mbist_open) begin
      up_valid        = 1'b1;
      up_data.kind    = UP_MEM_RESULT;
      up_data.tag     = cfg_tag;
      up_data.payload = res_data_i;
      res_pop         = up_ready;
    end else if (seed_cred_q != '0) begin
      up_valid        = 1'b1;
      up_data.kind    = UP_SEED_CRED;
      up_data.tag     = cfg_tag;
      up_data.payload = {48'd0, seed_cred_q};
      seed_pop        = up_ready;
    end else if (exp_cred_q != '0) begin
      up_valid        = 1'b1;
      up_data.kind    = UP_EXP_CRED;
      up_data.tag     = cfg_tag;
      up_data.payload = {48'd0, exp_cred_q};
      exp_pop         = up_ready;
    end

    // Nothing leaves while the link is down
    if (!link_up) begin
      up_valid = 1'b0;
    end
  end

  assign rep_msg_ready_o = rep_pop && link_up;
  assign res_ready_o     = res_pop && link_up;

  // ===========================================================================
  // REPAIR entry in the up FIFO
  // ===========================================================================

  // A new repair word may be loaded only once the central side has read its
  // REPAIR message. The slot of the message is kept from its write, and the
  // entry is freed once the synchronized read pointer has passed it. The read
  // pointer gets a synchronizer of its own here, which is safe because it is
  // Gray coded and only this check reads the copy. A link that falls first
  // never frees the entry, because the pointers restart with the link.
  logic [LINK_PTR_W-1:0] rptr_gray_sync;
  logic [LINK_PTR_W-1:0] rep_slot_q;
  logic [LINK_PTR_W-1:0] rep_ahead;
  logic                  rep_wait_q;
  logic                  rep_lost_q;
  logic                  rep_passed;

  lhs_sync #(
    .WIDTH      (LINK_PTR_W),
    .RESET_VALUE('0)
  ) u_rptr_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (up_bwd_i.rptr_gray),
    .q_o   (rptr_gray_sync)
  );

  // The slot is 0 to 3 entries ahead of the read pointer until it is read
  assign rep_ahead  = rep_slot_q - gray_to_bin(rptr_gray_sync);
  assign rep_passed = (rep_ahead >= LINK_PTR_W'(LINK_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_slot_q <= '0;
      rep_wait_q <= 1'b0;
      rep_lost_q <= 1'b0;
    end else if (rep_msg_ready_o) begin
      rep_slot_q <= gray_to_bin(up_fwd_o.wptr_gray);
      rep_wait_q <= 1'b1;
      rep_lost_q <= 1'b0;
    end else if (!link_up) begin
      rep_lost_q <= rep_wait_q;
    end else if (rep_passed && !rep_lost_q) begin
      rep_wait_q <= 1'b0;
    end
  end

  assign rep_msg_freed_o = !rep_wait_q;

  // A report that cannot be sent because the link is down is dropped
  assign report_done_o = aborted_sent || done_sent || (!link_up && (aborted_req_i || report_req_i));

  // Descriptor and status fields this end does not use
  logic unused_fields;

  assign unused_fields = ^{iso_status_i.reserved, iso_status_i.reserved_b};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_conf_no_overflow, !(conf_full && conf_push), clk_i, rst_ni)
  `LHS_ASSERT(a_iso_no_overflow, !(iso_full && iso_push && !iso_pop), clk_i, rst_ni)
  `LHS_ASSERT(a_up_only_when_up, up_valid |-> link_up, clk_i, rst_ni)
  `LHS_ASSERT(a_one_report, !(aborted_req_i && report_req_i), clk_i, rst_ni)
  `LHS_ASSERT(a_msg_live, msg_live_q == (msg_valid_q && !load_q), clk_i, rst_ni)
  `LHS_ASSERT(a_data_hold_bounded, msg_valid_q && !dispatch |=> ##[0:63] dispatch, clk_i, rst_ni)
  `LHS_ASSERT(a_report_kind_stable, report_req_i |=> !report_req_i || $stable(report_kind_i),
              clk_i, rst_ni)
  `LHS_ASSERT(a_results_final, report_req_i |=> !report_req_i || $stable(results_i), clk_i, rst_ni)
  `LHS_ASSERT(a_res_held, res_valid_i && !res_ready_o && !mbist_load_o |=> res_valid_i, clk_i,
              rst_ni)
  `LHS_ASSERT(a_rep_freed_falls, rep_msg_ready_o |=> !rep_msg_freed_o, clk_i, rst_ni)
  `LHS_ASSERT_I(a_rep_one_in_fifo, !rep_msg_ready_o || !rep_wait_q || rep_lost_q, clk_i, rst_ni)
  `LHS_ASSERT(a_rep_not_freed_down, !link_up && rep_wait_q |=> rep_wait_q, clk_i, rst_ni)
  `LHS_ASSERT(a_no_stream_in_memory,
              cfg_kind == KIND_MEMORY |-> !seed_wr_valid_o && !mask_wr_valid_o && !exp_wr_valid_o,
              clk_i, rst_ni)

endmodule
