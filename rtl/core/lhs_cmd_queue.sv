// =============================================================================
// lhs_cmd_queue.sv
// Session command queue with age matrix and periodic triggers
// =============================================================================

`include "lhs_assert.svh"

module lhs_cmd_queue
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Software push and cancel
  input  logic                     push_i,
  input  lhs_cmd_t                 push_cmd_i,
  input  logic                     cancel_i,
  input  logic     [   PART_W-1:0] cancel_part_i,
  output logic                     cancel_conflict_o,
  output logic                     full_o,
  output logic     [QUEUE_IDX_W:0] count_o,

  // Periodic timers
  input  logic     [NUM_PART-1:0][31:0] period_i,
  input  logic     [NUM_PART-1:0]       period_wr_i,
  input  lhs_cmd_t [NUM_PART-1:0]       template_i,
  output logic     [        15:0]       merged_o,
  output logic     [        15:0]       dropped_o,
  output logic                          drop_o,

  // Scheduler
  output logic     [QUEUE_DEPTH-1:0]                  q_valid_o,
  output lhs_cmd_t [QUEUE_DEPTH-1:0]                  q_cmd_o,
  output logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_older_o,
  output logic     [QUEUE_DEPTH-1:0]                  q_alloc_o,
  input  logic                                        q_remove_i,
  input  logic     [QUEUE_IDX_W-1:0]                  q_remove_idx_i,
  input  logic     [QUEUE_DEPTH-1:0]                  q_inflight_i
);

  // ===========================================================================
  // Entry state
  // ===========================================================================

  logic     [QUEUE_DEPTH-1:0]                  valid_q;
  logic     [QUEUE_DEPTH-1:0]                  valid_d;
  lhs_cmd_t [QUEUE_DEPTH-1:0]                  cmd_q;
  logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older_q;
  logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older_d;
  logic     [QUEUE_DEPTH-1:0]                  alloc_q;
  logic     [QUEUE_DEPTH-1:0]                  alloc_d;

  logic     [QUEUE_DEPTH-1:0]                  remove_mask;
  logic     [QUEUE_DEPTH-1:0]                  cancel_match;
  logic     [QUEUE_DEPTH-1:0]                  cancel_mask;
  logic     [QUEUE_DEPTH-1:0]                  leaving;

  always_comb begin
    remove_mask = '0;
    if (q_remove_i) begin
      remove_mask[q_remove_idx_i] = 1'b1;
    end
  end

  // Cancel by partition
  // An entry that the scheduler has offered, or removes this cycle, blocks the
  // whole cancel because the admission may already be under way. The register
  // file refuses such a cancel and never raises cancel_i for it.
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      cancel_match[i] = valid_q[i] && (cmd_q[i].part == cancel_part_i);
    end
  end

  assign cancel_conflict_o = |(cancel_match & (q_inflight_i | remove_mask));
  assign cancel_mask       = cancel_i ? cancel_match : '0;
  assign leaving           = remove_mask | cancel_mask;

  // ===========================================================================
  // Free slots
  // ===========================================================================

  // The push takes the lowest free slot and a trigger the highest, so the two
  // differ exactly when at least two slots are free.
  logic [QUEUE_IDX_W-1:0] low_free;
  logic [QUEUE_IDX_W-1:0] high_free;
  logic                   any_free;

  always_comb begin
    low_free  = '0;
    high_free = '0;
    any_free  = 1'b0;
    for (int i = QUEUE_DEPTH - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        low_free = QUEUE_IDX_W'(i);
        any_free = 1'b1;
      end
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (!valid_q[i]) begin
        high_free = QUEUE_IDX_W'(i);
      end
    end
  end

  assign full_o = !any_free;

  always_comb begin
    count_o = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      count_o = count_o + (QUEUE_IDX_W + 1)'(valid_q[i]);
    end
  end

  // ===========================================================================
  // Periodic timers
  // ===========================================================================

  logic [NUM_PART-1:0][31:0] timer_q;
  logic [NUM_PART-1:0]       expire;

  for (genvar p = 0; p < NUM_PART; p++) begin : g_timer
    assign expire[p] = (period_i[p] != '0) && (timer_q[p] == 32'd1) && !period_wr_i[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        timer_q[p] <= '0;
      end else if (period_wr_i[p] || (period_i[p] == '0)) begin
        timer_q[p] <= '0;
      end else if ((timer_q[p] == '0) || (timer_q[p] == 32'd1)) begin
        timer_q[p] <= period_i[p];
      end else begin
        timer_q[p] <= timer_q[p] - 32'd1;
      end
    end
  end

  // ===========================================================================
  // Trigger pick, round robin
  // ===========================================================================

  logic [NUM_PART-1:0] pending_q;
  logic [NUM_PART-1:0] pending_d;
  logic [  PART_W-1:0] last_q;
  logic                pick_valid;
  logic [  PART_W-1:0] pick_part;
  logic                trig_valid_q;
  logic [  PART_W-1:0] trig_part_q;
  logic [NUM_PART-1:0] pend_merge;
  logic [NUM_PART-1:0] pick_mask;

  always_comb begin
    pick_valid = 1'b0;
    pick_part  = '0;
    for (int p = NUM_PART - 1; p >= 0; p--) begin
      if (pending_q[p]) begin
        pick_valid = 1'b1;
        pick_part  = PART_W'(p);
      end
    end
    for (int p = NUM_PART - 1; p >= 0; p--) begin
      if (pending_q[p] && (PART_W'(p) > last_q)) begin
        pick_part = PART_W'(p);
      end
    end
  end

  always_comb begin
    pick_mask = '0;
    if (pick_valid) begin
      pick_mask[pick_part] = 1'b1;
    end
  end

  assign pending_d  = (pending_q & ~pick_mask) | expire;

  // An expiry that finds its partition still pending folds into that trigger
  assign pend_merge = expire & pending_q & ~pick_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= '0;
      last_q       <= PART_W'(NUM_PART - 1);
      trig_valid_q <= 1'b0;
      trig_part_q  <= '0;
    end else begin
      pending_q    <= pending_d;
      trig_valid_q <= pick_valid;
      if (pick_valid) begin
        last_q      <= pick_part;
        trig_part_q <= pick_part;
      end
    end
  end

  // ===========================================================================
  // Trigger merge or insert
  // ===========================================================================

  logic     [QUEUE_DEPTH-1:0] staying_match;
  logic                       push_match;
  logic                       trig_merge;
  logic                       trig_insert;
  logic                       trig_drop;
  lhs_cmd_t                   trig_cmd;

  always_comb begin
    trig_cmd = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      if (trig_part_q == PART_W'(p)) begin
        trig_cmd = template_i[p];
      end
    end
    trig_cmd.part = trig_part_q;
  end

  // A trigger merges only with a command of its own partition, kind and launch
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      staying_match[i] = valid_q[i] && !leaving[i] && (cmd_q[i].part == trig_part_q) &&
                         (cmd_q[i].kind == trig_cmd.kind) &&
                         (cmd_q[i].launch == trig_cmd.launch);
    end
  end

  assign push_match  = push_i && (push_cmd_i.part == trig_part_q) &&
                       (push_cmd_i.kind == trig_cmd.kind) &&
                       (push_cmd_i.launch == trig_cmd.launch);
  assign trig_merge = trig_valid_q && ((|staying_match) || push_match);
  assign trig_insert = trig_valid_q && !trig_merge && any_free && !(push_i && (low_free == high_free));
  assign trig_drop = trig_valid_q && !trig_merge && !trig_insert;

  // ===========================================================================
  // Entry update and age matrix
  // ===========================================================================

  always_comb begin
    alloc_d = '0;
    if (push_i) begin
      alloc_d[low_free] = 1'b1;
    end
    if (trig_insert) begin
      alloc_d[high_free] = 1'b1;
    end
  end

  assign valid_d = (valid_q & ~leaving) | alloc_d;

  // A new entry is younger than every entry already present, and a push is
  // older than a trigger inserted in the same cycle.
  always_comb begin
    older_d = older_q;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (alloc_d[k]) begin
        for (int j = 0; j < QUEUE_DEPTH; j++) begin
          older_d[k][j] = 1'b0;
          older_d[j][k] = valid_q[j];
        end
      end
    end
    if (push_i && trig_insert) begin
      older_d[low_free][high_free] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      older_q <= '0;
      alloc_q <= '0;
      cmd_q   <= '0;
    end else begin
      valid_q <= valid_d;
      older_q <= older_d;
      alloc_q <= alloc_d;
      if (push_i) begin
        cmd_q[low_free] <= push_cmd_i;
      end
      if (trig_insert) begin
        cmd_q[high_free] <= trig_cmd;
      end
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  localparam int unsigned MERGE_COUNT_W = $clog2(NUM_PART + 1);

  logic [     NUM_PART-1:0] pend_merge_q;
  logic [MERGE_COUNT_W-1:0] pend_count;
  logic [             15:0] merged_q;
  logic [             15:0] merged_d;
  logic [             16:0] merged_sum;
  logic [             16:0] merged_sum_more;
  logic [             15:0] merged_base;
  logic [             15:0] merged_more;
  logic [             15:0] dropped_q;

  // Any number of partitions can merge an expiry into a pending trigger at one
  // edge. Their flags are registered ahead of the population count to keep it
  // off the trigger pick, so these merges reach TRIG_MERGED a cycle later.
  always_comb begin
    pend_count = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      pend_count = pend_count + MERGE_COUNT_W'(pend_merge_q[p]);
    end
  end

  // Both saturating sums come from registers alone, and the queue merge,
  // which arrives late behind a push, only selects one
  assign merged_sum      = 17'(merged_q) + 17'(pend_count);
  assign merged_sum_more = 17'(merged_q) + 17'(pend_count) + 17'd1;
  assign merged_base     = merged_sum[16] ? 16'hFFFF : merged_sum[15:0];
  assign merged_more     = merged_sum_more[16] ? 16'hFFFF : merged_sum_more[15:0];
  assign merged_d        = trig_merge ? merged_more : merged_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_merge_q <= '0;
      merged_q     <= '0;
      dropped_q    <= '0;
    end else begin
      pend_merge_q <= pend_merge;
      merged_q     <= merged_d;
      if (trig_drop && (dropped_q != 16'hFFFF)) begin
        dropped_q <= dropped_q + 16'd1;
      end
    end
  end

  assign merged_o  = merged_q;
  assign dropped_o = dropped_q;
  assign drop_o    = trig_drop;

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign q_valid_o = valid_q;
  assign q_cmd_o   = cmd_q;
  assign q_alloc_o = alloc_q;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        q_older_o[i][j] = older_q[i][j] && valid_q[i] && valid_q[j];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_remove_valid, !q_remove_i || valid_q[q_remove_idx_i], clk_i, rst_ni)
  `LHS_ASSERT(a_push_room, !push_i || any_free, clk_i, rst_ni)
  `LHS_ASSERT(a_cancel_clear, !cancel_i || !cancel_conflict_o, clk_i, rst_ni)
  `LHS_ASSERT(a_alloc_free, (alloc_d & valid_q) == '0, clk_i, rst_ni)
  `LHS_ASSERT(a_inflight_valid, (q_inflight_i & ~valid_q) == '0, clk_i, rst_ni)
  `LHS_ASSERT(a_alloc_visible, (alloc_q & ~valid_q) == '0, clk_i, rst_ni)

`ifndef SYNTHESIS
  logic [2:0] trig_outcome;

  assign trig_outcome = {trig_merge, trig_insert, trig_drop};
`endif

  // Every served trigger has exactly one outcome, and TRIG_MERGED only climbs
  `LHS_ASSERT(a_trigger_outcome, trig_valid_q ? $onehot(trig_outcome) : (trig_outcome == '0),
              clk_i, rst_ni)
  `LHS_ASSERT(
      a_merged_step,
      (merged_d == 16'hFFFF) || (17'(merged_d) == 17'(merged_q) + 17'(pend_count) + 17'(trig_merge)),
      clk_i, rst_ni)
  `LHS_ASSERT(a_merged_no_wrap, merged_d >= merged_q, clk_i, rst_ni)

  `LHS_COVER(c_push_and_trigger, push_i && trig_insert, clk_i, rst_ni)
  `LHS_COVER(c_trigger_merge, trig_merge, clk_i, rst_ni)
  `LHS_COVER(c_pending_merge, pend_merge != '0, clk_i, rst_ni)
  `LHS_COVER(c_pending_merge_many, !$onehot0(pend_merge), clk_i, rst_ni)
  `LHS_COVER(c_merge_both, (pend_count > MERGE_COUNT_W'(1)) && trig_merge, clk_i, rst_ni)
  `LHS_COVER(c_merged_clamp,
             (merged_q != 16'hFFFF) && (merged_d == 16'hFFFF) && (pend_count > MERGE_COUNT_W'(1)),
             clk_i, rst_ni)
  `LHS_COVER(c_trigger_drop, trig_drop, clk_i, rst_ni)
  `LHS_COVER(c_cancel_blocked, cancel_conflict_o && (cancel_match != '0), clk_i, rst_ni)

`ifndef SYNTHESIS
  // A trigger that finds only a command of the other kind or launch for its partition
  logic [QUEUE_DEPTH-1:0] other_kind;
  logic [QUEUE_DEPTH-1:0] other_launch;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      other_kind[i] = valid_q[i] && !leaving[i] && (cmd_q[i].part == trig_part_q) &&
                      (cmd_q[i].kind != trig_cmd.kind);
      other_launch[i] = valid_q[i] && !leaving[i] && (cmd_q[i].part == trig_part_q) &&
                        (cmd_q[i].kind == trig_cmd.kind) && (cmd_q[i].launch != trig_cmd.launch);
    end
  end

  `LHS_COVER(c_trigger_other_kind, trig_insert && (other_kind != '0), clk_i, rst_ni)
  `LHS_COVER(c_trigger_other_launch, trig_insert && (other_launch != '0), clk_i, rst_ni)
`endif

  // Memory commands hold LAUNCH 0
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_memory_launch
    `LHS_ASSERT(a_memory_launch_loc,
                !valid_q[i] || (cmd_q[i].kind != KIND_MEMORY) || (cmd_q[i].launch == LAUNCH_LOC),
                clk_i, rst_ni)
  end

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_age_check
    for (genvar j = i + 1; j < QUEUE_DEPTH; j++) begin : g_pair
      `LHS_ASSERT(a_age_order, !(valid_q[i] && valid_q[j]) || (older_q[i][j] != older_q[j][i]),
                  clk_i, rst_ni)
    end
  end

endmodule
