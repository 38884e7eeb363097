// =============================================================================
// fv_eng_m108_miter.sv
// Original and mutant link end with the memory BIST unit
// =============================================================================

// The engine's link end and its memory BIST unit, in two copies that differ
// by row m108, with the datapath clock gate of the engine in front of each
// unit. Every other input of both is free and shared.
module fv_eng_m108_miter
  import lhs_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input link_fwd_t              down_fwd,
  input link_bwd_t              up_bwd,
  input logic                   live,
  input logic                   abortable,
  input logic [TAG_W-1:0]       live_tag,
  input logic [SEQ_W-1:0]       epoch,
  input logic                   session_end,
  input logic                   apply,
  input rate_t                  apply_rate,
  input rate_t                  rate_in_force,
  input logic                   seed_wr_ready,
  input logic                   seed_credit,
  input logic                   exp_credit,
  input iso_msg_t               iso_status,
  input logic                   loaded,
  input logic                   stall,
  input logic                   aborted_req,
  input status_e                aborted_status,
  input logic                   aborted_no_effect,
  input logic                   report_req,
  input sess_kind_e             report_kind,
  input lhs_record_t            record,
  input logic [63:0]            mem_beat,
  input logic [MEM_COUNT_W-1:0] results,
  input logic                   mem_run,
  input logic                   mem_stop,
  input rate_t                  rate_req,
  input logic                   rate_wait,
  input logic [63:0]            ram_rdata,
  input logic [MEM_DATA_W-1:0]  mem_rdata,
  input logic                   seed_busy,
  input logic                   rep_busy,
  input logic                   test_en
);

  // ===========================================================================
  // Signals of both copies
  // ===========================================================================

  // Outputs that leave the two units
  typedef struct packed {
    link_bwd_t              down_bwd;
    link_fwd_t              up_fwd;
    logic                   link_up;
    lhs_eng_cfg_t           cfg;
    sess_kind_e             cfg_kind;
    logic                   load;
    logic                   start;
    logic                   start_ok;
    logic [TAG_W-1:0]       start_tag;
    logic                   rate_set;
    rate_msg_t              rate_msg;
    logic                   abort;
    logic                   release_msg;
    logic                   rate_wait;
    logic                   seed_wr_valid;
    logic [63:0]            seed_wr_data;
    logic                   mask_wr_valid;
    logic [63:0]            mask_wr_data;
    logic                   exp_wr_valid;
    logic [63:0]            exp_wr_data;
    logic                   report_done;
    logic                   done;
    logic [MEM_COUNT_W-1:0] results;
    rate_t                  rate;
    logic                   apply;
    logic                   ram_req;
    logic                   ram_we;
    logic [SEED_ADDR_W-1:0] ram_addr;
    logic [63:0]            ram_wdata;
    logic                   mem_en;
    logic [MEM_IDX_W-1:0]   mem_id;
    logic [MEM_ADDR_W-1:0]  mem_addr;
    logic                   mem_we;
    logic                   mem_re;
    logic [MEM_DATA_W-1:0]  mem_wdata;
    logic                   rep_we;
    logic [MEM_IDX_W-1:0]   rep_id;
    lhs_repair_t            rep_data;
    logic                   rep_new;
    logic                   rep_verified;
    logic [47:0]            dbg;
    logic                   dp_en;
  } ports_t;

  // Signals between the link end and the unit
  typedef struct packed {
    lhs_mbist_cfg_t          mbist_cfg;
    logic                    cfg_active;
    logic                    mbist_load;
    logic                    entry_wr_valid;
    logic [63:0]             entry_wr_data;
    logic                    mbist_open;
    logic                    mem_credit;
    logic [MEM_CREDIT_W-1:0] mem_credit_count;
    logic                    rep_msg_valid;
    logic [63:0]             rep_msg;
    logic                    rep_msg_ready;
    logic                    rep_msg_freed;
    logic                    res_valid;
    logic [63:0]             res_data;
    logic                    res_ready;
    logic                    res_pending;
  } inner_t;

  ports_t gold;
  ports_t mutant;
  inner_t gold_in;
  inner_t mutant_in;
  logic   gold_dp_clk;
  logic   mutant_dp_clk;

  // ===========================================================================
  // Original copy
  // ===========================================================================

  lhs_eng_link u_gold_link (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .down_fwd_i         (down_fwd),
    .down_bwd_o         (gold.down_bwd),
    .up_fwd_o           (gold.up_fwd),
    .up_bwd_i           (up_bwd),
    .link_up_o          (gold.link_up),
    .cfg_o              (gold.cfg),
    .mbist_cfg_o        (gold_in.mbist_cfg),
    .cfg_kind_o         (gold.cfg_kind),
    .cfg_active_o       (gold_in.cfg_active),
    .load_o             (gold.load),
    .start_o            (gold.start),
    .start_ok_o         (gold.start_ok),
    .start_tag_o        (gold.start_tag),
    .rate_set_o         (gold.rate_set),
    .rate_msg_o         (gold.rate_msg),
    .abort_o            (gold.abort),
    .release_o          (gold.release_msg),
    .live_i             (live),
    .abortable_i        (abortable),
    .live_tag_i         (live_tag),
    .epoch_i            (epoch),
    .session_end_i      (session_end),
    .apply_i            (apply),
    .apply_rate_i       (apply_rate),
    .rate_in_force_i    (rate_in_force),
    .rate_wait_o        (gold.rate_wait),
    .seed_wr_valid_o    (gold.seed_wr_valid),
    .seed_wr_data_o     (gold.seed_wr_data),
    .seed_wr_ready_i    (seed_wr_ready),
    .mask_wr_valid_o    (gold.mask_wr_valid),
    .mask_wr_data_o     (gold.mask_wr_data),
    .exp_wr_valid_o     (gold.exp_wr_valid),
    .exp_wr_data_o      (gold.exp_wr_data),
    .seed_credit_i      (seed_credit),
    .exp_credit_i       (exp_credit),
    .mbist_load_o       (gold_in.mbist_load),
    .entry_wr_valid_o   (gold_in.entry_wr_valid),
    .entry_wr_data_o    (gold_in.entry_wr_data),
    .mbist_open_o       (gold_in.mbist_open),
    .mem_credit_o       (gold_in.mem_credit),
    .mem_credit_count_o (gold_in.mem_credit_count),
    .rep_msg_valid_i    (gold_in.rep_msg_valid),
    .rep_msg_i          (gold_in.rep_msg),
    .rep_msg_ready_o    (gold_in.rep_msg_ready),
    .rep_msg_freed_o    (gold_in.rep_msg_freed),
    .res_valid_i        (gold_in.res_valid),
    .res_data_i         (gold_in.res_data),
    .res_ready_o        (gold_in.res_ready),
    .iso_status_i       (iso_status),
    .loaded_i           (loaded),
    .stall_i            (stall),
    .aborted_req_i      (aborted_req),
    .aborted_status_i   (aborted_status),
    .aborted_no_effect_i(aborted_no_effect),
    .report_req_i       (report_req),
    .report_kind_i      (report_kind),
    .record_i           (record),
    .mem_beat_i         (mem_beat),
    .results_i          (results),
    .report_done_o      (gold.report_done)
  );

  // Datapath clock gate as the engine has it, open during reset. The unit's
  // registers take their next value only in a step in which it is open.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gold.dp_en <= 1'b1;
    end else begin
      gold.dp_en <= gold_in.cfg_active || live || seed_busy
                 || (gold_in.res_pending && gold_in.mbist_open);
    end
  end

  assign gold_dp_clk = clk && (gold.dp_en || test_en);

  lhs_mbist u_gold_mbist (
    .clk_i           (gold_dp_clk),
    .rst_ni          (rst_n),
    .cfg_i           (gold_in.mbist_cfg),
    .load_i          (gold_in.mbist_load),
    .entry_wr_valid_i(gold_in.entry_wr_valid),
    .entry_wr_data_i (gold_in.entry_wr_data),
    .run_i           (mem_run),
    .stop_i          (mem_stop),
    .done_o          (gold.done),
    .results_o       (gold.results),
    .rate_i          (rate_req),
    .rate_wait_i     (rate_wait),
    .rate_o          (gold.rate),
    .apply_o         (gold.apply),
    .ram_req_o       (gold.ram_req),
    .ram_we_o        (gold.ram_we),
    .ram_addr_o      (gold.ram_addr),
    .ram_wdata_o     (gold.ram_wdata),
    .ram_rdata_i     (ram_rdata),
    .mem_en_o        (gold.mem_en),
    .mem_id_o        (gold.mem_id),
    .mem_addr_o      (gold.mem_addr),
    .mem_we_o        (gold.mem_we),
    .mem_re_o        (gold.mem_re),
    .mem_wdata_o     (gold.mem_wdata),
    .mem_rdata_i     (mem_rdata),
    .rep_we_o        (gold.rep_we),
    .rep_id_o        (gold.rep_id),
    .rep_data_o      (gold.rep_data),
    .rep_new_o       (gold.rep_new),
    .rep_verified_o  (gold.rep_verified),
    .rep_msg_valid_o (gold_in.rep_msg_valid),
    .rep_msg_o       (gold_in.rep_msg),
    .rep_msg_ready_i (gold_in.rep_msg_ready),
    .rep_msg_freed_i (gold_in.rep_msg_freed),
    .rep_busy_i      (rep_busy),
    .credit_i        (gold_in.mem_credit),
    .credit_count_i  (gold_in.mem_credit_count),
    .res_valid_o     (gold_in.res_valid),
    .res_data_o      (gold_in.res_data),
    .res_ready_i     (gold_in.res_ready),
    .res_pending_o   (gold_in.res_pending),
    .dbg_o           (gold.dbg)
  );

  // ===========================================================================
  // Mutant copy
  // ===========================================================================

  mutant_lhs_eng_link u_mutant_link (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .down_fwd_i         (down_fwd),
    .down_bwd_o         (mutant.down_bwd),
    .up_fwd_o           (mutant.up_fwd),
    .up_bwd_i           (up_bwd),
    .link_up_o          (mutant.link_up),
    .cfg_o              (mutant.cfg),
    .mbist_cfg_o        (mutant_in.mbist_cfg),
    .cfg_kind_o         (mutant.cfg_kind),
    .cfg_active_o       (mutant_in.cfg_active),
    .load_o             (mutant.load),
    .start_o            (mutant.start),
    .start_ok_o         (mutant.start_ok),
    .start_tag_o        (mutant.start_tag),
    .rate_set_o         (mutant.rate_set),
    .rate_msg_o         (mutant.rate_msg),
    .abort_o            (mutant.abort),
    .release_o          (mutant.release_msg),
    .live_i             (live),
    .abortable_i        (abortable),
    .live_tag_i         (live_tag),
    .epoch_i            (epoch),
    .session_end_i      (session_end),
    .apply_i            (apply),
    .apply_rate_i       (apply_rate),
    .rate_in_force_i    (rate_in_force),
    .rate_wait_o        (mutant.rate_wait),
    .seed_wr_valid_o    (mutant.seed_wr_valid),
    .seed_wr_data_o     (mutant.seed_wr_data),
    .seed_wr_ready_i    (seed_wr_ready),
    .mask_wr_valid_o    (mutant.mask_wr_valid),
    .mask_wr_data_o     (mutant.mask_wr_data),
    .exp_wr_valid_o     (mutant.exp_wr_valid),
    .exp_wr_data_o      (mutant.exp_wr_data),
    .seed_credit_i      (seed_credit),
    .exp_credit_i       (exp_credit),
    .mbist_load_o       (mutant_in.mbist_load),
    .entry_wr_valid_o   (mutant_in.entry_wr_valid),
    .entry_wr_data_o    (mutant_in.entry_wr_data),
    .mbist_open_o       (mutant_in.mbist_open),
    .mem_credit_o       (mutant_in.mem_credit),
    .mem_credit_count_o (mutant_in.mem_credit_count),
    .rep_msg_valid_i    (mutant_in.rep_msg_valid),
    .rep_msg_i          (mutant_in.rep_msg),
    .rep_msg_ready_o    (mutant_in.rep_msg_ready),
    .rep_msg_freed_o    (mutant_in.rep_msg_freed),
    .res_valid_i        (mutant_in.res_valid),
    .res_data_i         (mutant_in.res_data),
    .res_ready_o        (mutant_in.res_ready),
    .iso_status_i       (iso_status),
    .loaded_i           (loaded),
    .stall_i            (stall),
    .aborted_req_i      (aborted_req),
    .aborted_status_i   (aborted_status),
    .aborted_no_effect_i(aborted_no_effect),
    .report_req_i       (report_req),
    .report_kind_i      (report_kind),
    .record_i           (record),
    .mem_beat_i         (mem_beat),
    .results_i          (results),
    .report_done_o      (mutant.report_done)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mutant.dp_en <= 1'b1;
    end else begin
      mutant.dp_en <= mutant_in.cfg_active || live || seed_busy
                   || (mutant_in.res_pending && mutant_in.mbist_open);
    end
  end

  assign mutant_dp_clk = clk && (mutant.dp_en || test_en);

  lhs_mbist u_mutant_mbist (
    .clk_i           (mutant_dp_clk),
    .rst_ni          (rst_n),
    .cfg_i           (mutant_in.mbist_cfg),
    .load_i          (mutant_in.mbist_load),
    .entry_wr_valid_i(mutant_in.entry_wr_valid),
    .entry_wr_data_i (mutant_in.entry_wr_data),
    .run_i           (mem_run),
    .stop_i          (mem_stop),
    .done_o          (mutant.done),
    .results_o       (mutant.results),
    .rate_i          (rate_req),
    .rate_wait_i     (rate_wait),
    .rate_o          (mutant.rate),
    .apply_o         (mutant.apply),
    .ram_req_o       (mutant.ram_req),
    .ram_we_o        (mutant.ram_we),
    .ram_addr_o      (mutant.ram_addr),
    .ram_wdata_o     (mutant.ram_wdata),
    .ram_rdata_i     (ram_rdata),
    .mem_en_o        (mutant.mem_en),
    .mem_id_o        (mutant.mem_id),
    .mem_addr_o      (mutant.mem_addr),
    .mem_we_o        (mutant.mem_we),
    .mem_re_o        (mutant.mem_re),
    .mem_wdata_o     (mutant.mem_wdata),
    .mem_rdata_i     (mem_rdata),
    .rep_we_o        (mutant.rep_we),
    .rep_id_o        (mutant.rep_id),
    .rep_data_o      (mutant.rep_data),
    .rep_new_o       (mutant.rep_new),
    .rep_verified_o  (mutant.rep_verified),
    .rep_msg_valid_o (mutant_in.rep_msg_valid),
    .rep_msg_o       (mutant_in.rep_msg),
    .rep_msg_ready_i (mutant_in.rep_msg_ready),
    .rep_msg_freed_i (mutant_in.rep_msg_freed),
    .rep_busy_i      (rep_busy),
    .credit_i        (mutant_in.mem_credit),
    .credit_count_i  (mutant_in.mem_credit_count),
    .res_valid_o     (mutant_in.res_valid),
    .res_data_o      (mutant_in.res_data),
    .res_ready_i     (mutant_in.res_ready),
    .res_pending_o   (mutant_in.res_pending),
    .dbg_o           (mutant.dbg)
  );

  // ===========================================================================
  // Power-up
  // ===========================================================================

  // Every step is an engine clock edge, and the first is in reset
  logic clocked_q = 1'b0;

  always_ff @(posedge clk) begin
    clocked_q <= 1'b1;
  end

  always_comb begin
    assume (clk);
    if (!clocked_q) assume (!rst_n);
  end

  // ===========================================================================
  // Windows of the proof
  // ===========================================================================

  // Fresh from reset until the first configuration word or link fall
  logic fresh_q;
  // No load taken by the unit since reset
  logic unloaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q    <= 1'b1;
      unloaded_q <= 1'b1;
    end else begin
      if (u_gold_link.u_conf.link_fall_i || (u_gold_link.u_conf.write && u_gold_link.u_conf.renew)) begin
        fresh_q <= 1'b0;
      end
      if (gold_in.mbist_load && gold_dp_clk) begin
        unloaded_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Ports compared
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      assert (gold == mutant);
      assert (gold_in.mbist_cfg == mutant_in.mbist_cfg);
      assert (gold_in.cfg_active == mutant_in.cfg_active);
      assert (gold_in.mbist_load == mutant_in.mbist_load);
      assert (gold_in.entry_wr_valid == mutant_in.entry_wr_valid);
      assert (gold_in.entry_wr_data == mutant_in.entry_wr_data);
      assert (gold_in.rep_msg_valid == mutant_in.rep_msg_valid);
      assert (gold_in.rep_msg == mutant_in.rep_msg);
      assert (gold_in.rep_msg_ready == mutant_in.rep_msg_ready);
      assert (gold_in.rep_msg_freed == mutant_in.rep_msg_freed);
      assert (gold_in.res_valid == mutant_in.res_valid);
      assert (gold_in.res_data == mutant_in.res_data);
      assert (gold_in.res_ready == mutant_in.res_ready);
      assert (gold_in.res_pending == mutant_in.res_pending);
    end
  end

  // ===========================================================================
  // Registers compared
  // ===========================================================================

  // The result gate differs only while fresh, where the original holds it
  // shut and the mutant open. A credit taken in that time differs until the
  // unit's first load sets the credit to 1 in both, and until then the unit
  // has no result, so neither reads it.
  always_comb begin
    assert ((u_gold_link.u_conf.mbist_open_q == u_mutant_link.u_conf.mbist_open_q)
            || (fresh_q && !u_gold_link.u_conf.mbist_open_q));
    assert ((u_gold_mbist.u_res.credit_q == u_mutant_mbist.u_res.credit_q) || unloaded_q);
  end

  // Before its first load the unit waits in S_IDLE, S_DONE or S_STOPPED with
  // no result, and a memory count comes only with the load that follows it.
  always_comb begin
    if (fresh_q) begin
      assert (unloaded_q);
      assert (!u_gold_link.u_conf.mbist_load_q);
    end
    if (unloaded_q) begin
      assert (u_gold_mbist.state_q inside {4'd0, 4'd10, 4'd11});
      assert (u_gold_mbist.results_q == '0);
      assert (u_gold_mbist.u_res.index_q == '0);
      assert (u_gold_mbist.u_res.word_q == '0);
      assert (!u_gold_mbist.u_res.valid_q && !u_gold_mbist.u_res.pending_q);
      assert ((gold_in.mbist_cfg.count == '0) || u_gold_link.u_conf.mbist_load_q);
    end
    assert (!u_gold_link.u_conf.mbist_load_q || gold.dp_en);
  end

`include "fv_eng_m108_link_regs.svh"
`include "fv_eng_m108_mbist_regs.svh"

  // ===========================================================================
  // Cover
  // ===========================================================================

  // The mutant takes a credit that the original does not, and a later load
  // brings both copies together again
  logic differed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      differed_q <= 1'b0;
    end else if (u_gold_mbist.u_res.credit_q != u_mutant_mbist.u_res.credit_q) begin
      differed_q <= 1'b1;
    end
  end

  always_comb begin
    cover (u_gold_mbist.u_res.credit_q != u_mutant_mbist.u_res.credit_q);
    cover (differed_q && !unloaded_q);
  end

endmodule
