// =============================================================================
// fv_lhs_pwr.sv
// Formal harness for the token manager
// =============================================================================

module fv_lhs_pwr
  import lhs_pkg::*;
#(
  parameter int unsigned NUM_SESS = 3,
  parameter int unsigned BASE_MAX = 7
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic                            pwr_req,
  input  logic [LEVEL_W-1:0]              pwr_level,
  input  lhs_cfg_t                        cfg,
  input  lhs_tables_t                     tables,
  input  lhs_tables_t                     shadow,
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
    .NUM_SESS (NUM_SESS)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .pwr_req_i         (pwr_req),
    .pwr_level_i       (pwr_level),
    .pwr_ack_o         (pwr_ack),
    .cfg_i             (cfg),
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

  lhs_pwr_props #(
    .NUM_SESS (NUM_SESS)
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
    logic [FACTOR_W-1:0]                  factor;
    logic [BASE_W+FACTOR_W+RATE_W-1:0]    product;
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

  localparam int unsigned RESET_CYCLES = 2;

  logic [2:0]         age_q          = '0;
  logic               req_q          = 1'b0;
  logic               ack_q          = 1'b0;
  logic [LEVEL_W-1:0] level_q        = '0;
  logic               apply_q        = 1'b0;
  logic               pending_q      = 1'b0;
  lhs_tables_t        tables_q       = '0;
  lhs_tables_t        shadow_q       = '0;

  always @(posedge clk) begin
    if (age_q != 3'(RESET_CYCLES)) begin
      age_q <= age_q + 3'd1;
    end
    req_q     <= pwr_req;
    ack_q     <= pwr_ack;
    level_q   <= pwr_level;
    apply_q   <= commit_apply;
    pending_q <= commit_pending;
    tables_q  <= tables;
    shadow_q  <= shadow;

    // Reset for the first two cycles, which flushes the request synchronizer
    // and the acknowledge, as these have no reset. Resets in mid-traffic are
    // left to simulation.
    if (age_q != 3'(RESET_CYCLES)) begin
      assume (!rst_n);
      assume (!pwr_req);
    end else begin
      assume (rst_n);
    end

    // Power controller (section 8.2): the level is held from before the
    // request until the acknowledge is seen, a request is raised only after
    // the acknowledge has fallen and dropped only after it was seen high.
    if (age_q != 3'd0) begin
      assume (!(pwr_req && !ack_q) || (pwr_level == level_q));
      assume (!(pwr_req && !req_q) || !ack_q);
      assume (!(!pwr_req && req_q) || ack_q);
    end

    // Registers: the tables in force change only to the shadow tables at the
    // edge of a commit, and a pending commit stays pending until it is applied
    if (age_q != 3'd0) begin
      assume (tables == (apply_q ? shadow_q : tables_q));
      assume (!(pending_q && !apply_q) || commit_pending);
    end

    // Session selection offers a command of either kind at its start cost
    assume (!offer_valid || (offer_cost == start_cost(tables, offer_cmd)));

    // An engine reports a complete load or a stall only once it shifts, so
    // only after the start grant of its session (TOK-21, PAR-22)
    assume (((loaded | stall) & ~started_q) == '0);

    // Reduced size: NUM_SESS partitions, and cost-table entries of at most
    // BASE_MAX, which keeps the price multipliers small enough for the solver
    assume (offer_cmd.part < PART_W'(NUM_SESS));
    for (int p = 0; p < NUM_PART; p++) begin
      assume (tables.base[p] <= BASE_W'(BASE_MAX));
      assume (shadow.base[p] <= BASE_W'(BASE_MAX));
      assume (tables.mbase[p] <= BASE_W'(BASE_MAX));
      assume (shadow.mbase[p] <= BASE_W'(BASE_MAX));
    end
  end

endmodule
