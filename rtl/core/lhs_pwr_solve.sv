// =============================================================================
// lhs_pwr_solve.sv
// Parallel throttle and pause solver for budget cuts
// =============================================================================

`include "lhs_assert.svh"

module lhs_pwr_solve
  import lhs_pkg::*;
#(
  parameter int unsigned NUM_SESS = NUM_PART,
  parameter int unsigned MODE_W   = 2
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                              valid_i,
  input logic [  MODE_W-1:0]               mode_i,
  input logic                              allow_pause_i,
  input logic [ TOTAL_W-1:0]               target_i,
  input logic [NUM_SESS-1:0][  COST_W-1:0] now_i,
  input logic [NUM_SESS-1:0][  COST_W-1:0] low_i,
  input logic [NUM_SESS-1:0][NUM_SESS-1:0] older_i,

  output logic                valid_o,
  output logic [  MODE_W-1:0] mode_o,
  output logic [ TOTAL_W-1:0] total_now_o,
  output logic [NUM_SESS-1:0] throttle_o,
  output logic [NUM_SESS-1:0] pause_o
);


  // ===========================================================================
  // Stage 1: capture holdings, savings and admission order
  // ===========================================================================

  logic                              valid1_q;
  logic [  MODE_W-1:0]               mode1_q;
  logic                              pause1_q;
  logic [ TOTAL_W-1:0]               target1_q;
  logic [NUM_SESS-1:0][  COST_W-1:0] now1_q;
  logic [NUM_SESS-1:0][  COST_W-1:0] low1_q;
  logic [NUM_SESS-1:0][  COST_W-1:0] save1_q;
  logic [NUM_SESS-1:0][NUM_SESS-1:0] upto1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q  <= 1'b0;
      mode1_q   <= '0;
      pause1_q  <= 1'b0;
      target1_q <= '0;
      now1_q    <= '0;
      low1_q    <= '0;
      save1_q   <= '0;
      upto1_q   <= '0;
    end else begin
      valid1_q  <= valid_i;
      mode1_q   <= mode_i;
      pause1_q  <= allow_pause_i;
      target1_q <= target_i;
      now1_q    <= now_i;
      for (int s = 0; s < NUM_SESS; s++) begin
        low1_q[s]  <= (low_i[s] < now_i[s]) ? low_i[s] : now_i[s];
        save1_q[s] <= (low_i[s] < now_i[s]) ? now_i[s] - low_i[s] : '0;
        // Column s: sessions admitted no later than s
        for (int j = 0; j < NUM_SESS; j++) begin
          upto1_q[s][j] <= older_i[j][s] || (j == s);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: masked sums of four groups of sessions
  // ===========================================================================

  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_SIZE = (NUM_SESS + GROUPS - 1) / GROUPS;
  localparam int unsigned PADDED = GROUPS * GROUP_SIZE;

  typedef logic [GROUPS-1:0][TOTAL_W-1:0] partial_t;

  partial_t                            now_part;
  partial_t                            low_part;
  partial_t [NUM_SESS-1:0]             save_part;
  partial_t [NUM_SESS-1:0]             lowup_part;

  // Zero sessions fill the last group when NUM_SESS is not a multiple of four
  logic     [  PADDED-1:0][COST_W-1:0] now_padded;
  logic     [  PADDED-1:0][COST_W-1:0] low_padded;
  logic     [  PADDED-1:0][COST_W-1:0] save_padded;
  logic     [NUM_SESS-1:0][PADDED-1:0] upto_padded;

  assign now_padded  = (PADDED * COST_W)'(now1_q);
  assign low_padded  = (PADDED * COST_W)'(low1_q);
  assign save_padded = (PADDED * COST_W)'(save1_q);

  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      upto_padded[s] = PADDED'(upto1_q[s]);
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      now_part[g] = '0;
      low_part[g] = '0;
      for (int k = 0; k < GROUP_SIZE; k++) begin
        now_part[g] = now_part[g] + TOTAL_W'(now_padded[g*GROUP_SIZE+k]);
        low_part[g] = low_part[g] + TOTAL_W'(low_padded[g*GROUP_SIZE+k]);
      end
    end
    for (int s = 0; s < NUM_SESS; s++) begin
      for (int g = 0; g < GROUPS; g++) begin
        save_part[s][g]  = '0;
        lowup_part[s][g] = '0;
        for (int k = 0; k < GROUP_SIZE; k++) begin
          save_part[s][g]  = save_part[s][g] +
                             (upto_padded[s][g*GROUP_SIZE+k] ? TOTAL_W'(save_padded[g*GROUP_SIZE+k]) : '0);
          lowup_part[s][g] = lowup_part[s][g] +
                             (upto_padded[s][g*GROUP_SIZE+k] ? TOTAL_W'(low_padded[g*GROUP_SIZE+k]) : '0);
        end
      end
    end
  end

  logic                    valid2_q;
  logic     [  MODE_W-1:0] mode2_q;
  logic                    pause2_q;
  logic     [ TOTAL_W-1:0] target2_q;
  partial_t                now_part2_q;
  partial_t                low_part2_q;
  partial_t [NUM_SESS-1:0] save_part2_q;
  partial_t [NUM_SESS-1:0] lowup_part2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q      <= 1'b0;
      mode2_q       <= '0;
      pause2_q      <= 1'b0;
      target2_q     <= '0;
      now_part2_q   <= '0;
      low_part2_q   <= '0;
      save_part2_q  <= '0;
      lowup_part2_q <= '0;
    end else begin
      valid2_q      <= valid1_q;
      mode2_q       <= mode1_q;
      pause2_q      <= pause1_q;
      target2_q     <= target1_q;
      now_part2_q   <= now_part;
      low_part2_q   <= low_part;
      save_part2_q  <= save_part;
      lowup_part2_q <= lowup_part;
    end
  end

  // ===========================================================================
  // Stage 3: sums in admission order
  // ===========================================================================

  logic [NUM_SESS-1:0][TOTAL_W-1:0] save_upto;
  logic [NUM_SESS-1:0][TOTAL_W-1:0] low_upto;
  logic [ TOTAL_W-1:0]              total_now;
  logic [ TOTAL_W-1:0]              total_low;

  always_comb begin
    total_now = '0;
    total_low = '0;
    for (int g = 0; g < GROUPS; g++) begin
      total_now = total_now + now_part2_q[g];
      total_low = total_low + low_part2_q[g];
    end
    for (int s = 0; s < NUM_SESS; s++) begin
      save_upto[s] = '0;
      low_upto[s]  = '0;
      for (int g = 0; g < GROUPS; g++) begin
        save_upto[s] = save_upto[s] + save_part2_q[s][g];
        low_upto[s]  = low_upto[s] + lowup_part2_q[s][g];
      end
    end
  end

  logic                             valid3_q;
  logic [  MODE_W-1:0]              mode3_q;
  logic                             pause3_q;
  logic [ TOTAL_W-1:0]              target3_q;
  logic [ TOTAL_W-1:0]              total_now3_q;
  logic [ TOTAL_W-1:0]              total_low3_q;
  logic [NUM_SESS-1:0][TOTAL_W-1:0] save_upto3_q;
  logic [NUM_SESS-1:0][TOTAL_W-1:0] low_upto3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q     <= 1'b0;
      mode3_q      <= '0;
      pause3_q     <= 1'b0;
      target3_q    <= '0;
      total_now3_q <= '0;
      total_low3_q <= '0;
      save_upto3_q <= '0;
      low_upto3_q  <= '0;
    end else begin
      valid3_q     <= valid2_q;
      mode3_q      <= mode2_q;
      pause3_q     <= pause2_q;
      target3_q    <= target2_q;
      total_now3_q <= total_now;
      total_low3_q <= total_low;
      save_upto3_q <= save_upto;
      low_upto3_q  <= low_upto;
    end
  end

  // ===========================================================================
  // Stage 4: decisions
  // ===========================================================================

  // Session s keeps its rate only if it and every older session at their
  // present holdings, with every newer session at divider 16, would fit. It is
  // paused if it and every older session at divider 16 would not fit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o     <= 1'b0;
      mode_o      <= '0;
      total_now_o <= '0;
      throttle_o  <= '0;
      pause_o     <= '0;
    end else begin
      valid_o     <= valid3_q;
      mode_o      <= mode3_q;
      total_now_o <= total_now3_q;
      for (int s = 0; s < NUM_SESS; s++) begin
        throttle_o[s] <= valid3_q && ((total_low3_q + save_upto3_q[s]) > target3_q);
        pause_o[s]    <= valid3_q && pause3_q && (low_upto3_q[s] > target3_q);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT_I(a_pause_implies_throttle, (pause_o & ~throttle_o) == '0, clk_i, rst_ni)

endmodule
