// =============================================================================
// lhs_regs_tables.sv
// Shadow and in-force cost and budget tables
// =============================================================================

`include "lhs_assert.svh"

module lhs_regs_tables
  import lhs_pkg::*;
  import lhs_regs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Shadow write at the staged word address
  input logic        wr_i,
  input logic [ 9:0] wr_word_i,
  input logic [31:0] wr_data_i,
  input logic [31:0] wr_mask_i,

  // Commit
  input  logic commit_write_i,
  input  logic commit_apply_i,
  output logic commit_pending_o,

  // Reads at the live word address
  input  logic [ 9:0] rd_word_i,
  output logic [32:0] shadow_read_o,
  output logic [32:0] force_read_o,

  output lhs_tables_t shadow_o,
  output lhs_tables_t tables_o
);

  // ===========================================================================
  // Shadow writes
  // ===========================================================================

  lhs_tables_t shadow_q;
  lhs_tables_t shadow_d;
  lhs_tables_t force_q;
  logic        commit_pending_q;

  always_comb begin
    shadow_d = shadow_q;
    if (wr_i) begin
      if (wr_word_i == WORD_RAMP_STEP) begin
        shadow_d.ramp_step = BUDGET_W'(lane_merge(32'(shadow_q.ramp_step), wr_data_i, wr_mask_i));
      end
      if (wr_word_i == WORD_BUDGET_CAP) begin
        shadow_d.cap = BUDGET_W'(lane_merge(32'(shadow_q.cap), wr_data_i, wr_mask_i));
      end
      for (int l = 0; l < NUM_LEVELS; l++) begin
        if (wr_word_i == WORD_LEVEL_BUDGET + 10'(l)) begin
          shadow_d.level_budget[l] =
              BUDGET_W'(lane_merge(32'(shadow_q.level_budget[l]), wr_data_i, wr_mask_i));
        end
      end
      for (int p = 0; p < NUM_PART; p++) begin
        if (wr_word_i == WORD_BASE_COST + 10'(p)) begin
          shadow_d.base[p] = BASE_W'(lane_merge(32'(shadow_q.base[p]), wr_data_i, wr_mask_i));
        end
      end
      for (int k = 0; k < NUM_LAUNCH; k++) begin
        for (int m = 0; m < NUM_MODES; m++) begin
          if (wr_word_i == WORD_MODE_FACTOR + 10'(k * NUM_MODES + m)) begin
            shadow_d.factor[k][m] =
                FACTOR_W'(lane_merge(32'(shadow_q.factor[k][m]), wr_data_i, wr_mask_i));
          end
        end
      end
      for (int p = 0; p < NUM_PART; p++) begin
        if (wr_word_i == WORD_MEM_BASE_COST + 10'(p)) begin
          shadow_d.mbase[p] = BASE_W'(lane_merge(32'(shadow_q.mbase[p]), wr_data_i, wr_mask_i));
        end
      end
    end
  end

  // ===========================================================================
  // Shadow, tables in force and commit
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q         <= tables_reset();
      force_q          <= tables_reset();
      commit_pending_q <= 1'b0;
    end else begin
      shadow_q <= shadow_d;

      // The applying edge copies the shadow as it stood before that edge
      if (commit_apply_i) begin
        force_q <= shadow_q;
      end
      commit_pending_q <= (commit_pending_q && !commit_apply_i) || commit_write_i;
    end
  end

  // ===========================================================================
  // Reads and outputs
  // ===========================================================================

  assign shadow_read_o    = table_read(shadow_q, rd_word_i);
  assign force_read_o     = table_read(force_q, 10'(rd_word_i - 10'(ADDR_FORCE_OFFSET >> 2)));
  assign shadow_o         = shadow_q;
  assign tables_o         = force_q;
  assign commit_pending_o = commit_pending_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_commit_when_pending, !commit_apply_i || commit_pending_q, clk_i, rst_ni)
  `LHS_COVER(c_commit_and_write, commit_apply_i && wr_i, clk_i, rst_ni)

endmodule
