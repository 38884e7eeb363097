// =============================================================================
// fv_lhs_pwr_deep.sv
// Token manager harness with a short ramp window
// =============================================================================

module fv_lhs_pwr_deep
  import lhs_pkg::*;
#(
  parameter int unsigned NUM_SESS    = 2,
  parameter int unsigned BASE_BITS   = 3,
  parameter int unsigned BUDGET_BITS = 7,
  parameter int unsigned LEVEL_BITS  = 1,
  parameter int unsigned WAIT_BITS   = 2,
  parameter int unsigned RAMP_WINDOW = 2,
  parameter int unsigned RAMP_MARGIN = 2,
  parameter int unsigned RAMP_SLOT   = 2,
  parameter bit          SHADOW_FREE = 1'b0
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic                            pwr_req,
  input  logic [LEVEL_W-1:0]              pwr_level_in,
  input  lhs_cfg_t                        cfg,
  input  lhs_tables_t                     tables_init,
  input  lhs_tables_t                     shadow_in,
  input  logic                            commit_pending,
  input  logic                            offer_valid,
  input  lhs_cmd_t                        offer_cmd,
  input  logic [COST_W-1:0]               offer_cost,
  input  logic                            offer_reserved,
  input  logic                            reserve_valid,
  input  logic [COST_W-1:0]               reserve_cost,
  input  logic [NUM_SESS-1:0]             rate_ready,
  input  logic [NUM_SESS-1:0]             iso_ready,
  input  logic [NUM_SESS-1:0]             loaded,
  input  logic [NUM_SESS-1:0]             rate_done,
  input  rate_msg_t [NUM_SESS-1:0]        rate_done_msg,
  input  logic [NUM_SESS-1:0]             stall,
  input  logic [NUM_SESS-1:0][SEQ_W-1:0]  stall_epoch,
  input  logic [NUM_SESS-1:0]             sess_end,
  input  logic                            window_start
);

  localparam int unsigned RAMP_HOLD = RAMP_WINDOW + RAMP_MARGIN;

  lhs_tables_t                     tables;
  lhs_tables_t                     shadow;
  lhs_cfg_t                        cfg_reduced;
  logic [LEVEL_W-1:0]              pwr_level;
  logic                            pwr_ack;
  logic                            commit_apply;
  logic                            offer_take;
  logic [TOTAL_W-1:0]              room;
  logic [BUDGET_W-1:0]             budget_in_force;
  logic                            admit;
  logic [PART_W-1:0]               admit_part;
  lhs_cmd_t                        admit_cmd;
  logic [NUM_SESS-1:0]             rate_req;
  rate_msg_t [NUM_SESS-1:0]        rate_msg;
  lhs_pwr_status_t                 status;
  logic [NUM_SESS-1:0][COST_W-1:0] held;

  lhs_pwr #(
    .NUM_SESS    (NUM_SESS),
    .RAMP_CYCLES (RAMP_WINDOW),
    .RAMP_MARGIN (RAMP_MARGIN),
    .RAMP_SLOT   (RAMP_SLOT)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .pwr_req_i         (pwr_req),
    .pwr_level_i       (pwr_level),
    .pwr_ack_o         (pwr_ack),
    .cfg_i             (cfg_reduced),
    .tables_i          (tables),
    .shadow_i          (shadow),
    .commit_pending_i  (commit_pending),
    .commit_apply_o    (commit_apply),
    .offer_valid_i     (offer_valid),
    .offer_cmd_i       (offer_cmd),
    .offer_cost_i      (offer_cost),
    .offer_reserved_i  (offer_reserved),
    .offer_take_o      (offer_take),
    .reserve_valid_i   (reserve_valid),
    .reserve_cost_i    (reserve_cost),
    .room_o            (room),
    .budget_in_force_o (budget_in_force),
    .admit_o           (admit),
    .admit_part_o      (admit_part),
    .admit_cmd_o       (admit_cmd),
    .rate_req_o        (rate_req),
    .rate_msg_o        (rate_msg),
    .rate_ready_i      (rate_ready),
    .iso_ready_i       (iso_ready),
    .loaded_i          (loaded),
    .rate_done_i       (rate_done),
    .rate_done_msg_i   (rate_done_msg),
    .stall_i           (stall),
    .stall_epoch_i     (stall_epoch),
    .end_i             (sess_end),
    .pwr_status_o      (status),
    .held_tokens_o     (held)
  );

  // The checker follows the ramp over the whole hold, as the bind does
  lhs_pwr_props #(
    .NUM_SESS    (NUM_SESS),
    .RAMP_WINDOW (RAMP_HOLD)
  ) u_props (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .pwr_level_i       (pwr_level),
    .pwr_ack_o         (pwr_ack),
    .tables_i          (tables),
    .commit_apply_o    (commit_apply),
    .budget_in_force_o (budget_in_force),
    .admit_o           (admit),
    .admit_part_o      (admit_part),
    .admit_cmd_o       (admit_cmd),
    .rate_req_o        (rate_req),
    .rate_msg_o        (rate_msg),
    .loaded_i          (loaded),
    .rate_done_i       (rate_done),
    .rate_done_msg_i   (rate_done_msg),
    .stall_i           (stall),
    .end_i             (sess_end),
    .held_tokens_o     (held),
    .window_start_i    (window_start)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Start cost of a command: TOK-3 for a logic command, the memory base cost
  // for a memory command (MBS-8)
  function automatic logic [COST_W-1:0] start_cost(input lhs_tables_t t, input lhs_cmd_t cmd);
    logic [FACTOR_W-1:0]               factor;
    logic [BASE_W+FACTOR_W+RATE_W-1:0] product;
    if (cmd.kind == KIND_MEMORY) begin
      return COST_W'(t.mbase[cmd.part]);
    end
    factor  = (t.factor[cmd.launch][cmd.mode] >= t.factor[LAUNCH_LOC][TOGGLE_PLAIN]) ?
              t.factor[cmd.launch][cmd.mode] : t.factor[LAUNCH_LOC][TOGGLE_PLAIN];
    product = (BASE_W+FACTOR_W+RATE_W)'(t.base[cmd.part]) * factor * RATE_TABLE[DIV_MAX];
    return COST_W'((product + 127) >> 7);
  endfunction

  // Sessions with their start grant sent
  logic [NUM_SESS-1:0] started_q = '0;

  always @(posedge clk) begin
    for (int s = 0; s < NUM_SESS; s++) begin
      if (sess_end[s] || (admit && admit_part == PART_W'(s))) begin
        started_q[s] <= 1'b0;
      end else if (rate_req[s] && rate_msg[s].start) begin
        started_q[s] <= 1'b1;
      end
    end
  end

  // Cost-table entries of BASE_BITS bits and zero for partitions without a
  // session, budgets and the ramp step of BUDGET_BITS bits, and levels of
  // LEVEL_BITS bits. The reductions are made in the netlist rather than
  // assumed, so the solver carries no free bits for them.
  function automatic lhs_tables_t reduced(input lhs_tables_t t);
    lhs_tables_t r;
    r = t;
    for (int p = 0; p < NUM_PART; p++) begin
      r.base[p]  = (p < NUM_SESS) ? BASE_W'(t.base[p][BASE_BITS-1:0]) : '0;
      r.mbase[p] = (p < NUM_SESS) ? BASE_W'(t.mbase[p][BASE_BITS-1:0]) : '0;
    end
    for (int l = 0; l < NUM_LEVELS; l++) begin
      r.level_budget[l] = (l < 2 ** LEVEL_BITS) ?
                          BUDGET_W'(t.level_budget[l][BUDGET_BITS-1:0]) : '0;
    end
    r.cap       = BUDGET_W'(t.cap[BUDGET_BITS-1:0]);
    r.ramp_step = BUDGET_W'(t.ramp_step[BUDGET_BITS-1:0]);
    return r;
  endfunction

  assign pwr_level = LEVEL_W'(pwr_level_in[LEVEL_BITS-1:0]);

  always_comb begin
    cfg_reduced            = cfg;
    cfg_reduced.wait_bound = WAIT_BOUND_W'(cfg.wait_bound[WAIT_BITS-1:0]);
  end

  localparam int unsigned RESET_CYCLES = 2;

  logic [2:0]         age_q     = '0;
  logic               req_q     = 1'b0;
  logic               ack_q     = 1'b0;
  logic [LEVEL_W-1:0] level_q   = '0;
  logic               apply_q   = 1'b0;
  logic               pending_q = 1'b0;
  lhs_tables_t        tables_q  = '0;

  // The tables in force are free in the first cycle and later change only to
  // the shadow tables, at the edge after a commit
  // The shadow tables are written before the first cycle and then held,
  // unless SHADOW_FREE is set. Writes in traffic are left to the shallower
  // proofs, because they double the solver time of each step.
  lhs_tables_t shadow_q = '0;

  assign shadow = (SHADOW_FREE || age_q == 3'd0) ? reduced(shadow_in) : shadow_q;
  assign tables = (age_q == 3'd0) ? reduced(tables_init) : tables_q;

  always @(posedge clk) begin
    if (age_q != 3'(RESET_CYCLES)) begin
      age_q <= age_q + 3'd1;
    end
    req_q     <= pwr_req;
    ack_q     <= pwr_ack;
    level_q   <= pwr_level;
    apply_q   <= commit_apply;
    pending_q <= commit_pending;
    tables_q  <= commit_apply ? shadow : tables;
    shadow_q  <= shadow;

    // Reset in the first two cycles only, to flush the request synchronizer
    if (age_q != 3'(RESET_CYCLES)) begin
      assume (!rst_n);
      assume (!pwr_req);
    end else begin
      assume (rst_n);
    end

    // Power controller handshake (section 8.2)
    if (age_q != 3'd0) begin
      assume (!(pwr_req && !ack_q) || (pwr_level == level_q));
      assume (!(pwr_req && !req_q) || !ack_q);
      assume (!(!pwr_req && req_q) || ack_q);
    end

    // A pending commit stays pending until it is applied
    if (age_q != 3'd0) begin
      assume (!(pending_q && !apply_q) || commit_pending);
    end

    assume (!offer_valid || (offer_cost == start_cost(tables, offer_cmd)));

    // Loads and stalls come only from an engine that shifts (TOK-21, PAR-22)
    assume (((loaded | stall) & ~started_q) == '0);

    assume (offer_cmd.part < PART_W'(NUM_SESS));
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  localparam logic [2:0] RATE_THROTTLE = 3'd3;
  localparam logic [2:0] RATE_PAUSE = 3'd4;

  // A confirmation that the session table applies: the newest outstanding
  // rate change, not overridden by an admission, a stall or an end
  logic [NUM_SESS-1:0] applied;
  logic [NUM_SESS-1:0] throttle_done;
  logic [NUM_SESS-1:0] pause_done;
  logic [TOTAL_W-1:0]  held_total;
  logic                cut_over;
  logic                ack_rise;

  always_comb begin
    held_total = '0;
    for (int s = 0; s < NUM_SESS; s++) begin
      applied[s]       = u_dut.u_sess.live_q[s] && u_dut.u_sess.outstanding_q[s] &&
                         rate_done[s] && (rate_done_msg[s].seq == u_dut.u_sess.seq_q[s]) &&
                         !rate_done_msg[s].no_effect && !u_dut.admit_hot[s] && !stall[s] &&
                         !sess_end[s];
      throttle_done[s] = applied[s] && (3'(u_dut.u_sess.kind_q[s]) == RATE_THROTTLE);
      pause_done[s]    = applied[s] && (3'(u_dut.u_sess.kind_q[s]) == RATE_PAUSE);
      held_total       = held_total + TOTAL_W'(held[s]);
    end
  end

  // The held total is over the cut budget, so the cut cannot be answered yet
  assign cut_over = status.cut_active && (held_total > TOTAL_W'(budget_in_force));
  assign ack_rise = pwr_ack && !ack_q;

  // Cuts answered once a confirmation alone has brought the held total within
  // the cut budget. A stall or an end anywhere in the request voids the case,
  // because either also returns tokens.
  logic quiet_q         = 1'b1;
  logic throttle_last_q = 1'b0;
  logic pause_last_q    = 1'b0;
  logic throttle_fit_q  = 1'b0;
  logic pause_fit_q     = 1'b0;
  logic cut_fits;

  assign cut_fits = status.cut_active && (held_total <= TOTAL_W'(budget_in_force));

  always @(posedge clk) begin
    throttle_last_q <= cut_over && (throttle_done != '0) && (pause_done == '0);
    pause_last_q    <= cut_over && (pause_done != '0) && (throttle_done == '0);
    if (!pwr_req) begin
      quiet_q        <= 1'b1;
      throttle_fit_q <= 1'b0;
      pause_fit_q    <= 1'b0;
    end else begin
      if (stall != '0 || sess_end != '0) begin
        quiet_q <= 1'b0;
      end
      if (throttle_last_q && cut_fits) begin
        throttle_fit_q <= 1'b1;
      end
      if (pause_last_q && cut_fits) begin
        pause_fit_q <= 1'b1;
      end
    end
  end

  // First ramp draw and the step in force when it was made
  localparam int unsigned SINCE_W = $clog2(RAMP_HOLD + 1);

  logic [COST_W-1:0]   first_draw_q = '0;
  logic [BUDGET_W-1:0] first_step_q = '0;
  logic [SINCE_W-1:0]  since_q      = '0;
  logic                drawn_q      = 1'b0;
  logic [COST_W-1:0]   draw;

  assign draw = u_dut.draw_amount;

  always @(posedge clk) begin
    if (!rst_n) begin
      drawn_q <= 1'b0;
    end else if (!drawn_q && draw != '0) begin
      drawn_q      <= 1'b1;
      first_draw_q <= draw;
      first_step_q <= tables.ramp_step;
      since_q      <= SINCE_W'(1);
    end else if (drawn_q && since_q != SINCE_W'(RAMP_HOLD)) begin
      since_q <= since_q + SINCE_W'(1);
    end
  end

  // The second draw would not fit in one window with the first, so it is
  // granted only once the first has been returned
  always @(posedge clk) begin
    if (rst_n) begin
      c_throttle_confirmed: cover (throttle_done != '0);
      c_pause_confirmed: cover (pause_done != '0);
      c_cut_waits_throttle: cover (ack_rise && quiet_q && throttle_fit_q);
      c_cut_waits_pause: cover (ack_rise && quiet_q && pause_fit_q);
      c_second_window: cover (drawn_q && draw != '0 && since_q == SINCE_W'(RAMP_HOLD) &&
                              tables.ramp_step == first_step_q &&
                              TOTAL_W'(first_draw_q) + TOTAL_W'(draw) > TOTAL_W'(first_step_q));
    end
  end

endmodule
