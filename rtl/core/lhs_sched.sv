// =============================================================================
// lhs_sched.sv
// Session selection from the command queue
// =============================================================================

`include "lhs_assert.svh"

module lhs_sched
  import lhs_pkg::*;
(
  input  logic                                    clk_i,
  input  logic                                    rst_ni,

  input  lhs_cfg_t                                cfg_i,
  input  lhs_tables_t                             tables_i,

  // Command queue
  input  logic [QUEUE_DEPTH-1:0]                  q_valid_i,
  input  lhs_cmd_t [QUEUE_DEPTH-1:0]              q_cmd_i,
  input  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_older_i,
  input  logic [QUEUE_DEPTH-1:0]                  q_alloc_i,
  output logic                                    q_remove_o,
  output logic [QUEUE_IDX_W-1:0]                  q_remove_idx_o,
  output logic [QUEUE_DEPTH-1:0]                  q_inflight_o,

  // Session table
  input  logic [NUM_PART-1:0]                     row_idle_i,
  input  logic [NUM_PART-1:0]                     active_i,

  // Token manager
  output logic                                    offer_valid_o,
  output lhs_cmd_t                                offer_cmd_o,
  output logic [COST_W-1:0]                       offer_cost_o,
  output logic                                    offer_reserved_o,
  input  logic                                    offer_take_i,
  output logic                                    reserve_valid_o,
  output logic [COST_W-1:0]                       reserve_cost_o,
  input  logic [TOTAL_W-1:0]                      room_i,
  input  logic [BUDGET_W-1:0]                     budget_in_force_i,

  output logic                                    unfundable_o
);


  localparam int unsigned READY_W = 2;
  localparam logic [DIV_W-1:0] DIV_SLOW = DIV_W'(DIV_MAX);

  function automatic logic [QUEUE_DEPTH-1:0] oldest(
      input logic [QUEUE_DEPTH-1:0] request,
      input logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older);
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

  // ===========================================================================
  // Entry decode
  // ===========================================================================

  logic [QUEUE_DEPTH-1:0][NUM_PART-1:0]    part_hot;
  logic [QUEUE_DEPTH-1:0][NUM_CGROUPS-1:0] entry_groups;

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      for (int p = 0; p < NUM_PART; p++) begin
        part_hot[e][p] = (q_cmd_i[e].part == PART_W'(p));
      end
      for (int g = 0; g < NUM_CGROUPS; g++) begin
        entry_groups[e][g] = |(cfg_i.cgroup[g] & part_hot[e]);
      end
    end
  end

  // ===========================================================================
  // Start cost at divider 16
  // ===========================================================================

  localparam int unsigned COST_KEY_W = PART_W + 2;

  logic [QUEUE_DEPTH-1:0][COST_W-1:0] cost;
  logic [QUEUE_DEPTH-1:0]             cost_fresh;

  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_cost
    logic [BASE_W-1:0]     base;
    logic [FACTOR_W-1:0]   own;
    logic [FACTOR_W-1:0]   plain;
    logic [FACTOR_W-1:0]   factor;
    logic [COST_KEY_W-1:0] cost_key;

    always_comb begin
      base = '0;
      for (int p = 0; p < NUM_PART; p++) begin
        base = base | (part_hot[e][p] ? tables_i.base[p] : '0);
      end
    end

    // Priced with the plain factor when that is higher, for the flush
    assign own    = tables_i.factor[q_cmd_i[e].mode];
    assign plain  = tables_i.factor[TOGGLE_PLAIN];
    assign factor = (own >= plain) ? own : plain;

    lhs_pwr_price #(
      .KEY_W (COST_KEY_W)
    ) u_cost (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .base_i   (base),
      .factor_i (factor),
      .div_i    (DIV_SLOW),
      .key_i    ({q_cmd_i[e].part, q_cmd_i[e].mode}),
      .cost_o   (cost[e]),
      .key_o    (cost_key)
    );

    assign cost_fresh[e] = (cost_key == {q_cmd_i[e].part, q_cmd_i[e].mode});
  end

  // ===========================================================================
  // Entry age, wait counters and conflicts
  // ===========================================================================

  logic [QUEUE_DEPTH-1:0][READY_W-1:0]      ready_q;
  logic [QUEUE_DEPTH-1:0][WAIT_BOUND_W-1:0] wait_q;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0]  conflict_q;
  logic [QUEUE_DEPTH-1:0]                   flagged_q;
  logic [QUEUE_DEPTH-1:0]                   ready;
  logic [QUEUE_DEPTH-1:0]                   aged;
  logic [QUEUE_DEPTH-1:0]                   unfundable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q    <= '0;
      wait_q     <= '0;
      conflict_q <= '0;
    end else begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (q_alloc_i[e] || !q_valid_i[e]) begin
          ready_q[e] <= '0;
          wait_q[e]  <= '0;
        end else begin
          if (ready_q[e] != '1) begin
            ready_q[e] <= ready_q[e] + READY_W'(1);
          end
          if (wait_q[e] < cfg_i.wait_bound) begin
            wait_q[e] <= wait_q[e] + WAIT_BOUND_W'(1);
          end
        end
        for (int f = 0; f < QUEUE_DEPTH; f++) begin
          conflict_q[e][f] <= (part_hot[e] == part_hot[f]) ||
                              ((entry_groups[e] & entry_groups[f]) != '0);
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      ready[e]      = q_valid_i[e] && !q_alloc_i[e] && (ready_q[e] == '1) && cost_fresh[e] &&
                      (part_hot[e] != '0);
      aged[e]       = ready[e] && (wait_q[e] >= cfg_i.wait_bound);
      unfundable[e] = ready[e] && ((cost[e] > COST_W'(tables_i.ramp_step)) ||
                                   (cost[e] > COST_W'(budget_in_force_i)));
    end
  end

  // ===========================================================================
  // Partition and group occupancy
  // ===========================================================================

  logic [NUM_PART-1:0]    pending_q;
  logic [NUM_PART-1:0]    busy;
  logic [NUM_CGROUPS-1:0] group_busy;
  logic [NUM_PART-1:0]    blocked;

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

  // ===========================================================================
  // Eligibility
  // ===========================================================================

  logic [QUEUE_DEPTH-1:0] eligible_q;
  logic [QUEUE_DEPTH-1:0] reserve_free_q;
  logic [QUEUE_DEPTH-1:0] eligible_d;
  logic [QUEUE_DEPTH-1:0] eligible_free_d;
  logic [QUEUE_DEPTH-1:0] offer_hot_q;
  logic [QUEUE_DEPTH-1:0] remove_hot_q;
  logic [QUEUE_DEPTH-1:0] select_hot;
  logic [QUEUE_DEPTH-1:0] age_blocker;

  // The next offer is held apart from this selection and from an admission
  // not yet visible as pending
  always_comb begin
    for (int f = 0; f < QUEUE_DEPTH; f++) begin
      age_blocker[f] = aged[f] && !unfundable[f] && |(row_idle_i & part_hot[f]);
    end
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      logic partition_free;
      logic aged_ahead;
      logic in_flight;
      partition_free = |(row_idle_i & ~blocked & part_hot[e]);
      aged_ahead     = 1'b0;
      in_flight      = 1'b0;
      for (int f = 0; f < QUEUE_DEPTH; f++) begin
        aged_ahead = aged_ahead | (age_blocker[f] & q_older_i[f][e] & conflict_q[e][f]);
        in_flight  = in_flight |
                     (conflict_q[e][f] & ((offer_hot_q[f] & offer_take_i) | select_hot[f]));
      end
      eligible_free_d[e] = cfg_i.enable && ready[e] && partition_free && !aged_ahead &&
                           !remove_hot_q[e];
      eligible_d[e]      = eligible_free_d[e] && !in_flight;
    end
  end

  // ===========================================================================
  // Selection
  // ===========================================================================

  logic [QUEUE_DEPTH-1:0] reserve_request;
  logic [QUEUE_DEPTH-1:0] reserve_hot;
  logic                   reserve_valid;
  logic [QUEUE_DEPTH-1:0] candidate;

  always_comb begin
    // Entries cancelled since eligibility was registered drop out here
    reserve_request = reserve_free_q & ready & ~remove_hot_q;
    reserve_hot     = oldest(reserve_request, q_older_i);
    reserve_valid   = |reserve_hot;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      candidate[e] = eligible_q[e] && ready[e] && !unfundable[e] && !remove_hot_q[e] &&
                     (TOTAL_W'(cost[e]) <= room_i) && (!reserve_valid || reserve_hot[e]);
    end
    select_hot = oldest(candidate, q_older_i);
  end

  // ===========================================================================
  // Offer, answer and removal
  // ===========================================================================

  logic [QUEUE_IDX_W-1:0] select_idx;
  logic [QUEUE_IDX_W-1:0] offer_idx_q;
  lhs_cmd_t               select_cmd;
  logic [COST_W-1:0]      select_cost;
  logic [COST_W-1:0]      reserve_cost;
  logic [NUM_PART-1:0]    offer_part_hot;

  always_comb begin
    select_idx   = '0;
    select_cmd   = '0;
    select_cost  = '0;
    reserve_cost = '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      select_idx   = select_idx | (select_hot[e] ? QUEUE_IDX_W'(e) : '0);
      select_cmd   = select_cmd | (select_hot[e] ? q_cmd_i[e] : '0);
      select_cost  = select_cost | (select_hot[e] ? cost[e] : '0);
      reserve_cost = reserve_cost | (reserve_hot[e] ? cost[e] : '0);
    end
    offer_part_hot = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      offer_part_hot[p] = offer_valid_o && (offer_cmd_o.part == PART_W'(p));
    end
  end

  // A command cancelled or replaced in the cycle it was selected is not offered
  logic offer_q;
  logic offer_live;

  assign offer_live    = offer_q && |(offer_hot_q & q_valid_i & ~q_alloc_i);
  assign offer_valid_o = offer_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q       <= '0;
      reserve_free_q   <= '0;
      offer_q          <= 1'b0;
      offer_hot_q      <= '0;
      offer_idx_q      <= '0;
      offer_cmd_o      <= '0;
      offer_cost_o     <= '0;
      offer_reserved_o <= 1'b0;
      reserve_valid_o  <= 1'b0;
      reserve_cost_o   <= '0;
      q_remove_o       <= 1'b0;
      q_remove_idx_o   <= '0;
      remove_hot_q     <= '0;
      pending_q        <= '0;
      flagged_q        <= '0;
      unfundable_o     <= 1'b0;
    end else begin
      eligible_q       <= eligible_d;
      reserve_free_q   <= eligible_free_d & aged & ~unfundable;
      offer_q          <= |select_hot;
      offer_hot_q      <= select_hot;
      offer_idx_q      <= select_idx;
      offer_cmd_o      <= select_cmd;
      offer_cost_o     <= select_cost;
      offer_reserved_o <= reserve_valid;
      reserve_valid_o  <= reserve_valid;
      reserve_cost_o   <= reserve_cost;

      q_remove_o       <= offer_take_i;
      q_remove_idx_o   <= offer_idx_q;
      remove_hot_q     <= offer_take_i ? offer_hot_q : '0;

      // A partition stays pending from its admission until the table shows it active
      pending_q        <= (pending_q & ~active_i) | (offer_take_i ? offer_part_hot : '0);

      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (q_alloc_i[e] || !q_valid_i[e]) begin
          flagged_q[e] <= 1'b0;
        end else if (unfundable[e]) begin
          flagged_q[e] <= 1'b1;
        end
      end
      unfundable_o     <= |(unfundable & ~flagged_q);
    end
  end

  assign q_inflight_o = (offer_valid_o ? offer_hot_q : '0) | remove_hot_q;

  logic unused_fields;

  assign unused_fields = ^{cfg_i.ring_base, cfg_i.ring_size, cfg_i.ring_tail, tables_i.level_budget,
                           tables_i.cap};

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

  `LHS_ASSERT_I(a_group_members_apart,
                conflict_free || regrouped_q || (cfg_i.cgroup != cgroup_q),
                clk_i, rst_ni)
  `LHS_ASSERT_I(a_offer_one_hot,
                ((offer_hot_q & (offer_hot_q - 1'b1)) == '0) && (offer_q == |offer_hot_q),
                clk_i, rst_ni)
  `LHS_ASSERT_I(a_take_on_offer, !offer_take_i || offer_valid_o, clk_i, rst_ni)
  `LHS_ASSERT_I(a_offer_partition_free,
                !offer_valid_o || ((offer_part_hot & blocked) == '0),
                clk_i, rst_ni)
  `LHS_ASSERT_I(a_remove_valid, !q_remove_o || q_valid_i[q_remove_idx_o], clk_i, rst_ni)

endmodule
