// =============================================================================
// lhs_eng.sv
// Partition engine
// =============================================================================

`include "lhs_assert.svh"

module lhs_eng
  import lhs_pkg::*;
#(
  parameter int unsigned PART = 0
) (
  // Partition clock and resets
  input logic clk_i,
  input logic rst_ni,
  input logic por_ni,
  input logic test_en_i,

  // Link to the central controller
  input  link_fwd_t down_fwd_i,
  output link_bwd_t down_bwd_o,
  output link_fwd_t up_fwd_o,
  input  link_bwd_t up_bwd_i,

  // Debug segment
  input  logic         tck_i,
  input  logic         trst_ni,
  input  lhs_dbg_req_t dbg_req_i,
  output logic         dbg_tdo_o,

  // Partition sequencing
  output logic quiesce_req_o,
  input  logic quiesce_ack_i,
  output logic clamp_o,
  output logic part_reset_o,

  // Scan and capture
  output logic                  scan_en_o,
  output logic [NUM_GROUPS-1:0] shift_en_o,
  output logic                  capture_full_o,
  output logic                  capture_half_o,
  output logic [NUM_CHAINS-1:0] chain_in_o,
  input  logic [NUM_CHAINS-1:0] chain_out_i,

  // Memory BIST and repair
  output logic                  mem_en_o,
  output logic [ MEM_IDX_W-1:0] mem_id_o,
  output logic [MEM_ADDR_W-1:0] mem_addr_o,
  output logic                  mem_we_o,
  output logic                  mem_re_o,
  output logic [MEM_DATA_W-1:0] mem_wdata_o,
  input  logic [MEM_DATA_W-1:0] mem_rdata_i,
  output logic                  rep_we_o,
  output logic [ MEM_IDX_W-1:0] rep_id_o,
  output logic [  REPAIR_W-1:0] rep_data_o
);

  // ===========================================================================
  // Resets
  // ===========================================================================

  logic rst_n;
  logic por_n;
  logic trst_n;

  lhs_reset_sync u_rst_sync (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .rst_no   (rst_n)
  );

  lhs_reset_sync u_por_sync (
    .clk_i    (clk_i),
    .rst_ni   (por_ni),
    .test_en_i(test_en_i),
    .rst_no   (por_n)
  );

  lhs_reset_sync u_trst_sync (
    .clk_i    (tck_i),
    .rst_ni   (trst_ni),
    .test_en_i(test_en_i),
    .rst_no   (trst_n)
  );

  // Copy of the engine reset that asserts and releases at clock edges, for
  // the repair path, which must never see the reset between edges
  logic rep_rst_n;

  lhs_sync #(
    .WIDTH      (1),
    .RESET_VALUE(1'b0)
  ) u_rep_rst_sync (
    .clk_i (clk_i),
    .rst_ni(por_n),
    .d_i   (rst_ni),
    .q_o   (rep_rst_n)
  );

  // ===========================================================================
  // Internal signals
  // ===========================================================================

  lhs_eng_cfg_t                  cfg;
  logic                          cfg_active;
  logic                          load;
  logic                          link_up;
  logic                          start;
  logic                          start_ok;
  logic         [     TAG_W-1:0] start_tag;
  logic                          rate_set;
  rate_msg_t                     rate_msg;
  logic                          abort;
  logic                          release_msg;
  logic                          live;
  logic                          abortable;
  logic         [     TAG_W-1:0] live_tag;
  logic         [     SEQ_W-1:0] epoch;
  logic                          session_end;

  logic                          seed_wr_valid;
  logic         [          63:0] seed_wr_data;
  logic                          seed_wr_ready;
  logic                          mask_wr_valid;
  logic         [          63:0] mask_wr_data;
  logic                          exp_wr_valid;
  logic         [          63:0] exp_wr_data;
  logic                          seed_credit;
  logic                          seed_busy;
  logic                          exp_credit;

  logic                          loaded;
  logic                          stall;
  logic                          aborted_req;
  status_e                       aborted_status;
  logic                          aborted_no_effect;
  logic                          report_req;
  lhs_record_t                   record;
  logic                          report_done;

  logic                          run_req;
  logic                          abort_req;
  logic                          release_req;

  logic                          occ_enable;
  rate_t                         rate_req;
  rate_t                         rate_in_force;
  logic                          apply;
  logic                          op_valid;
  logic                          op_capture;
  logic                          op_launch;
  logic                          take;
  logic                          period_end;
  logic                          occ_busy;
  logic                          occ_scan_en;
  logic         [NUM_GROUPS-1:0] occ_shift_en;
  logic                          occ_capture_full;
  logic                          occ_capture_half;

  logic                          pattern;
  logic                          stim_step;
  logic                          seed_ready;
  logic         [NUM_CHAINS-1:0] stim_chain_in;
  logic         [    PRPG_W-1:0] stim_prpg;
  logic         [          63:0] mask_seed;
  logic                          flush_active;
  logic                          flush_bit;

  logic                          unload;
  logic                          resp_step;
  logic                          pattern_done;
  logic                          last;
  logic                          mask_seed_load;
  logic                          window_full;
  logic                          compared_all;
  logic                          fail;
  logic         [ PATTERN_W-1:0] fail_window;
  logic         [ PATTERN_W-1:0] windows;
  logic         [    MISR_W-1:0] misr;

  logic         [           3:0] ctrl_state;
  logic         [ PATTERN_W-1:0] pattern_count;
  logic                          stalled;

  // ===========================================================================
  // Partition sequencer
  // ===========================================================================

  iso_state_e                    iso_state;
  logic                          iso_held;
  logic                          iso_timeout;
  logic                          iso_engine_reset;
  logic                          iso_live;
  logic                          iso_ack_seen;
  logic                          iso_gate;

  lhs_iso u_iso (
    .clk_i         (clk_i),
    .por_ni        (por_n),
    .eng_rst_ni    (rst_n),
    .run_req_i     (run_req),
    .abort_req_i   (abort_req),
    .release_req_i (release_req),
    .quiesce_req_o (quiesce_req_o),
    .quiesce_ack_i (quiesce_ack_i),
    .clamp_o       (clamp_o),
    .part_reset_o  (part_reset_o),
    .scan_en_i     (occ_scan_en),
    .shift_en_i    (occ_shift_en),
    .capture_full_i(occ_capture_full),
    .capture_half_i(occ_capture_half),
    .scan_en_o     (scan_en_o),
    .shift_en_o    (shift_en_o),
    .capture_full_o(capture_full_o),
    .capture_half_o(capture_half_o),
    .state_o       (iso_state),
    .held_o        (iso_held),
    .timeout_o     (iso_timeout),
    .engine_reset_o(iso_engine_reset),
    .live_o        (iso_live),
    .ack_seen_o    (iso_ack_seen),
    .gate_o        (iso_gate)
  );

  // The sequencer is reset by por_ni alone, so its state is resampled here.
  // That reset can strike while the binary state code is being sampled and
  // tear it, so the view takes one more stage and reads the reset code while
  // the synchronized power-on reset is seen. The view lags the sequencer by
  // three cycles. Only flops are sampled, and the held and live flags are
  // decoded from the sampled state, because a decode in front of the
  // synchronizer can pulse when that reset strikes.
  localparam int unsigned ISO_VIEW_W = 6;

  logic     [ISO_VIEW_W-1:0] iso_sample;
  logic     [ISO_VIEW_W-1:0] iso_sample_q;
  logic     [ISO_VIEW_W-1:0] iso_view;
  logic                      iso_por_n;
  iso_msg_t                  iso_status;
  logic                      unverified;

  lhs_sync #(
    .WIDTH(ISO_VIEW_W)
  ) u_iso_view (
    .clk_i (clk_i),
    .rst_ni(rst_n),
    .d_i   ({iso_timeout, iso_engine_reset, iso_state}),
    .q_o   (iso_sample)
  );

  lhs_sync #(
    .WIDTH      (1),
    .RESET_VALUE(1'b0)
  ) u_iso_por (
    .clk_i (clk_i),
    .rst_ni(rst_n),
    .d_i   (por_n),
    .q_o   (iso_por_n)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      iso_sample_q <= '0;
    end else begin
      iso_sample_q <= iso_sample;
    end
  end

  assign iso_view = iso_por_n ? iso_sample_q : '0;

  always_comb begin
    iso_status              = '0;
    iso_status.unverified   = unverified;
    iso_status.timeout      = iso_view[5];
    iso_status.engine_reset = iso_view[4];
    iso_status.state        = iso_state_e'(iso_view[3:0]);
    iso_status.held         = iso_status.state == ISO_HELD;
    iso_status.live         = (iso_status.state != ISO_IDLE) && (iso_status.state != ISO_HELD);
  end

  // ===========================================================================
  // Memory session signals
  // ===========================================================================

  lhs_mbist_cfg_t                    mbist_cfg;
  sess_kind_e                        cfg_kind;
  sess_kind_e                        kind;
  rate_t                             occ_rate;
  logic                              occ_apply;
  logic                              rate_wait;
  logic           [            63:0] mem_beat;
  logic           [ MEM_COUNT_W-1:0] results;
  logic                              mbist_load;
  logic                              entry_wr_valid;
  logic           [            63:0] entry_wr_data;
  logic                              mbist_open;
  logic                              mem_credit;
  logic           [MEM_CREDIT_W-1:0] mem_credit_count;
  logic                              mem_run;
  logic                              mem_stop;
  logic                              mem_start;
  logic                              ctrl_abort;
  logic                              mem_done;
  logic           [ MEM_COUNT_W-1:0] mem_results;
  rate_t                             mbist_rate;
  logic                              mbist_apply;
  logic                              rep_msg_valid;
  logic           [            63:0] rep_msg;
  logic                              rep_msg_ready;
  logic                              rep_msg_freed;
  logic                              res_valid;
  logic           [            63:0] res_data;
  logic                              res_ready;
  logic                              res_pending;
  logic           [ MBIST_DBG_W-1:0] mbist_dbg;
  logic                              mbist_rep_new;
  logic                              mbist_rep_verified;

  // ===========================================================================
  // Link end
  // ===========================================================================

  lhs_eng_link u_link (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .down_fwd_i         (down_fwd_i),
    .down_bwd_o         (down_bwd_o),
    .up_fwd_o           (up_fwd_o),
    .up_bwd_i           (up_bwd_i),
    .link_up_o          (link_up),
    .cfg_o              (cfg),
    .mbist_cfg_o        (mbist_cfg),
    .cfg_kind_o         (cfg_kind),
    .cfg_active_o       (cfg_active),
    .load_o             (load),
    .start_o            (start),
    .start_ok_o         (start_ok),
    .start_tag_o        (start_tag),
    .rate_set_o         (rate_set),
    .rate_msg_o         (rate_msg),
    .abort_o            (abort),
    .release_o          (release_msg),
    .live_i             (live),
    .abortable_i        (abortable),
    .live_tag_i         (live_tag),
    .epoch_i            (epoch),
    .session_end_i      (session_end),
    .apply_i            (apply),
    .apply_rate_i       (rate_req),
    .rate_in_force_i    (rate_in_force),
    .rate_wait_o        (rate_wait),
    .seed_wr_valid_o    (seed_wr_valid),
    .seed_wr_data_o     (seed_wr_data),
    .seed_wr_ready_i    (seed_wr_ready),
    .mask_wr_valid_o    (mask_wr_valid),
    .mask_wr_data_o     (mask_wr_data),
    .exp_wr_valid_o     (exp_wr_valid),
    .exp_wr_data_o      (exp_wr_data),
    .seed_credit_i      (seed_credit),
    .exp_credit_i       (exp_credit),
    .mbist_load_o       (mbist_load),
    .entry_wr_valid_o   (entry_wr_valid),
    .entry_wr_data_o    (entry_wr_data),
    .mbist_open_o       (mbist_open),
    .mem_credit_o       (mem_credit),
    .mem_credit_count_o (mem_credit_count),
    .rep_msg_valid_i    (rep_msg_valid),
    .rep_msg_i          (rep_msg),
    .rep_msg_ready_o    (rep_msg_ready),
    .rep_msg_freed_o    (rep_msg_freed),
    .res_valid_i        (res_valid),
    .res_data_i         (res_data),
    .res_ready_o        (res_ready),
    .iso_status_i       (iso_status),
    .loaded_i           (loaded),
    .stall_i            (stall),
    .aborted_req_i      (aborted_req),
    .aborted_status_i   (aborted_status),
    .aborted_no_effect_i(aborted_no_effect),
    .report_req_i       (report_req),
    .report_kind_i      (kind),
    .record_i           (record),
    .mem_beat_i         (mem_beat),
    .results_i          (results),
    .report_done_o      (report_done)
  );

  // ===========================================================================
  // Session sequencer
  // ===========================================================================

  lhs_eng_ctrl #(
    .PART(PART)
  ) u_ctrl (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .cfg_i              (cfg),
    .link_up_i          (link_up),
    .start_i            (start),
    .start_ok_i         (start_ok),
    .start_tag_i        (start_tag),
    .start_kind_i       (cfg_kind),
    .rate_set_i         (rate_set),
    .rate_msg_i         (rate_msg),
    .abort_i            (abort),
    .release_i          (release_msg),
    .live_o             (live),
    .abortable_o        (abortable),
    .tag_o              (live_tag),
    .epoch_o            (epoch),
    .session_end_o      (session_end),
    .kind_o             (kind),
    .iso_state_i        (iso_status.state),
    .iso_held_i         (iso_status.held),
    .iso_timeout_i      (iso_status.timeout),
    .iso_por_i          (!iso_por_n),
    .run_req_o          (run_req),
    .abort_req_o        (abort_req),
    .release_req_o      (release_req),
    .occ_enable_o       (occ_enable),
    .rate_req_o         (rate_req),
    .op_valid_o         (op_valid),
    .op_capture_o       (op_capture),
    .op_launch_o        (op_launch),
    .take_i             (take),
    .period_end_i       (period_end),
    .occ_busy_i         (occ_busy),
    .apply_i            (apply),
    .rate_in_force_i    (rate_in_force),
    .occ_pause_i        (occ_rate.pause),
    .shift_en_i         (occ_shift_en),
    .chain_out_i        (chain_out_i),
    .mem_run_o          (mem_run),
    .mem_stop_o         (mem_stop),
    .mem_start_o        (mem_start),
    .abort_o            (ctrl_abort),
    .mem_done_i         (mem_done),
    .mem_results_i      (mem_results),
    .pattern_o          (pattern),
    .stim_step_o        (stim_step),
    .seed_ready_i       (seed_ready),
    .flush_active_o     (flush_active),
    .flush_bit_o        (flush_bit),
    .unload_o           (unload),
    .resp_step_o        (resp_step),
    .pattern_done_o     (pattern_done),
    .last_o             (last),
    .mask_seed_load_o   (mask_seed_load),
    .window_full_i      (window_full),
    .compared_all_i     (compared_all),
    .fail_i             (fail),
    .fail_window_i      (fail_window),
    .windows_i          (windows),
    .misr_i             (misr),
    .loaded_o           (loaded),
    .stall_o            (stall),
    .aborted_req_o      (aborted_req),
    .aborted_status_o   (aborted_status),
    .aborted_no_effect_o(aborted_no_effect),
    .report_req_o       (report_req),
    .record_o           (record),
    .mem_beat_o         (mem_beat),
    .results_o          (results),
    .report_done_i      (report_done),
    .state_o            (ctrl_state),
    .pattern_count_o    (pattern_count),
    .stalled_o          (stalled)
  );

  // ===========================================================================
  // Datapath clock gate
  // ===========================================================================

  logic dp_en_q;
  logic dp_open;
  logic dp_clk;

  // The gate is open during the engine reset, so that the datapath flops also
  // see their reset at a clock edge (a reset held from time zero has no edge).
  // It stays open while a seed read or its credit is in flight, because a
  // pulse frozen by the gate would reach the link after the next session's
  // configuration has taken the tag. Memory results queued after DONE keep
  // it open until they are sent, or until the link falls and drops them.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      dp_en_q <= 1'b1;
    end else begin
      dp_en_q <= cfg_active || live || seed_busy || (res_pending && mbist_open);
    end
  end

  assign dp_open = dp_en_q || test_en_i;

  lhs_clk_gate u_dp_gate (
    .clk_i    (clk_i),
    .en_i     (dp_en_q),
    .test_en_i(test_en_i),
    .clk_o    (dp_clk)
  );

  // ===========================================================================
  // Clock controller
  // ===========================================================================

  lhs_occ u_occ (
    .clk_i         (dp_clk),
    .rst_ni        (rst_n),
    .dead_before_i (cfg.dead_before),
    .dead_after_i  (cfg.dead_after),
    .order_i       (cfg.order),
    .launch_i      (cfg.launch),
    .enable_i      (occ_enable),
    .rate_i        (rate_req),
    .rate_o        (occ_rate),
    .apply_o       (occ_apply),
    .op_valid_i    (op_valid),
    .op_capture_i  (op_capture),
    .op_launch_i   (op_launch),
    .take_o        (take),
    .period_end_o  (period_end),
    .busy_o        (occ_busy),
    .scan_en_o     (occ_scan_en),
    .shift_en_o    (occ_shift_en),
    .capture_full_o(occ_capture_full),
    .capture_half_o(occ_capture_half)
  );

  // The rate in force and its rate points come from the unit of the session
  assign rate_in_force = (kind == KIND_MEMORY) ? mbist_rate : occ_rate;
  assign apply         = (kind == KIND_MEMORY) ? mbist_apply : occ_apply;

  // ===========================================================================
  // Stimulus and response
  // ===========================================================================

  // The memory BIST unit owns the seed memory from the first word of a memory
  // configuration until a logic configuration begins
  logic                   ram_req;
  logic                   ram_we;
  logic [SEED_ADDR_W-1:0] ram_addr;
  logic [           63:0] ram_wdata;
  logic [           63:0] ram_rdata;

  lhs_stim u_stim (
    .clk_i          (dp_clk),
    .rst_ni         (rst_n),
    .cfg_i          (cfg),
    .load_i         (load),
    .pattern_i      (pattern),
    .step_i         (stim_step),
    .chain_in_o     (stim_chain_in),
    .prpg_o         (stim_prpg),
    .seed_wr_valid_i(seed_wr_valid),
    .seed_wr_data_i (seed_wr_data),
    .seed_wr_ready_o(seed_wr_ready),
    .seed_ready_o   (seed_ready),
    .mask_seed_o    (mask_seed),
    .seed_credit_o  (seed_credit),
    .seed_busy_o    (seed_busy),
    .bist_sel_i     (cfg_kind == KIND_MEMORY),
    .bist_req_i     (ram_req),
    .bist_we_i      (ram_we),
    .bist_addr_i    (ram_addr),
    .bist_wdata_i   (ram_wdata),
    .bist_rdata_o   (ram_rdata)
  );

  lhs_resp u_resp (
    .clk_i           (dp_clk),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .load_i          (load),
    .chain_out_i     (chain_out_i),
    .shift_en_i      (occ_shift_en),
    .unload_i        (unload),
    .step_i          (resp_step),
    .pattern_done_i  (pattern_done),
    .last_i          (last),
    .mask_seed_i     (mask_seed),
    .mask_seed_load_i(mask_seed_load),
    .mask_wr_valid_i (mask_wr_valid),
    .mask_wr_data_i  (mask_wr_data),
    .exp_wr_valid_i  (exp_wr_valid),
    .exp_wr_data_i   (exp_wr_data),
    .exp_credit_o    (exp_credit),
    .window_full_o   (window_full),
    .misr_o          (misr),
    .fail_o          (fail),
    .fail_window_o   (fail_window),
    .windows_o       (windows),
    .compared_all_o  (compared_all)
  );

  // Flush data replaces the phase shifter while the flush runs
  assign chain_in_o = flush_active ? {NUM_CHAINS{flush_bit}} : stim_chain_in;

  // ===========================================================================
  // Memory BIST
  // ===========================================================================

  logic                  bist_mem_en;
  logic [ MEM_IDX_W-1:0] bist_mem_id;
  logic [MEM_ADDR_W-1:0] bist_mem_addr;
  logic                  bist_mem_we;
  logic                  bist_mem_re;
  logic [MEM_DATA_W-1:0] bist_mem_wdata;
  logic                  bist_rep_we;
  logic [ MEM_IDX_W-1:0] bist_rep_id;
  logic [  REPAIR_W-1:0] bist_rep_data;

  logic                  rep_busy;

  lhs_mbist u_mbist (
    .clk_i           (dp_clk),
    .rst_ni          (rst_n),
    .cfg_i           (mbist_cfg),
    .load_i          (mbist_load),
    .entry_wr_valid_i(entry_wr_valid),
    .entry_wr_data_i (entry_wr_data),
    .run_i           (mem_run),
    .stop_i          (mem_stop),
    .done_o          (mem_done),
    .results_o       (mem_results),
    .rate_i          (rate_req),
    .rate_wait_i     (rate_wait),
    .rate_o          (mbist_rate),
    .apply_o         (mbist_apply),
    .ram_req_o       (ram_req),
    .ram_we_o        (ram_we),
    .ram_addr_o      (ram_addr),
    .ram_wdata_o     (ram_wdata),
    .ram_rdata_i     (ram_rdata),
    .mem_en_o        (bist_mem_en),
    .mem_id_o        (bist_mem_id),
    .mem_addr_o      (bist_mem_addr),
    .mem_we_o        (bist_mem_we),
    .mem_re_o        (bist_mem_re),
    .mem_wdata_o     (bist_mem_wdata),
    .mem_rdata_i     (mem_rdata_i),
    .rep_we_o        (bist_rep_we),
    .rep_id_o        (bist_rep_id),
    .rep_data_o      (bist_rep_data),
    .rep_new_o       (mbist_rep_new),
    .rep_verified_o  (mbist_rep_verified),
    .rep_msg_valid_o (rep_msg_valid),
    .rep_msg_o       (rep_msg),
    .rep_msg_ready_i (rep_msg_ready),
    .rep_msg_freed_i (rep_msg_freed),
    .rep_busy_i      (rep_busy),
    .credit_i        (mem_credit),
    .credit_count_i  (mem_credit_count),
    .res_valid_o     (res_valid),
    .res_data_o      (res_data),
    .res_ready_i     (res_ready),
    .res_pending_o   (res_pending),
    .dbg_o           (mbist_dbg)
  );

  lhs_mem_port u_mem_port (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .por_ni        (por_n),
    .rep_rst_ni    (rep_rst_n),
    .gate_i        (iso_gate),
    .stop_i        (mem_stop),
    .abort_i       (ctrl_abort),
    .mem_start_i   (mem_start),
    .mem_en_i      (bist_mem_en),
    .mem_id_i      (bist_mem_id),
    .mem_addr_i    (bist_mem_addr),
    .mem_we_i      (bist_mem_we),
    .mem_re_i      (bist_mem_re),
    .mem_wdata_i   (bist_mem_wdata),
    .rep_we_i      (bist_rep_we),
    .rep_id_i      (bist_rep_id),
    .rep_data_i    (bist_rep_data),
    .rep_new_i     (mbist_rep_new),
    .rep_verified_i(mbist_rep_verified),
    .mem_en_o      (mem_en_o),
    .mem_id_o      (mem_id_o),
    .mem_addr_o    (mem_addr_o),
    .mem_we_o      (mem_we_o),
    .mem_re_o      (mem_re_o),
    .mem_wdata_o   (mem_wdata_o),
    .rep_we_o      (rep_we_o),
    .rep_id_o      (rep_id_o),
    .rep_data_o    (rep_data_o),
    .rep_busy_o    (rep_busy),
    .unverified_o  (unverified)
  );

  // ===========================================================================
  // Debug segment
  // ===========================================================================

  localparam int unsigned DBG_W = 224;

  logic [DBG_W-1:0] snapshot;

  assign snapshot = {
    mbist_dbg,
    misr,
    stim_prpg,
    11'd0,
    pattern_count,
    1'b0,
    cfg.launch,
    iso_status.engine_reset,
    iso_status.timeout,
    iso_status.held,
    stalled,
    rate_in_force.pause,
    live,
    iso_status.state,
    ctrl_state
  };

  lhs_eng_dbg #(
    .WIDTH(DBG_W)
  ) u_dbg (
    .clk_i     (clk_i),
    .rst_ni    (rst_n),
    .snapshot_i(snapshot),
    .tck_i     (tck_i),
    .trst_ni   (trst_n),
    .dbg_req_i (dbg_req_i),
    .dbg_tdo_o (dbg_tdo_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic scan_active;
  logic mem_active;

  assign scan_active = scan_en_o || (|shift_en_o) || capture_full_o || capture_half_o;
  assign mem_active = mem_en_o || mem_we_o || mem_re_o || (|mem_id_o) || (|mem_addr_o)
                   || (|mem_wdata_o) || rep_we_o || (|rep_id_o) || (|rep_data_o);

  `LHS_ASSERT(a_scan_isolated, scan_active |-> clamp_o && iso_ack_seen && quiesce_req_o, clk_i,
              por_n)
  `LHS_ASSERT(a_scan_not_in_reset, scan_active |-> !part_reset_o, clk_i, por_n)
  `LHS_ASSERT(a_mem_isolated, mem_active |-> clamp_o && iso_ack_seen && quiesce_req_o, clk_i, por_n)
  `LHS_ASSERT(a_mem_not_in_reset, mem_active |-> !part_reset_o, clk_i, por_n)

  // A new repair word is requested only once the central side has read its
  // REPAIR, and a verify pass ends only in a memory session
  `LHS_ASSERT(a_new_word_after_read, bist_rep_we && mbist_rep_new |-> rep_msg_freed, clk_i, rst_n)
  `LHS_ASSERT(a_verified_in_memory, mbist_rep_verified |-> kind == KIND_MEMORY, clk_i, rst_n)

  // A session uses the scan ports or the memory port, never both
  `LHS_ASSERT(a_one_port_kind, !(scan_active && mem_active), clk_i, por_n)
  `LHS_ASSERT(a_mem_port_in_memory, mem_en_o |-> kind == KIND_MEMORY, clk_i, rst_n)
  `LHS_ASSERT(a_scan_in_logic, scan_active |-> kind == KIND_LOGIC, clk_i, rst_n)
  `LHS_ASSERT(a_shift_with_scan_en, (|shift_en_o) |-> scan_en_o, clk_i, por_n)

  // Chain inputs within a shift period. Group 0 opens every period and every
  // later cycle of the period has a group enabled.
  `LHS_ASSERT(a_chain_in_period, (|shift_en_o) && !shift_en_o[0] |-> $stable(chain_in_o), clk_i,
              rst_n)

  // Gated pulses read by the link and the sequencer are all low while the
  // datapath clock is stopped, so none is held over to the next session. The
  // clock controller's rate point is left out, because it is high in every
  // idle cycle and its readers act on it only while a session runs.
  `LHS_ASSERT(a_gate_stops_quiet,
              !dp_open |-> !seed_busy && !exp_credit && !occ_busy && !take && !period_end, clk_i,
              rst_n)

  // Strobes into the memory BIST unit are never frozen by the gate. A credit
  // after the last result is sent may be, and it is no longer needed.
  `LHS_ASSERT(a_gate_open_for_mbist,
              mbist_load || entry_wr_valid || res_ready || rep_msg_ready || mem_run |-> dp_open,
              clk_i, rst_n)

  // Sequencer view, as a torn sample would break it
  `LHS_ASSERT(a_iso_view_code, iso_view[3:0] <= 4'(ISO_ACK_WAIT), clk_i, rst_n)
  `LHS_ASSERT(a_iso_view_held, iso_por_n && $past(rst_n, 1) && $past(rst_n, 2) && $past(rst_n, 3)
                               |-> iso_status.held == $past(iso_held, 3), clk_i, rst_n)
  `LHS_ASSERT(a_iso_view_live, iso_por_n && $past(rst_n, 1) && $past(rst_n, 2) && $past(rst_n, 3)
                               |-> iso_status.live == $past(iso_live, 3), clk_i, rst_n)
  `LHS_ASSERT(a_iso_view_flags, iso_status.timeout || iso_status.engine_reset |-> iso_status.held,
              clk_i, rst_n)

endmodule
