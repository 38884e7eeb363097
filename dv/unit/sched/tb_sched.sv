// =============================================================================
// tb_sched.sv
// Session selection testbench with queue, table and token models
// =============================================================================

module tb_sched;
  import lhs_pkg::*;

  // ===========================================================================
  // Clock, reset and scenario
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reset is asserted at time zero, ahead of the rising edge that a simulator
  // may give every clock at time zero
  initial rst_n = 1'b0;

  string       scenario;
  int unsigned cycles;
  int unsigned errors;
  int          cycle;

  task automatic fail(string text);
    $error("ERROR: cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // ===========================================================================
  // DUT
  // ===========================================================================

  lhs_cfg_t                                cfg;
  lhs_tables_t                             tables;
  logic [QUEUE_DEPTH-1:0]                  q_valid;
  lhs_cmd_t [QUEUE_DEPTH-1:0]              q_cmd;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] q_older;
  logic [QUEUE_DEPTH-1:0]                  q_alloc;
  logic                                    q_remove;
  logic [QUEUE_IDX_W-1:0]                  q_remove_idx;
  logic [QUEUE_DEPTH-1:0]                  q_inflight;
  logic [NUM_PART-1:0]                     row_idle;
  logic [NUM_PART-1:0]                     active;
  logic                                    offer_valid;
  lhs_cmd_t                                offer_cmd;
  logic [COST_W-1:0]                       offer_cost;
  logic                                    offer_reserved;
  logic                                    offer_take;
  logic                                    reserve_valid;
  logic [COST_W-1:0]                       reserve_cost;
  logic [TOTAL_W-1:0]                      room;
  logic [BUDGET_W-1:0]                     budget;
  logic                                    unfundable;

  lhs_sched dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .test_en_i         (1'b0),
    .cfg_i             (cfg),
    .tables_i          (tables),
    .q_valid_i         (q_valid),
    .q_cmd_i           (q_cmd),
    .q_older_i         (q_older),
    .q_alloc_i         (q_alloc),
    .q_remove_o        (q_remove),
    .q_remove_idx_o    (q_remove_idx),
    .q_inflight_o      (q_inflight),
    .row_idle_i        (row_idle),
    .active_i          (active),
    .offer_valid_o     (offer_valid),
    .offer_cmd_o       (offer_cmd),
    .offer_cost_o      (offer_cost),
    .offer_reserved_o  (offer_reserved),
    .offer_take_i      (offer_take),
    .reserve_valid_o   (reserve_valid),
    .reserve_cost_o    (reserve_cost),
    .room_i            (room),
    .budget_in_force_i (budget),
    .unfundable_o      (unfundable)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // A logic command's start cost follows TOK-3, with the factor of its launch
  // kind and mode but never below the LOC plain factor of the flush. A memory
  // command's is its memory base cost, whatever its mode (MBS-8).
  function automatic int start_cost(int p, int m, int k = 0, int l = 0);
    int own;
    int plain;
    int f;
    if (k == int'(KIND_MEMORY)) begin
      return int'(tables.mbase[p]);
    end
    own   = int'(tables.factor[l][m]);
    plain = int'(tables.factor[LAUNCH_LOC][TOGGLE_PLAIN]);
    f     = (own >= plain) ? own : plain;
    return (int'(tables.base[p]) * f * 16 + 127) / 128;
  endfunction

  function automatic int cmd_cost(lhs_cmd_t c);
    return start_cost(int'(c.part), int'(c.mode), int'(c.kind), int'(c.launch));
  endfunction

  function automatic bit share_group(int a, int b);
    if (a == b) begin
      return 1'b1;
    end
    for (int g = 0; g < NUM_CGROUPS; g++) begin
      if (cfg.cgroup[g][a] && cfg.cgroup[g][b]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Queue slots
  int  alloc_cycle [QUEUE_DEPTH];
  int  serial      [QUEUE_DEPTH];
  int  next_serial;

  // Partitions: occupied from admission until the session ends
  bit  occupied    [NUM_PART];
  bit  held_part   [NUM_PART];
  int  end_at      [NUM_PART];
  int  active_at   [NUM_PART];
  int  idle_at     [NUM_PART];
  int  tokens      [NUM_PART];
  int  budget_now;

  // Model eligibility history, bit 0 is the cycle just ended
  logic [QUEUE_DEPTH-1:0] model_elig_hist [4];
  logic [QUEUE_DEPTH-1:0] model_free_hist [4];
  logic [QUEUE_DEPTH-1:0] model_block_hist [4];
  int                     model_reserve_hist [4];

  function automatic bit aged(int e);
    return q_valid[e] && (cycle - alloc_cycle[e]) >= int'(cfg.wait_bound) + 1 &&
           (cycle - alloc_cycle[e]) >= 4;
  endfunction

  function automatic bit fundable(int e);
    int c;
    c = cmd_cost(q_cmd[e]);
    return c <= int'(tables.ramp_step) && c <= int'(budget);
  endfunction

  // A budget change reaches the selection within 3 cycles (TOK-10), so an
  // offer is checked against the budgets of the cycle just ended and the two
  // before it
  int budget_hist [3];

  function automatic bit fundable_recently(int e);
    int c;
    c = cmd_cost(q_cmd[e]);
    if (c > int'(tables.ramp_step)) begin
      return 1'b0;
    end
    foreach (budget_hist[i]) begin
      if (c <= budget_hist[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit settled(int e);
    return q_valid[e] && (cycle - alloc_cycle[e]) >= 5;
  endfunction

  function automatic bit partition_free(int p);
    if (!row_idle[p] || occupied[p]) begin
      return 1'b0;
    end
    for (int n = 0; n < NUM_PART; n++) begin
      if ((occupied[n] || active[n]) && share_group(n, p)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit older(int f, int e);
    return serial[f] < serial[e];
  endfunction

  // Blocked by an aged, fundable older command of a shared group whose row is idle
  function automatic bit age_blocked(int e);
    for (int f = 0; f < QUEUE_DEPTH; f++) begin
      if (f != e && q_valid[f] && older(f, e) && aged(f) && fundable(f) &&
          row_idle[q_cmd[f].part] && share_group(int'(q_cmd[f].part), int'(q_cmd[e].part))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Knobs and counters
  // ===========================================================================

  int unsigned p_push;
  int unsigned p_refuse;
  int unsigned p_cancel;
  int unsigned run_min;
  int unsigned run_max;
  int          n_admit;
  int          n_offer;
  int          n_refused;
  int          n_unfundable_cmds;
  int          n_unfundable_pulses;
  int          n_reserved_admit;
  int          max_busy_members;
  int          idle_with_eligible;
  int          forced_unfundable_slot;
  int          min_latency;

  // ===========================================================================
  // Queue, table and token manager models
  // ===========================================================================

  int last_offer_part;
  bit take_hist [2];
  int room_model;
  bit refuse_q;

  // The token manager answers in the cycle of the offer
  assign offer_take = offer_valid && (int'(offer_cost) <= room_model) && !refuse_q &&
                      (!reserve_valid || offer_reserved);

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle        <= 0;
      q_alloc      <= '0;
      refuse_q      = 1'b0;
      room_model    = 0;
      last_offer_part = -1;
      take_hist[0]    = 1'b0;
      take_hist[1]    = 1'b0;
      foreach (budget_hist[i]) begin
        budget_hist[i] = int'(budget);
      end
    end else begin
      automatic logic [QUEUE_DEPTH-1:0] valid_next = q_valid;
      automatic lhs_cmd_t [QUEUE_DEPTH-1:0] cmd_next = q_cmd;
      automatic logic [QUEUE_DEPTH-1:0] model_elig = '0;
      automatic logic [QUEUE_DEPTH-1:0] model_free = '0;
      automatic int model_reserve = -1;
      automatic logic [QUEUE_DEPTH-1:0] model_block = '0;
      automatic int held_total = 0;
      automatic int room_now;
      automatic bit take = 1'b0;

      cycle <= cycle + 1;
      q_alloc <= '0;

      budget_hist[2] = budget_hist[1];
      budget_hist[1] = budget_hist[0];
      budget_hist[0] = int'(budget);


      for (int p = 0; p < NUM_PART; p++) begin
        held_total += tokens[p];
      end
      room_now = int'(budget) - held_total;

      // Conflict-group invariant over admitted and active partitions
      for (int g = 0; g < NUM_CGROUPS; g++) begin
        automatic int members = 0;
        for (int p = 0; p < NUM_PART; p++) begin
          if (cfg.cgroup[g][p] && (occupied[p] || active[p])) begin
            members++;
          end
        end
        if (members > 1) begin
          fail($sformatf("group %0d has %0d members running", g, members));
        end
        if (members > max_busy_members) begin
          max_busy_members = members;
        end
      end

      // Model eligibility of the cycle just ended
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (settled(e) && partition_free(int'(q_cmd[e].part)) && !age_blocked(e)) begin
          model_free[e] = 1'b1;
          if (fundable(e) && cmd_cost(q_cmd[e]) <= room_now) begin
            model_elig[e] = 1'b1;
          end
        end
      end
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        model_block[e] = age_blocked(e);
      end
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (model_free[e] && aged(e) && fundable(e) &&
            (model_reserve < 0 || older(e, model_reserve))) begin
          model_reserve = e;
        end
      end
      for (int i = 3; i > 0; i--) begin
        model_elig_hist[i]    = model_elig_hist[i-1];
        model_free_hist[i]    = model_free_hist[i-1];
        model_block_hist[i]   = model_block_hist[i-1];
        model_reserve_hist[i] = model_reserve_hist[i-1];
      end
      model_elig_hist[0]    = model_elig;
      model_free_hist[0]    = model_free;
      model_block_hist[0]   = model_block;
      model_reserve_hist[0] = model_reserve;


      // Reservation matches the model of two cycles before once it has been stable
      if (model_reserve_hist[1] == model_reserve_hist[2] &&
          model_reserve_hist[2] == model_reserve_hist[3] && !offer_take && !take_hist[0] &&
          !take_hist[1]) begin
        if (model_reserve_hist[2] >= 0) begin
          automatic int r = model_reserve_hist[2];
          if (!reserve_valid || int'(reserve_cost) != cmd_cost(q_cmd[r])) begin
            fail($sformatf("entry %0d should reserve", r));
          end
        end else if (reserve_valid) begin
          fail("reservation without an aged eligible command");
        end
      end
      take_hist[1] = take_hist[0];
      take_hist[0] = offer_take;

      // Offer checks
      if (offer_valid) begin
        automatic int e = -1;
        automatic int p = int'(offer_cmd.part);
        n_offer++;
        for (int f = 0; f < QUEUE_DEPTH; f++) begin
          if (q_valid[f] && q_cmd[f] == offer_cmd && q_inflight[f]) begin
            e = f;
          end
        end
        if (e < 0) begin
          fail("offer matches no queued command in flight");
        end else begin
          if (int'(offer_cost) != cmd_cost(offer_cmd)) begin
            fail($sformatf("offer cost %0d, model %0d", offer_cost, cmd_cost(offer_cmd)));
          end
          if (!partition_free(p)) begin
            fail($sformatf("offer for partition %0d whose partition or group is busy", p));
          end
          if (!fundable_recently(e)) begin
            fail($sformatf("unfundable entry %0d offered", e));
          end
          if (model_block_hist[0][e] && model_block_hist[1][e] && model_block_hist[2][e] &&
              model_block_hist[3][e]) begin
            fail($sformatf("entry %0d offered past an aged command of its group", e));
          end
          // Oldest eligible first: no older entry eligible and fitting for three cycles
          for (int f = 0; f < QUEUE_DEPTH; f++) begin
            if (f != e && q_valid[f] && older(f, e) && model_elig_hist[1][f] && model_elig_hist[2][f] &&
                model_elig_hist[3][f] && model_elig[f] && !share_group(int'(q_cmd[f].part), p) &&
                (last_offer_part < 0 || !share_group(int'(q_cmd[f].part), last_offer_part)) &&
                (model_reserve < 0 || model_reserve == f)) begin
              fail($sformatf("entry %0d offered ahead of older eligible entry %0d", e, f));
            end
          end
          if (model_reserve >= 0 && model_reserve_hist[1] == model_reserve &&
              model_reserve_hist[2] == model_reserve && model_reserve_hist[3] == model_reserve &&
              model_reserve != e) begin
            fail($sformatf("entry %0d offered while entry %0d reserves", e, model_reserve));
          end
          if (offer_take) begin
            take = 1'b1;
            if (cycle - alloc_cycle[e] < 6) begin
              fail($sformatf("entry %0d admitted %0d cycles after it was written", e,
                             cycle - alloc_cycle[e]));
            end
            if (cycle - alloc_cycle[e] < min_latency) begin
              min_latency = cycle - alloc_cycle[e];
            end
          end else begin
            n_refused++;
          end
        end
      end

      // Liveness: something stays eligible and nothing is offered
      if (!offer_valid && (model_elig_hist[0] & model_elig_hist[1] & model_elig_hist[2] &
                           model_elig_hist[3]) != '0 && model_reserve < 0) begin
        idle_with_eligible++;
        if (idle_with_eligible > 3) begin
          fail("eligible command not offered");
        end
      end else begin
        idle_with_eligible = 0;
      end

      last_offer_part = offer_valid ? int'(offer_cmd.part) : -1;
      if (offer_take && !offer_valid) begin
        fail("take without offer");
      end
      if (take) begin
        automatic int p = int'(offer_cmd.part);
        occupied[p]  = 1'b1;
        tokens[p]    = int'(offer_cost);
        active_at[p] = cycle + $urandom_range(1, 3);
        end_at[p]    = cycle + $urandom_range(run_min, run_max);
        n_admit++;
        if (offer_reserved) begin
          n_reserved_admit++;
        end
      end

      // Removal follows the take by one cycle
      if (q_remove) begin
        if (!q_valid[q_remove_idx]) begin
          fail("removal of an empty slot");
        end
        valid_next[q_remove_idx] = 1'b0;
      end

      // Session table
      for (int p = 0; p < NUM_PART; p++) begin
        if (occupied[p] && cycle == active_at[p]) begin
          active[p]   <= 1'b1;
          row_idle[p] <= 1'b0;
        end
        if (occupied[p] && cycle >= end_at[p] && cycle > active_at[p]) begin
          active[p]   <= 1'b0;
          occupied[p]  = 1'b0;
          tokens[p]    = 0;
          idle_at[p]   = cycle + $urandom_range(1, 20);
        end
        if (!occupied[p] && !active[p] && !held_part[p] && cycle == idle_at[p]) begin
          row_idle[p] <= 1'b1;
        end
      end

      // Software cancels commands not in flight
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (q_valid[e] && !q_inflight[e] && !(q_remove && int'(q_remove_idx) == e) &&
            $urandom_range(0, 9999) < p_cancel && e != forced_unfundable_slot) begin
          valid_next[e] = 1'b0;
        end
      end

      // Software pushes commands into free slots
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (!q_valid[e] && !valid_next[e] && $urandom_range(0, 99) < p_push) begin
          automatic lhs_cmd_t c = '0;
          c.part       = PART_W'($urandom_range(0, NUM_PART - 1));
          c.mode       = toggle_mode_e'($urandom_range(0, 3));
          c.kind       = sess_kind_e'($urandom_range(0, 2) == 0);
          c.launch     = launch_e'((c.kind == KIND_LOGIC) && ($urandom_range(0, 1) == 1));
          c.target_div = DIV_W'($urandom_range(DIV_MIN, DIV_MAX));
          c.desc_addr  = $urandom;
          valid_next[e]  = 1'b1;
          cmd_next[e]    = c;
          q_alloc[e]    <= 1'b1;
          alloc_cycle[e] = cycle + 1;
          serial[e]      = next_serial;
          next_serial++;
          if (cmd_cost(c) > int'(tables.ramp_step)) begin
            n_unfundable_cmds++;
          end
          break;
        end
      end

      q_valid <= valid_next;
      q_cmd   <= cmd_next;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        for (int f = 0; f < QUEUE_DEPTH; f++) begin
          q_older[e][f] <= valid_next[e] && valid_next[f] && serial[e] < serial[f];
        end
      end

      if (unfundable) begin
        n_unfundable_pulses++;
      end

      // Room as the token manager reports it, one cycle late
      room <= TOTAL_W'((room_now > 0) ? room_now : 0);

      // Token manager model for the next cycle: refuse some offers to mimic other grants
      held_total = 0;
      for (int p = 0; p < NUM_PART; p++) begin
        held_total += tokens[p];
      end
      room_model = int'(budget) - held_total;
      refuse_q   = ($urandom_range(0, 99) < p_refuse);
    end
  end

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  function automatic void random_groups(int members_min, int members_max);
    cfg.cgroup = '0;
    for (int g = 0; g < NUM_CGROUPS; g++) begin
      automatic int count = $urandom_range(members_min, members_max);
      for (int k = 0; k < count; k++) begin
        cfg.cgroup[g][$urandom_range(0, NUM_PART - 1)] = 1'b1;
      end
    end
  endfunction

  function automatic void random_tables(int base_max, int step);
    tables = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      tables.base[p]  = BASE_W'($urandom_range(4, base_max));
      tables.mbase[p] = BASE_W'($urandom_range(4, base_max));
    end
    tables.factor[LAUNCH_LOC][TOGGLE_PLAIN] = 4'd8;
    tables.factor[LAUNCH_LOC][TOGGLE_HALF]  = 4'd12;
    tables.factor[LAUNCH_LOC][TOGGLE_QUART] = 4'd4;
    tables.factor[LAUNCH_LOC][TOGGLE_EIGHT] = 4'd2;

    // LOS plain above LOC plain, so a LOS low-toggle command shows which
    // plain factor its flush is priced with
    tables.factor[LAUNCH_LOS][TOGGLE_PLAIN] = 4'd11;
    tables.factor[LAUNCH_LOS][TOGGLE_HALF]  = 4'd5;
    tables.factor[LAUNCH_LOS][TOGGLE_QUART] = 4'd15;
    tables.factor[LAUNCH_LOS][TOGGLE_EIGHT] = 4'd3;
    tables.ramp_step                        = BUDGET_W'(step);
  endfunction

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    errors                 = 0;
    cycle                  = 0;
    next_serial            = 0;
    n_admit                = 0;
    n_offer                = 0;
    n_refused              = 0;
    n_unfundable_cmds      = 0;
    n_unfundable_pulses    = 0;
    n_reserved_admit       = 0;
    max_busy_members       = 0;
    idle_with_eligible     = 0;
    forced_unfundable_slot = -1;
    min_latency            = 1 << 30;
    for (int i = 0; i < 4; i++) begin
      model_elig_hist[i]    = '0;
      model_free_hist[i]    = '0;
      model_block_hist[i]   = '0;
      model_reserve_hist[i] = -1;
    end
    for (int p = 0; p < NUM_PART; p++) begin
      occupied[p]  = 1'b0;
      held_part[p] = 1'b0;
      tokens[p]    = 0;
      idle_at[p]   = -1;
      active_at[p] = -1;
      end_at[p]    = 0;
    end
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      alloc_cycle[e] = 0;
      serial[e]      = 0;
    end
    q_valid  = '0;
    q_cmd    = '0;
    q_older  = '0;
    row_idle = '1;
    active   = '0;
    room     = '0;

    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = "random";
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 40000;
    end
    p_push   = 10;
    p_refuse = 10;
    p_cancel = 5;
    run_min  = 20;
    run_max  = 400;
    cfg            = '0;
    cfg.enable     = 1'b1;
    cfg.wait_bound = 24'd200;
    budget_now     = 600;
    begin
      int bound;
      if ($value$plusargs("wait_bound=%d", bound)) begin
        cfg.wait_bound = WAIT_BOUND_W'(bound);
      end
    end

    case (scenario)
      // Many members per group, so most entries wait on a group
      "groups": begin
        random_groups(3, 7);
        random_tables(300, 1023);
        budget = BUDGET_W'(budget_now);
        reset_dut();
        fork
          begin
            repeat (cycles) @(posedge clk);
          end
          begin
            forever begin
              repeat ($urandom_range(500, 3000)) @(posedge clk);
              budget_now = $urandom_range(100, 1023);
              budget    <= BUDGET_W'(budget_now);
            end
          end
        join_any
        disable fork;
        if (max_busy_members != 1 || n_admit < 100) begin
          fail($sformatf("groups never filled (%0d admissions)", n_admit));
        end
      end

      // A fitting younger command goes ahead of an older one that does not fit
      "order": begin
        cfg.wait_bound = 24'd100000;
        random_tables(200, 1023);
        tables.base[3] = 10'd500;
        tables.base[7] = 10'd40;
        budget = BUDGET_W'(budget_now);
        p_push   = 0;
        p_cancel = 0;
        p_refuse = 0;
        run_min  = 100000;
        run_max  = 100000;
        reset_dut();
        repeat (2) @(posedge clk);
        // Fill the budget with partition 20 first (520 tokens)
        tables.base[20] = 10'd520;
        push(0, 20, TOGGLE_PLAIN);
        repeat (30) @(posedge clk);
        push(1, 3, TOGGLE_PLAIN);
        repeat (3) @(posedge clk);
        push(2, 7, TOGGLE_PLAIN);
        repeat (40) @(posedge clk);
        if (!occupied[7] || occupied[3]) begin
          fail("younger fitting command not admitted ahead of the older one");
        end
      end

      // A memory command fits and is funded by its memory base cost alone
      "memory": begin
        cfg.wait_bound = 24'd100000;
        random_tables(200, 1023);
        tables.factor[LAUNCH_LOC][TOGGLE_EIGHT] = 4'd15;
        tables.factor[LAUNCH_LOS][TOGGLE_EIGHT] = 4'd15;
        tables.base[20]  = 10'd520;
        tables.base[3]   = 10'd500;
        tables.mbase[3]  = 10'd40;
        tables.base[5]   = 10'd300;
        tables.mbase[5]  = 10'd70;
        tables.base[7]   = 10'd10;
        tables.mbase[7]  = 10'd200;
        tables.base[9]   = 10'd10;
        tables.mbase[9]  = 10'd700;
        cfg.cgroup = '0;
        budget = BUDGET_W'(budget_now);
        p_push   = 0;
        p_cancel = 0;
        p_refuse = 0;
        run_min  = 100000;
        run_max  = 100000;
        reset_dut();
        repeat (2) @(posedge clk);
        // Partition 20 takes 520 of 600 tokens, which leaves 80
        push(0, 20, TOGGLE_PLAIN, KIND_LOGIC);
        repeat (30) @(posedge clk);
        if (!occupied[20]) begin
          fail("logic command of partition 20 not admitted");
        end
        push(1, 3, TOGGLE_PLAIN, KIND_LOGIC);
        push(2, 7, TOGGLE_EIGHT, KIND_MEMORY);
        push(3, 5, TOGGLE_EIGHT, KIND_MEMORY);
        push(4, 9, TOGGLE_PLAIN, KIND_MEMORY);
        repeat (60) @(posedge clk);
        if (!occupied[5] || tokens[5] != 70) begin
          fail($sformatf("memory command of partition 5 not admitted at 70 tokens (%0d)", tokens[5]));
        end
        if (occupied[3] || occupied[7] || occupied[9]) begin
          fail("a command admitted whose start cost does not fit");
        end
        if (n_unfundable_pulses != 1) begin
          fail($sformatf("%0d unfundable pulses, expected 1 for the memory command of partition 9",
                         n_unfundable_pulses));
        end
      end

      // LOC and LOS commands priced with their own factor rows. Partition 20
      // takes 520 of 600 tokens, which leaves 80.
      "launch": begin
        cfg.wait_bound = 24'd100000;
        random_tables(200, 1023);
        tables.base[20] = 10'd520;
        tables.base[2]  = 10'd60;
        tables.base[4]  = 10'd60;
        tables.base[6]  = 10'd16;
        tables.base[8]  = 10'd16;
        cfg.cgroup = '0;
        budget = BUDGET_W'(budget_now);
        p_push   = 0;
        p_cancel = 0;
        p_refuse = 0;
        run_min  = 100000;
        run_max  = 100000;
        reset_dut();
        repeat (2) @(posedge clk);
        push(0, 20, TOGGLE_PLAIN, KIND_LOGIC, LAUNCH_LOC);
        repeat (30) @(posedge clk);
        if (!occupied[20]) begin
          fail("logic command of partition 20 not admitted");
        end
        push(1, 2, TOGGLE_PLAIN, KIND_LOGIC, LAUNCH_LOS);
        push(2, 4, TOGGLE_HALF, KIND_LOGIC, LAUNCH_LOS);
        push(3, 8, TOGGLE_QUART, KIND_LOGIC, LAUNCH_LOS);
        push(4, 6, TOGGLE_QUART, KIND_LOGIC, LAUNCH_LOC);
        repeat (60) @(posedge clk);

        // Start costs 83, 60, 30 and 16 against a room of 80: the second
        // takes 60 and the fourth the remaining 20
        if (start_cost(2, TOGGLE_PLAIN, KIND_LOGIC, LAUNCH_LOS) <= 80 ||
            start_cost(4, TOGGLE_HALF, KIND_LOGIC, LAUNCH_LOS) > 80 ||
            start_cost(8, TOGGLE_QUART, KIND_LOGIC, LAUNCH_LOS) <= 20 ||
            start_cost(6, TOGGLE_QUART, KIND_LOGIC, LAUNCH_LOC) > 20) begin
          fail("scenario tables do not give the intended start costs");
        end
        if (!occupied[4] || tokens[4] != start_cost(4, TOGGLE_HALF, KIND_LOGIC, LAUNCH_LOS)) begin
          fail($sformatf("LOS half-weight command of partition 4 not admitted at %0d tokens (%0d)",
                         start_cost(4, TOGGLE_HALF, KIND_LOGIC, LAUNCH_LOS), tokens[4]));
        end
        if (!occupied[6] || tokens[6] != start_cost(6, TOGGLE_QUART, KIND_LOGIC, LAUNCH_LOC)) begin
          fail($sformatf("LOC command of partition 6 not admitted at %0d tokens (%0d)",
                         start_cost(6, TOGGLE_QUART, KIND_LOGIC, LAUNCH_LOC), tokens[6]));
        end
        if (occupied[2] || occupied[8]) begin
          fail("a LOS command admitted whose start cost does not fit");
        end
        if (n_admit != 3) begin
          fail($sformatf("%0d admissions, expected 3", n_admit));
        end
      end

      // An unfundable aged command blocks nothing
      "unfundable": begin
        cfg.wait_bound = 24'd50;
        random_tables(100, 200);
        tables.base[11]        = 10'd500;
        cfg.cgroup             = '0;
        cfg.cgroup[0][11]      = 1'b1;
        cfg.cgroup[0][12]      = 1'b1;
        cfg.cgroup[0][13]      = 1'b1;
        budget = BUDGET_W'(budget_now);
        p_push   = 0;
        p_cancel = 0;
        p_refuse = 0;
        run_min  = 50;
        run_max  = 300;
        reset_dut();
        repeat (2) @(posedge clk);
        forced_unfundable_slot = 0;
        push(0, 11, TOGGLE_PLAIN);
        repeat (200) @(posedge clk);
        for (int i = 1; i <= 6; i++) begin
          push(i, 11 + i, TOGGLE_QUART);
          @(posedge clk);
        end
        repeat (3000) @(posedge clk);
        for (int i = 1; i <= 6; i++) begin
          if (q_valid[i]) begin
            fail($sformatf("entry %0d still queued behind an unfundable command", i));
          end
        end
        if (n_unfundable_pulses != 1) begin
          fail($sformatf("%0d unfundable pulses for one command", n_unfundable_pulses));
        end
        if (reserve_valid) begin
          fail("unfundable command reserves");
        end
      end

      default: begin
        fail($sformatf("unknown scenario %s", scenario));
      end
    endcase

    $display("offers %0d admissions %0d refused %0d reserved admissions %0d unfundable pulses %0d",
             n_offer, n_admit, n_refused, n_reserved_admit, n_unfundable_pulses);
    $display("shortest time from write to admission %0d cycles", min_latency);
    if (scenario == "groups" && (n_unfundable_pulses == 0 ||
                                 (cfg.wait_bound < 1000 && n_reserved_admit == 0))) begin
      fail("random traffic saw no reservation or no unfundable command");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "FATAL: %0d errors", errors);
    end
    $finish;
  end

  // Directed push into a given slot
  task automatic push(int e, int p, int m, int k = 0, int l = 0);
    lhs_cmd_t c;
    c            = '0;
    c.part       = PART_W'(p);
    c.mode       = toggle_mode_e'(m);
    c.kind       = sess_kind_e'(k);
    c.launch     = launch_e'(l);
    c.target_div = DIV_W'(DIV_MIN);
    @(negedge clk);
    q_valid[e]     = 1'b1;
    q_cmd[e]       = c;
    q_alloc[e]     = 1'b1;
    alloc_cycle[e] = cycle;
    serial[e]      = next_serial;
    next_serial++;
    for (int f = 0; f < QUEUE_DEPTH; f++) begin
      q_older[e][f] = q_valid[e] && q_valid[f] && serial[e] < serial[f];
      q_older[f][e] = q_valid[e] && q_valid[f] && serial[f] < serial[e];
    end
  endtask

endmodule
