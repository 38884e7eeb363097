// =============================================================================
// lhs_resp.sv
// X-masking, XOR compactor, MISR and signature windows
// =============================================================================

`include "lhs_assert.svh"

module lhs_resp
  import lhs_pkg::*;
  import lhs_tables_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input lhs_eng_cfg_t cfg_i,
  input logic         load_i,

  // Scan outputs and shift timing
  input logic [NUM_CHAINS-1:0] chain_out_i,
  input logic [NUM_GROUPS-1:0] shift_en_i,
  input logic                  unload_i,
  input logic                  step_i,
  input logic                  pattern_done_i,
  input logic                  last_i,

  // Mask sources
  input logic [PRPG_W-1:0] mask_seed_i,
  input logic              mask_seed_load_i,
  input logic              mask_wr_valid_i,
  input logic [      63:0] mask_wr_data_i,

  // Expected signatures
  input  logic        exp_wr_valid_i,
  input  logic [63:0] exp_wr_data_i,
  output logic        exp_credit_o,

  output logic                 window_full_o,
  output logic [   MISR_W-1:0] misr_o,
  output logic                 fail_o,
  output logic [PATTERN_W-1:0] fail_window_o,
  output logic [PATTERN_W-1:0] windows_o,
  output logic                 compared_all_o
);

  localparam int unsigned SLICES = NUM_CHAINS / MISR_W;

  // ===========================================================================
  // Capture registers
  // ===========================================================================

  logic [NUM_CHAINS-1:0] capture_q;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_capture
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        capture_q[g*CHAINS_PER_GRP+:CHAINS_PER_GRP] <= '0;
      end else if (shift_en_i[g]) begin
        capture_q[g*CHAINS_PER_GRP +: CHAINS_PER_GRP] <= chain_out_i[g*CHAINS_PER_GRP +: CHAINS_PER_GRP];
      end
    end
  end

  // ===========================================================================
  // Pattern bookkeeping
  // ===========================================================================

  // first_q requests the mask of the first unload at the first step of the
  // session, which comes after every MASK beat has been written.
  logic                      first_q;
  logic                      prepare;
  logic [     PATTERN_W-1:0] unload_count_q;
  logic [WINDOW_EXP_MAX-1:0] window_mask_q;
  logic                      window_end;
  logic                      done_q;
  logic                      done_last_q;
  logic                      done_snap_q;
  logic                      stage_q;
  logic                      misr_busy_q;
  logic                      settle;

  assign window_end = ((unload_count_q[WINDOW_EXP_MAX-1:0] & window_mask_q) == window_mask_q);
  assign prepare    = (first_q && step_i) || (pattern_done_i && !last_i);

  // The last unload period is still in the pipeline when pattern_done_i
  // arrives, so the snapshot waits until the MISR has taken it.
  assign settle     = done_q && !stage_q && !misr_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q        <= 1'b0;
      unload_count_q <= '0;
      window_mask_q  <= '0;
      done_q         <= 1'b0;
      done_last_q    <= 1'b0;
      done_snap_q    <= 1'b0;
    end else if (load_i) begin
      first_q        <= 1'b1;
      unload_count_q <= '0;
      window_mask_q  <= ~({WINDOW_EXP_MAX{1'b1}} << cfg_i.window_exp);
      done_q         <= 1'b0;
      done_last_q    <= 1'b0;
      done_snap_q    <= 1'b0;
    end else begin
      if (step_i) begin
        first_q <= 1'b0;
      end
      if (pattern_done_i) begin
        unload_count_q <= unload_count_q + 1'b1;
        done_q         <= 1'b1;
        done_last_q    <= last_i;
        done_snap_q    <= last_i || window_end;
      end else if (settle) begin
        done_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Mask
  // ===========================================================================

  logic [NUM_CHAINS-1:0] mask;

  lhs_resp_mask u_mask (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg_i),
    .load_i          (load_i),
    .prepare_i       (prepare),
    .mask_seed_i     (mask_seed_i),
    .mask_seed_load_i(mask_seed_load_i),
    .wr_valid_i      (mask_wr_valid_i),
    .wr_data_i       (mask_wr_data_i),
    .mask_o          (mask)
  );

  // ===========================================================================
  // Compactor
  // ===========================================================================

  // Stage one cycle after the step: the next period's first group captures
  // at the same edge, so capture_q still holds the period just shifted.
  logic [NUM_CHAINS-1:0] observed;
  logic [    MISR_W-1:0] compacted;
  logic [    MISR_W-1:0] compacted_q;

  assign observed = capture_q & ~mask;

  always_comb begin
    compacted = '0;
    for (int unsigned s = 0; s < SLICES; s++) begin
      compacted ^= observed[s*MISR_W+:MISR_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q     <= 1'b0;
      misr_busy_q <= 1'b0;
      compacted_q <= '0;
    end else begin
      stage_q     <= step_i && unload_i && !load_i;
      misr_busy_q <= stage_q;
      if (stage_q) begin
        compacted_q <= compacted;
      end
    end
  end

  // ===========================================================================
  // MISR
  // ===========================================================================

  logic [MISR_W-1:0] misr_q;
  logic [MISR_W-1:0] misr_next;

  for (genvar i = 0; i < MISR_W; i++) begin : g_misr
    if (MISR_INJ_MASK[i]) begin : g_inject
      assign misr_next[i] = misr_q[(i+1)%MISR_W] ^ misr_q[MISR_INJ_SRC[i]] ^ compacted_q[i];
    end else begin : g_shift
      assign misr_next[i] = misr_q[(i+1)%MISR_W] ^ compacted_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misr_q <= '0;
    end else if (load_i) begin
      misr_q <= '0;
    end else if (misr_busy_q) begin
      misr_q <= misr_next;
    end
  end

  assign misr_o = misr_q;

  // ===========================================================================
  // Signature buffer
  // ===========================================================================

  logic reserve;

  assign reserve = pattern_done_i && (last_i || window_end) && !load_i;

  lhs_sig_buf u_sig_buf (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (load_i),
    .reserve_i     (reserve),
    .push_i        (settle && done_snap_q),
    .push_last_i   (done_last_q),
    .push_data_i   (misr_q),
    .exp_valid_i   (exp_wr_valid_i),
    .exp_data_i    (exp_wr_data_i),
    .exp_credit_o  (exp_credit_o),
    .full_o        (window_full_o),
    .fail_o        (fail_o),
    .fail_window_o (fail_window_o),
    .windows_o     (windows_o),
    .compared_all_o(compared_all_o)
  );

  // ===========================================================================
  // Configuration fields used elsewhere
  // ===========================================================================

  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.weight_seed, cfg_i.prpg_seed, cfg_i.dead_after, cfg_i.dead_before,
                        cfg_i.order, cfg_i.flush, cfg_i.pattern_count, cfg_i.chain_len,
                        cfg_i.mode, unload_count_q[PATTERN_W-1:WINDOW_EXP_MAX]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_done_after_unload, pattern_done_i |-> !done_q || settle, clk_i, rst_ni)
  `LHS_ASSERT(a_last_with_done, last_i |-> pattern_done_i, clk_i, rst_ni)
  `LHS_ASSERT(a_no_step_while_settling, step_i && unload_i |-> !done_q, clk_i, rst_ni)
  `LHS_ASSERT(a_load_alone, load_i |-> !step_i && !pattern_done_i, clk_i, rst_ni)
  `LHS_ASSERT_KNOWN(a_misr_known, misr_q, clk_i, rst_ni)

endmodule
