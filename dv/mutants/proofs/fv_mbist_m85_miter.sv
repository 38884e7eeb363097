// =============================================================================
// fv_mbist_m85_miter.sv
// Original and mutant memory BIST unit compared at their ports
// =============================================================================

module fv_mbist_m85_miter
  import lhs_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input lhs_mbist_cfg_t         cfg,
  input logic                   load,
  input logic                   entry_wr_valid,
  input logic [           63:0] entry_wr_data,
  input logic                   run,
  input logic                   stop,
  input rate_t                  rate,
  input logic                   rate_wait,
  input logic [           63:0] ram_rdata,
  input logic [MEM_DATA_W-1:0]  mem_rdata,
  input logic                   rep_msg_ready,
  input logic                   rep_msg_freed,
  input logic                   rep_busy,
  input logic                   credit,
  input logic [            7:0] credit_count,
  input logic                   res_ready
);

  // ===========================================================================
  // Outputs of both units
  // ===========================================================================

  typedef struct packed {
    logic                   done;
    logic [MEM_COUNT_W-1:0] results;
    rate_t                  rate;
    logic                   apply;
    logic                   ram_req;
    logic                   ram_we;
    logic [SEED_ADDR_W-1:0] ram_addr;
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
    logic                   rep_msg_valid;
    repair_msg_t            rep_msg;
    logic                   res_valid;
    logic [63:0]            res_data;
    logic                   res_pending;
    logic [47:0]            dbg;
  } ports_t;

  ports_t      gold;
  ports_t      mutant;
  logic [63:0] gold_ram_wdata;
  logic [63:0] mutant_ram_wdata;

  // ===========================================================================
  // Original unit
  // ===========================================================================

  lhs_mbist u_gold (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .load_i          (load),
    .entry_wr_valid_i(entry_wr_valid),
    .entry_wr_data_i (entry_wr_data),
    .run_i           (run),
    .stop_i          (stop),
    .done_o          (gold.done),
    .results_o       (gold.results),
    .rate_i          (rate),
    .rate_wait_i     (rate_wait),
    .rate_o          (gold.rate),
    .apply_o         (gold.apply),
    .ram_req_o       (gold.ram_req),
    .ram_we_o        (gold.ram_we),
    .ram_addr_o      (gold.ram_addr),
    .ram_wdata_o     (gold_ram_wdata),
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
    .rep_msg_valid_o (gold.rep_msg_valid),
    .rep_msg_o       (gold.rep_msg),
    .rep_msg_ready_i (rep_msg_ready),
    .rep_msg_freed_i (rep_msg_freed),
    .rep_busy_i      (rep_busy),
    .credit_i        (credit),
    .credit_count_i  (credit_count),
    .res_valid_o     (gold.res_valid),
    .res_data_o      (gold.res_data),
    .res_ready_i     (res_ready),
    .res_pending_o   (gold.res_pending),
    .dbg_o           (gold.dbg)
  );

  // ===========================================================================
  // Mutant unit
  // ===========================================================================

  mutant_lhs_mbist u_mutant (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .load_i          (load),
    .entry_wr_valid_i(entry_wr_valid),
    .entry_wr_data_i (entry_wr_data),
    .run_i           (run),
    .stop_i          (stop),
    .done_o          (mutant.done),
    .results_o       (mutant.results),
    .rate_i          (rate),
    .rate_wait_i     (rate_wait),
    .rate_o          (mutant.rate),
    .apply_o         (mutant.apply),
    .ram_req_o       (mutant.ram_req),
    .ram_we_o        (mutant.ram_we),
    .ram_addr_o      (mutant.ram_addr),
    .ram_wdata_o     (mutant_ram_wdata),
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
    .rep_msg_valid_o (mutant.rep_msg_valid),
    .rep_msg_o       (mutant.rep_msg),
    .rep_msg_ready_i (rep_msg_ready),
    .rep_msg_freed_i (rep_msg_freed),
    .rep_busy_i      (rep_busy),
    .credit_i        (credit),
    .credit_count_i  (credit_count),
    .res_valid_o     (mutant.res_valid),
    .res_data_o      (mutant.res_data),
    .res_ready_i     (res_ready),
    .res_pending_o   (mutant.res_pending),
    .dbg_o           (mutant.dbg)
  );

  // ===========================================================================
  // Power-up
  // ===========================================================================

  // Every register of the unit has a reset, so both copies start equal
  logic clocked_q = 1'b0;

  always_ff @(posedge clk) begin
    clocked_q <= 1'b1;
  end

  always_comb begin
    if (!clocked_q) assume (!rst_n);
  end

  // ===========================================================================
  // Ports compared
  // ===========================================================================

  // The seed memory write data counts only with a write
  always_comb begin
    assert (gold == mutant);
    assert (!gold.ram_we || (gold_ram_wdata == mutant_ram_wdata));
  end

  // ===========================================================================
  // Registers compared
  // ===========================================================================

  // The mutant may take the repair word early only while the unit waits in
  // MBIST_LOAD, and the word is read only from MBIST_START to MBIST_RESULT.
  // These are entered through MBIST_WRITE, which the load that writes the
  // word in both copies enters from MBIST_LOAD.
  always_comb begin
    assert ((u_gold.u_rep.loaded_word_q == u_mutant.u_rep.loaded_word_q)
            || (((u_gold.state_q < MBIST_START) || (u_gold.state_q > MBIST_RESULT))
                && (u_gold.state_q != MBIST_WRITE)));
  end

`include "fv_mbist_m85_regs.svh"

endmodule
