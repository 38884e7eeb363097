// =============================================================================
// lhs_core.sv
// Central controller of the logic BIST subsystem
// =============================================================================

`include "lhs_assert.svh"

module lhs_core
  import lhs_pkg::*;
  import lhs_dma_pkg::*;
(
  // Central clock and reset
  input logic clk_i,
  input logic rst_ni,
  input logic test_en_i,

  // APB4 slave
  input  logic [  APB_ADDR_W-1:0] paddr_i,
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [             2:0] pprot_i,
  input  logic [  APB_DATA_W-1:0] pwdata_i,
  input  logic [APB_DATA_W/8-1:0] pstrb_i,
  output logic                    pready_o,
  output logic [  APB_DATA_W-1:0] prdata_o,
  output logic                    pslverr_o,

  // AXI4 manager, write address
  output logic [  AXI_ID_W-1:0] axi_awid_o,
  output logic [AXI_ADDR_W-1:0] axi_awaddr_o,
  output logic [           7:0] axi_awlen_o,
  output logic [           2:0] axi_awsize_o,
  output logic [           1:0] axi_awburst_o,
  output logic [           3:0] axi_awcache_o,
  output logic [           2:0] axi_awprot_o,
  output logic                  axi_awvalid_o,
  input  logic                  axi_awready_i,

  // AXI4 manager, write data
  output logic [AXI_DATA_W-1:0] axi_wdata_o,
  output logic [AXI_STRB_W-1:0] axi_wstrb_o,
  output logic                  axi_wlast_o,
  output logic                  axi_wvalid_o,
  input  logic                  axi_wready_i,

  // AXI4 manager, write response
  input  logic [AXI_ID_W-1:0] axi_bid_i,
  input  logic [         1:0] axi_bresp_i,
  input  logic                axi_bvalid_i,
  output logic                axi_bready_o,

  // AXI4 manager, read address
  output logic [  AXI_ID_W-1:0] axi_arid_o,
  output logic [AXI_ADDR_W-1:0] axi_araddr_o,
  output logic [           7:0] axi_arlen_o,
  output logic [           2:0] axi_arsize_o,
  output logic [           1:0] axi_arburst_o,
  output logic [           3:0] axi_arcache_o,
  output logic [           2:0] axi_arprot_o,
  output logic                  axi_arvalid_o,
  input  logic                  axi_arready_i,

  // AXI4 manager, read data
  input  logic [  AXI_ID_W-1:0] axi_rid_i,
  input  logic [AXI_DATA_W-1:0] axi_rdata_i,
  input  logic [           1:0] axi_rresp_i,
  input  logic                  axi_rlast_i,
  input  logic                  axi_rvalid_i,
  output logic                  axi_rready_o,

  // Power controller budget handshake
  input  logic               pwr_req_i,
  input  logic [LEVEL_W-1:0] pwr_level_i,
  output logic               pwr_ack_o,

  // RAS reports, interrupt and fault
  output logic     ras_valid_o,
  input  logic     ras_ready_i,
  output lhs_ras_t ras_data_o,
  output logic     irq_o,
  output logic     fault_o,

  // IEEE 1149.1 TAP
  input  logic tck_i,
  input  logic trst_ni,
  input  logic tms_i,
  input  logic tdi_i,
  output logic tdo_o,
  output logic tdo_en_o,

  // Engine links and debug segments
  output link_fwd_t    [NUM_PART-1:0] down_fwd_o,
  input  link_bwd_t    [NUM_PART-1:0] down_bwd_i,
  input  link_fwd_t    [NUM_PART-1:0] up_fwd_i,
  output link_bwd_t    [NUM_PART-1:0] up_bwd_o,
  output lhs_dbg_req_t [NUM_PART-1:0] dbg_req_o,
  input  logic         [NUM_PART-1:0] dbg_tdo_i
);

  // ===========================================================================
  // Resets
  // ===========================================================================

  logic rst_n;
  logic trst_n;

  lhs_reset_sync u_rst_sync (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_en_i(test_en_i),
    .rst_no   (rst_n)
  );

  lhs_reset_sync u_trst_sync (
    .clk_i    (tck_i),
    .rst_ni   (trst_ni),
    .test_en_i(test_en_i),
    .rst_no   (trst_n)
  );

  // ===========================================================================
  // Internal signals
  // ===========================================================================

  // Registers and TAP
  logic                                                    tap_req;
  logic                                                    tap_write;
  logic             [     APB_ADDR_W-1:0]                  tap_addr;
  logic             [               31:0]                  tap_wdata;
  logic             [               31:0]                  tap_rdata;
  logic                                                    tap_err;
  logic                                                    tap_done;
  logic                                                    tap_lock;
  lhs_cfg_t                                                cfg;
  lhs_tables_t                                             tables;
  lhs_tables_t                                             shadow;
  logic                                                    commit_pending;
  logic                                                    commit_apply;
  logic                                                    sw_abort;
  logic             [         PART_W-1:0]                  sw_abort_part;
  logic                                                    sw_release;
  logic             [         PART_W-1:0]                  sw_release_part;
  lhs_part_status_t [       NUM_PART-1:0]                  part_status;
  logic             [       NUM_PART-1:0]                  unverified;
  lhs_pwr_status_t                                         pwr_status;
  logic             [               15:0]                  ring_head;
  lhs_events_t                                             events;

  // Command queue
  logic             [    QUEUE_DEPTH-1:0]                  q_valid;
  lhs_cmd_t         [    QUEUE_DEPTH-1:0]                  q_cmd;
  logic             [    QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_older;
  logic             [    QUEUE_DEPTH-1:0]                  q_alloc;
  logic                                                    q_remove;
  logic             [    QUEUE_IDX_W-1:0]                  q_remove_idx;
  logic             [    QUEUE_DEPTH-1:0]                  q_inflight;

  // Scheduler and token manager
  logic                                                    offer_valid;
  lhs_cmd_t                                                offer_cmd;
  logic             [         COST_W-1:0]                  offer_cost;
  logic                                                    offer_reserved;
  logic                                                    offer_take;
  logic                                                    reserve_valid;
  logic             [         COST_W-1:0]                  reserve_cost;
  logic             [        TOTAL_W-1:0]                  room;
  logic             [       BUDGET_W-1:0]                  budget_in_force;
  logic                                                    unfundable;

  // Token manager and session table
  logic                                                    admit;
  logic             [         PART_W-1:0]                  admit_part;
  lhs_cmd_t                                                admit_cmd;
  logic             [       NUM_PART-1:0]                  rate_req;
  rate_msg_t        [       NUM_PART-1:0]                  rate_msg;
  logic             [       NUM_PART-1:0]                  rate_ready;
  logic             [       NUM_PART-1:0]                  iso_ready;
  logic             [       NUM_PART-1:0]                  loaded;
  logic             [       NUM_PART-1:0]                  rate_done;
  rate_msg_t        [       NUM_PART-1:0]                  rate_done_msg;
  logic             [       NUM_PART-1:0]                  stall;
  logic             [       NUM_PART-1:0][      SEQ_W-1:0] stall_epoch;
  logic             [       NUM_PART-1:0]                  session_end;
  logic             [       NUM_PART-1:0]                  row_idle;
  logic             [       NUM_PART-1:0]                  active;
  lhs_events_t                                             sess_events;

  logic             [       NUM_PART-1:0][     COST_W-1:0] held_tokens;

  // Session table and memory traffic
  logic                                                    desc_req;
  logic             [         PART_W-1:0]                  desc_req_part;
  logic             [     AXI_ADDR_W-1:0]                  desc_req_addr;
  logic             [     DESC_IDX_W-1:0]                  desc_req_len;
  logic             [     DESC_IDX_W-1:0]                  desc_req_first;
  logic                                                    desc_req_hold;
  logic                                                    desc_req_ready;
  logic                                                    desc_valid;
  logic             [         PART_W-1:0]                  desc_part;
  logic             [               63:0]                  desc_word;
  logic             [     DESC_IDX_W-1:0]                  desc_index;
  logic                                                    desc_err;
  logic             [       NUM_PART-1:0]                  desc_room;
  logic                                                    stream_start;
  logic             [         PART_W-1:0]                  stream_part;
  logic             [          TAG_W-1:0]                  stream_tag;
  logic             [     AXI_ADDR_W-1:0]                  stream_seed_addr;
  logic             [               21:0]                  stream_seed_words;
  logic             [     AXI_ADDR_W-1:0]                  stream_mask_addr;
  logic             [                8:0]                  stream_mask_beats;
  logic             [     AXI_ADDR_W-1:0]                  stream_exp_addr;
  logic             [               21:0]                  stream_exp_words;
  logic                                                    stream_stop;
  logic             [         PART_W-1:0]                  stream_stop_part;
  logic                                                    data_valid;
  logic             [         PART_W-1:0]                  data_part;
  lhs_msg_t                                                data_msg;
  logic             [       NUM_PART-1:0]                  data_room;
  logic             [       NUM_PART-1:0]                  mask_done;
  logic                                                    seed_credit;
  logic                                                    exp_credit;
  logic             [         PART_W-1:0]                  credit_part;
  logic             [               15:0]                  credit_count;
  logic                                                    read_err;
  logic             [         PART_W-1:0]                  read_err_part;
  logic             [       NUM_PART-1:0]                  reads_idle;

  // Records
  logic                                                    rec_valid;
  lhs_record_t                                             rec;
  logic                                                    rec_memory;
  logic                                                    rec_ready;
  logic                                                    wr_req_valid;
  logic             [     AXI_ADDR_W-1:0]                  wr_req_addr;
  logic             [RECORD_BEATS*64-1:0]                  wr_req_data;
  logic                                                    wr_req_ready;
  logic                                                    wr_resp_valid;
  logic                                                    wr_resp_err;
  logic                                                    record_written;
  logic                                                    session_done;
  logic                                                    session_fail;
  logic                                                    record_lost;

  // ===========================================================================
  // Registers and TAP
  // ===========================================================================

  lhs_regs u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .paddr_i          (paddr_i),
    .psel_i           (psel_i),
    .penable_i        (penable_i),
    .pwrite_i         (pwrite_i),
    .pprot_i          (pprot_i),
    .pwdata_i         (pwdata_i),
    .pstrb_i          (pstrb_i),
    .pready_o         (pready_o),
    .prdata_o         (prdata_o),
    .pslverr_o        (pslverr_o),
    .tap_req_i        (tap_req),
    .tap_write_i      (tap_write),
    .tap_addr_i       (tap_addr),
    .tap_wdata_i      (tap_wdata),
    .tap_rdata_o      (tap_rdata),
    .tap_err_o        (tap_err),
    .tap_done_o       (tap_done),
    .tap_lock_i       (tap_lock),
    .cfg_o            (cfg),
    .tables_o         (tables),
    .shadow_o         (shadow),
    .commit_pending_o (commit_pending),
    .commit_apply_i   (commit_apply),
    .q_valid_o        (q_valid),
    .q_cmd_o          (q_cmd),
    .q_older_o        (q_older),
    .q_alloc_o        (q_alloc),
    .q_remove_i       (q_remove),
    .q_remove_idx_i   (q_remove_idx),
    .q_inflight_i     (q_inflight),
    .sw_abort_o       (sw_abort),
    .sw_abort_part_o  (sw_abort_part),
    .sw_release_o     (sw_release),
    .sw_release_part_o(sw_release_part),
    .part_status_i    (part_status),
    .unverified_i     (unverified),
    .pwr_status_i     (pwr_status),
    .part_tokens_i    (held_tokens),
    .ring_head_i      (ring_head),
    .events_i         (events),
    .irq_o            (irq_o),
    .fault_o          (fault_o)
  );

  lhs_tap u_tap (
    .tck_i      (tck_i),
    .trst_ni    (trst_n),
    .tms_i      (tms_i),
    .tdi_i      (tdi_i),
    .tdo_o      (tdo_o),
    .tdo_en_o   (tdo_en_o),
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .tap_req_o  (tap_req),
    .tap_write_o(tap_write),
    .tap_addr_o (tap_addr),
    .tap_wdata_o(tap_wdata),
    .tap_rdata_i(tap_rdata),
    .tap_err_i  (tap_err),
    .tap_done_i (tap_done),
    .tap_lock_o (tap_lock),
    .dbg_req_o  (dbg_req_o),
    .dbg_tdo_i  (dbg_tdo_i)
  );

  // ===========================================================================
  // Scheduler and token manager
  // ===========================================================================

  lhs_sched u_sched (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .test_en_i        (test_en_i),
    .cfg_i            (cfg),
    .tables_i         (tables),
    .q_valid_i        (q_valid),
    .q_cmd_i          (q_cmd),
    .q_older_i        (q_older),
    .q_alloc_i        (q_alloc),
    .q_remove_o       (q_remove),
    .q_remove_idx_o   (q_remove_idx),
    .q_inflight_o     (q_inflight),
    .row_idle_i       (row_idle),
    .active_i         (active),
    .offer_valid_o    (offer_valid),
    .offer_cmd_o      (offer_cmd),
    .offer_cost_o     (offer_cost),
    .offer_reserved_o (offer_reserved),
    .offer_take_i     (offer_take),
    .reserve_valid_o  (reserve_valid),
    .reserve_cost_o   (reserve_cost),
    .room_i           (room),
    .budget_in_force_i(budget_in_force),
    .unfundable_o     (unfundable)
  );

  lhs_pwr u_pwr (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .pwr_req_i        (pwr_req_i),
    .pwr_level_i      (pwr_level_i),
    .pwr_ack_o        (pwr_ack_o),
    .cfg_i            (cfg),
    .tables_i         (tables),
    .shadow_i         (shadow),
    .commit_pending_i (commit_pending),
    .commit_apply_o   (commit_apply),
    .offer_valid_i    (offer_valid),
    .offer_cmd_i      (offer_cmd),
    .offer_cost_i     (offer_cost),
    .offer_reserved_i (offer_reserved),
    .offer_take_o     (offer_take),
    .reserve_valid_i  (reserve_valid),
    .reserve_cost_i   (reserve_cost),
    .room_o           (room),
    .budget_in_force_o(budget_in_force),
    .admit_o          (admit),
    .admit_part_o     (admit_part),
    .admit_cmd_o      (admit_cmd),
    .rate_req_o       (rate_req),
    .rate_msg_o       (rate_msg),
    .rate_ready_i     (rate_ready),
    .iso_ready_i      (iso_ready),
    .loaded_i         (loaded),
    .rate_done_i      (rate_done),
    .rate_done_msg_i  (rate_done_msg),
    .stall_i          (stall),
    .stall_epoch_i    (stall_epoch),
    .end_i            (session_end),
    .pwr_status_o     (pwr_status),
    .held_tokens_o    (held_tokens)
  );

  // ===========================================================================
  // Session table
  // ===========================================================================

  lhs_sess u_sess (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .down_fwd_o         (down_fwd_o),
    .down_bwd_i         (down_bwd_i),
    .up_fwd_i           (up_fwd_i),
    .up_bwd_o           (up_bwd_o),
    .admit_i            (admit),
    .admit_part_i       (admit_part),
    .admit_cmd_i        (admit_cmd),
    .rate_req_i         (rate_req),
    .rate_msg_i         (rate_msg),
    .rate_ready_o       (rate_ready),
    .iso_ready_o        (iso_ready),
    .rate_done_o        (rate_done),
    .rate_done_msg_o    (rate_done_msg),
    .stall_o            (stall),
    .stall_epoch_o      (stall_epoch),
    .loaded_o           (loaded),
    .end_o              (session_end),
    .row_idle_o         (row_idle),
    .active_o           (active),
    .sw_abort_i         (sw_abort),
    .sw_abort_part_i    (sw_abort_part),
    .sw_release_i       (sw_release),
    .sw_release_part_i  (sw_release_part),
    .part_status_o      (part_status),
    .unverified_o       (unverified),
    .events_o           (sess_events),
    .desc_req_o         (desc_req),
    .desc_req_part_o    (desc_req_part),
    .desc_req_addr_o    (desc_req_addr),
    .desc_req_len_o     (desc_req_len),
    .desc_req_first_o   (desc_req_first),
    .desc_req_hold_o    (desc_req_hold),
    .desc_req_ready_i   (desc_req_ready),
    .desc_valid_i       (desc_valid),
    .desc_part_i        (desc_part),
    .desc_word_i        (desc_word),
    .desc_index_i       (desc_index),
    .desc_err_i         (desc_err),
    .desc_room_o        (desc_room),
    .stream_start_o     (stream_start),
    .stream_part_o      (stream_part),
    .stream_tag_o       (stream_tag),
    .stream_seed_addr_o (stream_seed_addr),
    .stream_seed_words_o(stream_seed_words),
    .stream_mask_addr_o (stream_mask_addr),
    .stream_mask_beats_o(stream_mask_beats),
    .stream_exp_addr_o  (stream_exp_addr),
    .stream_exp_words_o (stream_exp_words),
    .data_valid_i       (data_valid),
    .data_part_i        (data_part),
    .data_msg_i         (data_msg),
    .data_room_o        (data_room),
    .mask_done_i        (mask_done),
    .seed_credit_o      (seed_credit),
    .exp_credit_o       (exp_credit),
    .credit_part_o      (credit_part),
    .credit_count_o     (credit_count),
    .read_err_i         (read_err),
    .read_err_part_i    (read_err_part),
    .reads_idle_i       (reads_idle),
    .stream_stop_o      (stream_stop),
    .stream_stop_part_o (stream_stop_part),
    .rec_valid_o        (rec_valid),
    .rec_o              (rec),
    .rec_memory_o       (rec_memory),
    .rec_ready_i        (rec_ready)
  );

  // ===========================================================================
  // Memory traffic and records
  // ===========================================================================

  lhs_dma u_dma (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .axi_awid_o         (axi_awid_o),
    .axi_awaddr_o       (axi_awaddr_o),
    .axi_awlen_o        (axi_awlen_o),
    .axi_awsize_o       (axi_awsize_o),
    .axi_awburst_o      (axi_awburst_o),
    .axi_awcache_o      (axi_awcache_o),
    .axi_awprot_o       (axi_awprot_o),
    .axi_awvalid_o      (axi_awvalid_o),
    .axi_awready_i      (axi_awready_i),
    .axi_wdata_o        (axi_wdata_o),
    .axi_wstrb_o        (axi_wstrb_o),
    .axi_wlast_o        (axi_wlast_o),
    .axi_wvalid_o       (axi_wvalid_o),
    .axi_wready_i       (axi_wready_i),
    .axi_bid_i          (axi_bid_i),
    .axi_bresp_i        (axi_bresp_i),
    .axi_bvalid_i       (axi_bvalid_i),
    .axi_bready_o       (axi_bready_o),
    .axi_arid_o         (axi_arid_o),
    .axi_araddr_o       (axi_araddr_o),
    .axi_arlen_o        (axi_arlen_o),
    .axi_arsize_o       (axi_arsize_o),
    .axi_arburst_o      (axi_arburst_o),
    .axi_arcache_o      (axi_arcache_o),
    .axi_arprot_o       (axi_arprot_o),
    .axi_arvalid_o      (axi_arvalid_o),
    .axi_arready_i      (axi_arready_i),
    .axi_rid_i          (axi_rid_i),
    .axi_rdata_i        (axi_rdata_i),
    .axi_rresp_i        (axi_rresp_i),
    .axi_rlast_i        (axi_rlast_i),
    .axi_rvalid_i       (axi_rvalid_i),
    .axi_rready_o       (axi_rready_o),
    .desc_req_i         (desc_req),
    .desc_req_part_i    (desc_req_part),
    .desc_req_addr_i    (desc_req_addr),
    .desc_req_len_i     (desc_req_len),
    .desc_req_first_i   (desc_req_first),
    .desc_req_hold_i    (desc_req_hold),
    .desc_req_ready_o   (desc_req_ready),
    .desc_valid_o       (desc_valid),
    .desc_part_o        (desc_part),
    .desc_word_o        (desc_word),
    .desc_index_o       (desc_index),
    .desc_err_o         (desc_err),
    .desc_room_i        (desc_room),
    .stream_start_i     (stream_start),
    .stream_part_i      (stream_part),
    .stream_tag_i       (stream_tag),
    .stream_seed_addr_i (stream_seed_addr),
    .stream_seed_words_i(stream_seed_words),
    .stream_mask_addr_i (stream_mask_addr),
    .stream_mask_beats_i(stream_mask_beats),
    .stream_exp_addr_i  (stream_exp_addr),
    .stream_exp_words_i (stream_exp_words),
    .stream_stop_i      (stream_stop),
    .stream_stop_part_i (stream_stop_part),
    .data_valid_o       (data_valid),
    .data_part_o        (data_part),
    .data_msg_o         (data_msg),
    .data_room_i        (data_room),
    .mask_done_o        (mask_done),
    .seed_credit_i      (seed_credit),
    .exp_credit_i       (exp_credit),
    .credit_part_i      (credit_part),
    .credit_count_i     (credit_count),
    .read_err_o         (read_err),
    .read_err_part_o    (read_err_part),
    .reads_idle_o       (reads_idle),
    .wr_req_valid_i     (wr_req_valid),
    .wr_req_addr_i      (wr_req_addr),
    .wr_req_data_i      (wr_req_data),
    .wr_req_ready_o     (wr_req_ready),
    .wr_resp_valid_o    (wr_resp_valid),
    .wr_resp_err_o      (wr_resp_err)
  );

  lhs_log u_log (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .rec_valid_i     (rec_valid),
    .rec_i           (rec),
    .rec_memory_i    (rec_memory),
    .rec_ready_o     (rec_ready),
    .wr_req_valid_o  (wr_req_valid),
    .wr_req_addr_o   (wr_req_addr),
    .wr_req_data_o   (wr_req_data),
    .wr_req_ready_i  (wr_req_ready),
    .wr_resp_valid_i (wr_resp_valid),
    .wr_resp_err_i   (wr_resp_err),
    .cfg_i           (cfg),
    .ring_head_o     (ring_head),
    .ras_valid_o     (ras_valid_o),
    .ras_ready_i     (ras_ready_i),
    .ras_data_o      (ras_data_o),
    .record_written_o(record_written),
    .session_done_o  (session_done),
    .session_fail_o  (session_fail),
    .record_lost_o   (record_lost)
  );

  // ===========================================================================
  // Status events
  // ===========================================================================

  always_comb begin
    events                = sess_events;
    events.record_written = record_written;
    events.session_done   = session_done;
    events.session_fail   = session_fail;
    events.record_lost    = record_lost;
    events.unfundable     = unfundable;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_admit_idle_row, admit |-> (part_status[admit_part].row == ROW_IDLE), clk_i, rst_n)
  `LHS_ASSERT(a_admit_part_match, admit |-> (admit_cmd.part == admit_part), clk_i, rst_n)
  `LHS_ASSERT(a_rate_req_ready, (rate_req & ~rate_ready) == '0, clk_i, rst_n)
  `LHS_ASSERT(a_end_of_active, (session_end & ~$past(active)) == '0, clk_i, rst_n)
  `LHS_ASSERT(a_remove_valid, q_remove |-> q_valid[q_remove_idx], clk_i, rst_n)
  `LHS_ASSERT_STABLE(a_desc_req_held, desc_req, desc_req_ready, {desc_req_part, desc_req_addr},
                     clk_i, rst_n)
  `LHS_ASSERT_STABLE(a_rec_held, rec_valid, rec_ready, {rec, rec_memory}, clk_i, rst_n)
  `LHS_ASSERT_STABLE(a_wr_req_held, wr_req_valid, wr_req_ready, {wr_req_addr, wr_req_data}, clk_i,
                     rst_n)
  `LHS_ASSERT(a_data_part_range, data_valid |-> (data_part < PART_W'(NUM_PART)), clk_i, rst_n)
  `LHS_ASSERT(a_stream_start_admitted, stream_start |-> active[stream_part], clk_i, rst_n)

endmodule
