// =============================================================================
// lhs_sched.sv
// Session selection from the command queue
// =============================================================================

`include "lhs_assert.svh"

module lhs_sched
  import lhs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic test_en_i,

  input lhs_cfg_t    cfg_i,
  input lhs_tables_t tables_i,

  // Command queue
  input  logic     [QUEUE_DEPTH-1:0]                  q_valid_i,
  input  lhs_cmd_t [QUEUE_DEPTH-1:0]                  q_cmd_i,
  input  logic     [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_older_i,
  input  logic     [QUEUE_DEPTH-1:0]                  q_alloc_i,
  output logic                                        q_remove_o,
  output logic     [QUEUE_IDX_W-1:0]                  q_remove_idx_o,
  output logic     [QUEUE_DEPTH-1:0]                  q_inflight_o,

  // Session table
  input logic [NUM_PART-1:0] row_idle_i,
  input logic [NUM_PART-1:0] active_i,

  // Token manager
  output logic                    offer_valid_o,
  output lhs_cmd_t                offer_cmd_o,
  output logic     [  COST_W-1:0] offer_cost_o,
  output logic                    offer_reserved_o,
  input  logic                    offer_take_i,
  output logic                    reserve_valid_o,
  output logic     [  COST_W-1:0] reserve_cost_o,
  input  logic     [ TOTAL_W-1:0] room_i,
  input  logic     [BUDGET_W-1:0] budget_in_force_i,

  output logic unfundable_o
);

  localparam int unsigned SETTLE_STAGES = 3;
  localparam int unsigned WAIT_SEG_W = 6;
  localparam int unsigned WAIT_SEGS = WAIT_BOUND_W / WAIT_SEG_W;
  localparam int unsigned PAIRS = QUEUE_DEPTH * (QUEUE_DEPTH - 1) / 2;
  localparam logic [DIV_W-1:0] DIV_SLOW = DIV_W'(DIV_MAX);

  if (WAIT_SEGS * WAIT_SEG_W != WAIT_BOUND_W) begin : g_wait_segments
    $error("WAIT_BOUND_W is not a whole number of wait counter segments");
  end

  function automatic logic [QUEUE_DEPTH-1:0] oldest(
      input logic [QUEUE_DEPTH-1:0] request, input logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older);
    logic [QUEUE_DEPTH-1:0] pick;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      logic beaten;
      beaten = 1'b0;
      for (int f = 0; f < QUEUE_DEPTH; f++) begin
        beaten = beaten | (request[f] & older[f][e]);
      end
      pick[e] = request[e] & ~beaten;
    end
    return pick;
  endfunction

  // Position of entry pair (e, f), e < f, in the upper triangle
  function automatic int unsigned pair_index(input int unsigned e, input int unsigned f);
    return e * (2 * QUEUE_DEPTH - e - 1) / 2 + (f - e - 1);
  endfunction

  function automatic logic [QUEUE_DEPTH-1:0] one_hot(input logic valid,
                                                     input logic [QUEUE_IDX_W-1:0] index);
    logic [QUEUE_DEPTH-1:0] hot;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      hot[e] = valid && (index == QUEUE_IDX_W'(e));
    end
    return hot;
  endfunction

  // ===========================================================================
  // Entry decode
  // ===========================================================================

  logic [QUEUE_DEPTH-1:0][     PART_W-1:0] part;
  logic [QUEUE_DEPTH-1:0][            1:0] mode;
  logic [QUEUE_DEPTH-1:0]                  kind;
  logic [QUEUE_DEPTH-1:0][   NUM_PART-1:0] part_hot;
  logic [QUEUE_DEPTH-1:0][NUM_CGROUPS-1:0] entry_groups;
  logic [QUEUE_DEPTH-1:0]                  part_valid;

  // In test mode every bit of the partition, mode and kind fields is flipped by the
  // same bit of another entry, a different one for each bit. Low-toggle scan
  // loads hold neighboring cells equal, so without this the decoders would
  // see little more than partitions 0 and 31.
  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      for (int b = 0; b < PART_W; b++) begin
        part[e][b] = q_cmd_i[e].part[b] ^ (test_en_i & q_cmd_i[(e+b+1)%QUEUE_DEPTH].part[b]);
      end
      for (int b = 0; b < 2; b++) begin
        mode[e][b] = q_cmd_i[e].mode[b] ^ (test_en_i & q_cmd_i[(e+b+1)%QUEUE_DEPTH].mode[b]);
      end
      kind[e] = q_cmd_i[e].kind ^ (test_en_i & q_cmd_i[(e+3)%QUEUE_DEPTH].kind);
    end
  end

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      part_valid[e] = (part[e] < PART_W'(NUM_PART));
      for (int p = 0; p < NUM_PART; p++) begin
        part_hot[e][p] = (part[e] == PART_W'(p));
      end
      for (int g = 0; g < NUM_CGROUPS; g++) begin
        entry_groups[e][g] = |(cfg_i.cgroup[g] & part_hot[e]);
      end
    end
  end

  // ===========================================================================
  // Start cost at divider 16
  // ===========================================================================

  localparam int unsigned COST_KEY_W = PART_W + 4;

  logic [QUEUE_DEPTH-1:0][    COST_W-1:0] cost;
  logic [QUEUE_DEPTH-1:0][COST_KEY_W-1:0] cost_key;

  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_cost
    logic [   BASE_W-1:0]               base;
    logic [NUM_MODES-1:0][FACTOR_W-1:0] launch_factor;
    logic [ FACTOR_W-1:0]               own;
    logic [ FACTOR_W-1:0]               plain;
    logic [ FACTOR_W-1:0]               factor;

    // A memory command is priced from its memory base cost at factor 8, and a
    // logic command with the plain factor when that is higher, for the flush
    always_comb begin
      base = '0;
      for (int p = 0; p < NUM_PART; p++) begin
        base = base | (part_hot[e][p] ? (kind[e] ? tables_i.mbase[p] : tables_i.base[p]) : '0);
      end
    end

    // The launch bit selects the factor row straight from the queue entry flop,
    // beside the test-mode scrambling of the mode, so the row select adds no
    // level ahead of the multiply.
    assign launch_factor = tables_i.factor[q_cmd_i[e].launch];
    assign own           = launch_factor[mode[e]];
    assign plain         = tables_i.factor[LAUNCH_LOC][TOGGLE_PLAIN];
    assign factor        = kind[e] ? MEM_FACTOR : (own >= plain) ? own : plain;

    lhs_pwr_price #(
      .KEY_W(COST_KEY_W)
    ) u_cost (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .base_i  (base),
      .factor_i(factor),
      .div_i   (DIV_SLOW),
      .key_i   ({q_cmd_i[e].part, q_cmd_i[e].mode, q_cmd_i[e].kind, q_cmd_i[e].launch}),
      .cost_o  (cost[e]),
      .key_o   (cost_key[e])
    );
  end

  // ===========================================================================
  // Entry readiness
  // ===========================================================================

  // An entry is ready once the price of its command has left the pipeline.
  // The queue changes a command only together with q_alloc_i, so the settle
  // stages alone tell when the price is fresh.
  logic [QUEUE_DEPTH-1:0][SETTLE_STAGES-1:0] settle_q;
  logic [QUEUE_DEPTH-1:0]                    present;
  logic [QUEUE_DEPTH-1:0]                    ready;

  assign present = q_valid_i & ~q_alloc_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        settle_q[e][0] <= present[e];
        for (int k = 1; k < SETTLE_STAGES; k++) begin
          settle_q[e][k] <= present[e] && settle_q[e][k-1] &&
                            ((k < SETTLE_STAGES - 1) || part_valid[e]);
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      ready[e] = present[e] && settle_q[e][SETTLE_STAGES-1];
    end
  end

  // ===========================================================================
  // Wait counters
  // ===========================================================================

  // Each counter keeps, per segment, the all-ones flag and the compare
  // against WAIT_BOUND of its own value. Both are taken from the next value,
  // so they always match wait_q. The carry and the compare then need no long
  // chains, which random scan states would almost never sensitize.
  logic [QUEUE_DEPTH-1:0][WAIT_BOUND_W-1:0] wait_q;
  logic [QUEUE_DEPTH-1:0][WAIT_BOUND_W-1:0] wait_d;
  logic [QUEUE_DEPTH-1:0][   WAIT_SEGS-1:0] wait_ones_q;
  logic [QUEUE_DEPTH-1:0][   WAIT_SEGS-1:0] wait_above_q;
  logic [QUEUE_DEPTH-1:0][   WAIT_SEGS-1:0] wait_equal_q;
  logic [QUEUE_DEPTH-1:0]                   aged;

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      logic carry;
      logic reached;

      // Count at or above the bound, built up from the lowest segment
      reached = 1'b1;
      for (int s = 0; s < WAIT_SEGS; s++) begin
        reached = wait_above_q[e][s] || (wait_equal_q[e][s] && reached);
      end

      carry = 1'b1;
      for (int s = 0; s < WAIT_SEGS; s++) begin
        wait_d[e][s*WAIT_SEG_W +: WAIT_SEG_W] = wait_q[e][s*WAIT_SEG_W +: WAIT_SEG_W] +
                                                 WAIT_SEG_W'(carry);
        carry = carry && wait_ones_q[e][s];
      end
      if (!present[e]) begin
        wait_d[e] = '0;
      end else if (reached) begin
        wait_d[e] = wait_q[e];
      end

      aged[e] = ready[e] && reached;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= '0;
      wait_ones_q  <= '0;
      wait_above_q <= '0;
      wait_equal_q <= '0;
    end else begin
      wait_q <= wait_d;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        for (int s = 0; s < WAIT_SEGS; s++) begin
          wait_ones_q[e][s] <= &wait_d[e][s*WAIT_SEG_W+:WAIT_SEG_W];
          wait_above_q[e][s] <= wait_d[e][s*WAIT_SEG_W +: WAIT_SEG_W] >
                                cfg_i.wait_bound[s*WAIT_SEG_W +: WAIT_SEG_W];
          wait_equal_q[e][s] <= wait_d[e][s*WAIT_SEG_W +: WAIT_SEG_W] ==
                                cfg_i.wait_bound[s*WAIT_SEG_W +: WAIT_SEG_W];
        end
      end
    end
  end

  // ===========================================================================
  // Cost checks
  // ===========================================================================

  logic [QUEUE_DEPTH-1:0] ramp_ok;
  logic [QUEUE_DEPTH-1:0] budget_ok;
  logic [QUEUE_DEPTH-1:0] fits;
  logic [QUEUE_DEPTH-1:0] fundable_d;
  logic [QUEUE_DEPTH-1:0] fundable_q;
  logic [QUEUE_DEPTH-1:0] afford_q;

  // The fit is a cycle older than the selection, so an offer made right after
  // an admission can exceed the room. The token manager checks the room
  // again and refuses it, which costs one offer cycle.
  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      ramp_ok[e]   = (cost[e] <= COST_W'(tables_i.ramp_step));
      budget_ok[e] = (cost[e] <= COST_W'(budget_in_force_i));
      fits[e]      = (TOTAL_W'(cost[e]) <= room_i);
    end
    fundable_d = ramp_ok & budget_ok;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fundable_q <= '0;
      afford_q   <= '0;
    end else begin
      fundable_q <= fundable_d;
      afford_q   <= fundable_d & fits;
    end
  end

  // ===========================================================================
  // Entry conflicts
  // ===========================================================================

  // Symmetric, so only the upper triangle is stored
  logic [      PAIRS-1:0]                  pair_q;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] conflict;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
    end else begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        for (int f = e + 1; f < QUEUE_DEPTH; f++) begin
          pair_q[pair_index(e, f)] <= (part[e] == part[f]) ||
              ((entry_groups[e] & entry_groups[f]) != '0);
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      conflict[e][e] = 1'b1;
      for (int f = e + 1; f < QUEUE_DEPTH; f++) begin
        conflict[e][f] = pair_q[pair_index(e, f)];
        conflict[f][e] = pair_q[pair_index(e, f)];
      end
    end
  end

  // ===========================================================================
  // Partition and group occupancy
  // ===========================================================================

  logic [   NUM_PART-1:0] pending_q;
  logic [   NUM_PART-1:0] busy;
  logic [NUM_CGROUPS-1:0] group_busy;
  logic [   NUM_PART-1:0] blocked;
  logic [   NUM_PART-1:0] free_q;

  assign busy = active_i | pending_q;

  always_comb begin
    for (int g = 0; g < NUM_CGROUPS; g++) begin
      group_busy[g] = |(cfg_i.cgroup[g] & busy);
    end
    for (int p = 0; p < NUM_PART; p++) begin
      logic shared;
      shared = 1'b0;
      for (int g = 0; g < NUM_CGROUPS; g++) begin
        shared = shared | (group_busy[g] & cfg_i.cgroup[g][p]);
      end
      blocked[p] = busy[p] | shared;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '0;
    end else begin
      free_q <= row_idle_i & ~blocked;
    end
  end

  // ===========================================================================
  // Eligibility
  // ===========================================================================

  logic [QUEUE_DEPTH-1:0] observe_q;
  logic [QUEUE_DEPTH-1:0] blocker;
  logic [QUEUE_DEPTH-1:0] aged_ahead_d;
  logic [QUEUE_DEPTH-1:0] aged_ahead_q;
  logic [QUEUE_DEPTH-1:0] aged_q;
  logic [QUEUE_DEPTH-1:0] eligible_q;
  logic [QUEUE_DEPTH-1:0] unchosen_q;
  logic [QUEUE_DEPTH-1:0] entry_idle;
  logic [QUEUE_DEPTH-1:0] entry_free;
  logic [QUEUE_DEPTH-1:0] removed;
  logic [QUEUE_DEPTH-1:0] taken;
  logic [QUEUE_DEPTH-1:0] chosen;
  logic [QUEUE_DEPTH-1:0] eligible_free_d;
  logic [QUEUE_DEPTH-1:0] unchosen_d;
  logic [QUEUE_DEPTH-1:0] eligible_d;
  logic [QUEUE_IDX_W-1:0] offer_idx_q;
  logic                   select_valid;
  logic [QUEUE_IDX_W-1:0] select_idx;

  // Age blocking is registered whole, so that one blocker leaving and another
  // arriving in the same cycle leave no gap. In test mode the observation
  // flops also act as blockers, which the rare aged entry alone would not.
  always_comb begin
    for (int f = 0; f < QUEUE_DEPTH; f++) begin
      entry_idle[f] = |(row_idle_i & part_hot[f]);
      blocker[f]    = (aged[f] && fundable_d[f] && entry_idle[f]) || (test_en_i && observe_q[f]);
    end
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      aged_ahead_d[e] = 1'b0;
      for (int f = 0; f < QUEUE_DEPTH; f++) begin
        aged_ahead_d[e] = aged_ahead_d[e] | (blocker[f] & q_older_i[f][e] & conflict[e][f]);
      end
    end
  end

  // free_q, aged_ahead_q, aged_q and fundable_q all hold the state of the
  // cycle before, so a reservation never sees a blocker one cycle later than
  // the entries it blocks. An admission reaches free_q through pending_q two
  // cycles after its take, so until then the conflicts of the taken entry are
  // masked by entry, first by the take itself and then by the removal. The
  // conflicts of the entry chosen in this cycle are masked as well, and kept
  // apart in unchosen_q in case it is cancelled before its offer.
  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      entry_free[e] = |(free_q & part_hot[e]);
      removed[e]    = q_remove_o && conflict[e][q_remove_idx_o];
      taken[e]      = offer_take_i && conflict[e][offer_idx_q];
      chosen[e]     = select_valid && conflict[e][select_idx];
    end
    eligible_free_d = {QUEUE_DEPTH{cfg_i.enable}} & ready & entry_free & ~aged_ahead_q & ~removed;
    unchosen_d      = eligible_free_d & ~taken;
    eligible_d      = unchosen_d & ~chosen;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aged_ahead_q <= '0;
      aged_q       <= '0;
      eligible_q   <= '0;
      unchosen_q   <= '0;
    end else begin
      aged_ahead_q <= aged_ahead_d;
      aged_q       <= aged;
      eligible_q   <= eligible_d;
      unchosen_q   <= unchosen_d;
    end
  end

  // ===========================================================================
  // Observation points
  // ===========================================================================

  // In test mode each entry folds the nets that sit behind wide AND terms of
  // eligibility into one flop, so a scan capture sees them directly. The
  // flops stay at 0 in mission mode.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      observe_q <= '0;
    end else begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        observe_q[e] <= test_en_i && ^{ramp_ok[e], budget_ok[e], fits[e], entry_idle[e],
                                       entry_free[e], removed[e], taken[e], chosen[e], ready[e]};
      end
    end
  end

  // ===========================================================================
  // Reservation
  // ===========================================================================

  // In test mode the observation flops also raise requests, so that the age
  // order and the cost multiplexer see more than the rare aged entry
  logic [QUEUE_DEPTH-1:0] reserve_request;
  logic [QUEUE_DEPTH-1:0] reserve_hot;
  logic [QUEUE_DEPTH-1:0] reserve_hot_q;
  logic [     COST_W-1:0] reserve_cost;

  always_comb begin
    reserve_request = (eligible_free_d & aged_q & fundable_q) |
                      ({QUEUE_DEPTH{test_en_i}} & observe_q);
    reserve_hot = oldest(reserve_request, q_older_i);
    reserve_cost = '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      reserve_cost = reserve_cost | (reserve_hot[e] ? cost[e] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_hot_q   <= '0;
      reserve_valid_o <= 1'b0;
      reserve_cost_o  <= '0;
    end else begin
      reserve_hot_q   <= reserve_hot;
      reserve_valid_o <= |reserve_hot;
      reserve_cost_o  <= reserve_cost;
    end
  end

  // ===========================================================================
  // Selection
  // ===========================================================================

  // An entry chosen last cycle but cancelled before its offer no longer holds
  // back its conflicts
  logic                   offer_q;
  logic                   offer_lost;
  logic [QUEUE_DEPTH-1:0] selectable;
  logic [QUEUE_DEPTH-1:0] candidate;
  logic [QUEUE_DEPTH-1:0] select_hot;

  assign offer_lost = offer_q && !offer_valid_o;
  assign selectable = offer_lost ? unchosen_q : eligible_q;

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      candidate[e] = q_valid_i[e] && selectable[e] && afford_q[e] &&
                     (!reserve_valid_o || reserve_hot_q[e]);
    end
    select_hot   = oldest(candidate, q_older_i);
    select_valid = |select_hot;
  end

  // ===========================================================================
  // Offer, answer and removal
  // ===========================================================================

  lhs_cmd_t                select_cmd;
  logic     [  COST_W-1:0] select_cost;
  logic     [NUM_PART-1:0] offer_part_hot;

  always_comb begin
    select_idx  = '0;
    select_cmd  = '0;
    select_cost = '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      select_idx  = select_idx | (select_hot[e] ? QUEUE_IDX_W'(e) : '0);
      select_cmd  = select_cmd | (select_hot[e] ? q_cmd_i[e] : '0);
      select_cost = select_cost | (select_hot[e] ? cost[e] : '0);
    end
    offer_part_hot = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      offer_part_hot[p] = offer_valid_o && (offer_cmd_o.part == PART_W'(p));
    end
  end

  // A command cancelled or replaced in the cycle it was selected is not offered
  logic [QUEUE_DEPTH-1:0] flagged_q;
  logic [QUEUE_DEPTH-1:0] unfundable;

  assign offer_valid_o = offer_q && q_valid_i[offer_idx_q] && !q_alloc_i[offer_idx_q];
  assign unfundable    = ready & ~fundable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q          <= 1'b0;
      offer_idx_q      <= '0;
      offer_cmd_o      <= '0;
      offer_cost_o     <= '0;
      offer_reserved_o <= 1'b0;
      q_remove_o       <= 1'b0;
      q_remove_idx_o   <= '0;
      pending_q        <= '0;
      flagged_q        <= '0;
      unfundable_o     <= 1'b0;
    end else begin
      offer_q          <= select_valid;
      offer_idx_q      <= select_idx;
      offer_cmd_o      <= select_cmd;
      offer_cost_o     <= select_cost;
      offer_reserved_o <= reserve_valid_o;

      q_remove_o       <= offer_take_i;
      q_remove_idx_o   <= offer_idx_q;

      // A partition stays pending from its admission until the table shows it active
      pending_q        <= (pending_q & ~active_i) | (offer_take_i ? offer_part_hot : '0);

      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (q_alloc_i[e] || !q_valid_i[e]) begin
          flagged_q[e] <= 1'b0;
        end else if (unfundable[e]) begin
          flagged_q[e] <= 1'b1;
        end
      end
      unfundable_o <= |(unfundable & ~flagged_q);
    end
  end

  assign q_inflight_o = one_hot(offer_valid_o, offer_idx_q) | one_hot(q_remove_o, q_remove_idx_o);

  logic unused_fields;

  assign unused_fields = ^{cfg_i.ring_base, cfg_i.ring_size, cfg_i.ring_tail, tables_i.level_budget,
                           tables_i.cap, cost_key};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Groups rewritten while their members run are exempt until those sessions end
  logic                                 conflict_free;
  logic [NUM_CGROUPS-1:0][NUM_PART-1:0] cgroup_q;
  logic                                 regrouped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cgroup_q    <= '0;
      regrouped_q <= 1'b0;
    end else begin
      cgroup_q    <= cfg_i.cgroup;
      regrouped_q <= (busy != '0) && (regrouped_q || (cfg_i.cgroup != cgroup_q));
    end
  end

  always_comb begin
    conflict_free = 1'b1;
    for (int g = 0; g < NUM_CGROUPS; g++) begin
      if (((cfg_i.cgroup[g] & busy) & ((cfg_i.cgroup[g] & busy) - 1'b1)) != '0) begin
        conflict_free = 1'b0;
      end
    end
  end

  `LHS_ASSERT_I(a_group_members_apart, conflict_free || regrouped_q || (cfg_i.cgroup != cgroup_q),
                clk_i, rst_ni)
  `LHS_ASSERT_I(a_take_on_offer, !offer_take_i || offer_valid_o, clk_i, rst_ni)
  `LHS_ASSERT_I(a_offer_partition_free, !offer_valid_o || ((offer_part_hot & blocked) == '0),
                clk_i, rst_ni)
  `LHS_ASSERT_I(a_remove_valid, !q_remove_o || q_valid_i[q_remove_idx_o], clk_i, rst_ni)
  `LHS_ASSERT_I(a_select_one_hot, (select_hot & (select_hot - 1'b1)) == '0, clk_i, rst_ni)

`ifndef SYNTHESIS
  function automatic logic shares(input logic [PART_W-1:0] a, input logic [PART_W-1:0] b,
                                  input logic [NUM_CGROUPS-1:0][NUM_PART-1:0] groups);
    logic result;
    result = (a == b);
    for (int g = 0; g < NUM_CGROUPS; g++) begin
      result = result | (groups[g][a] & groups[g][b]);
    end
    return result;
  endfunction

  // Price freshness and command stability
  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_entry_check
    `LHS_ASSERT(a_cost_fresh,
                ready[e] |-> (cost_key[e] == {q_cmd_i[e].part, q_cmd_i[e].mode, q_cmd_i[e].kind,
                                              q_cmd_i[e].launch}),
                clk_i, rst_ni)
    `LHS_ASSERT(a_cmd_held, q_valid_i[e] && !q_alloc_i[e] |-> $stable(q_cmd_i[e]), clk_i, rst_ni)
  end

  // Conflict race: the cycle after an admission, no command of the same
  // partition or of a shared conflict group is offered
  `LHS_ASSERT(a_no_conflict_after_take,
              offer_take_i ##1 (offer_valid_o && (cfg_i.cgroup == cgroup_q)) |-> !shares(
              offer_cmd_o.part, $past(offer_cmd_o.part), cfg_i.cgroup), clk_i, rst_ni)

  // First fit in age order: the entry chosen is the oldest one that is
  // eligible, affordable and not held back by a reservation, and it is
  // offered in the next cycle
  logic     [QUEUE_DEPTH-1:0] fitting;
  logic     [QUEUE_DEPTH-1:0] older_than_pick;
  lhs_cmd_t                   picked_cmd;
  logic     [     COST_W-1:0] picked_cost;

  always_comb begin
    picked_cmd  = q_cmd_i[select_idx];
    picked_cost = cost[select_idx];
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      fitting[e]         = q_valid_i[e] && selectable[e] && afford_q[e] &&
                           (!reserve_valid_o || reserve_hot_q[e]);
      older_than_pick[e] = q_older_i[e][select_idx];
    end
  end

  `LHS_ASSERT(a_fitting_selected, (fitting != '0) |-> select_valid, clk_i, rst_ni)
  `LHS_ASSERT(a_oldest_fitting,
              select_valid |-> fitting[select_idx] && ((fitting & older_than_pick) == '0), clk_i,
              rst_ni)
  `LHS_ASSERT(a_reserved_first, select_valid && reserve_valid_o |-> reserve_hot_q[select_idx],
              clk_i, rst_ni)
  `LHS_ASSERT(a_selection_offered, select_valid |=> offer_q && (offer_idx_q == $past(select_idx)
                                   ) && (offer_cmd_o == $past(picked_cmd)
                                   ) && (offer_cost_o == $past(picked_cost)), clk_i, rst_ni)
`endif

endmodule
