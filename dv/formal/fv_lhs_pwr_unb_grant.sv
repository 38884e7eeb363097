// =============================================================================
// fv_lhs_pwr_unb_grant.sv
// Unbounded harness for grant selection and the ramp
// =============================================================================

module fv_lhs_pwr_unb_grant
  import lhs_pkg::*;
#(
  parameter int unsigned NUM_SESS    = NUM_PART,
  parameter int unsigned WINDOW      = RAMP_WINDOW,
  parameter int unsigned RAMP_MARGIN = 16
) (
  input logic                              clk,
  input logic                              rst_n,
  input logic                              stop,
  input logic                              reserve,
  input logic                              reserve_session,
  input logic [NUM_SESS-1:0][  PART_W-1:0] rank,
  input logic [NUM_SESS-1:0]               start_req,
  input logic [NUM_SESS-1:0][  COST_W-1:0] start_amount,
  input logic [NUM_SESS-1:0]               raise_req,
  input logic [NUM_SESS-1:0][  COST_W-1:0] raise_amount,
  input logic                              admit_reserved,
  input logic                              admit_other,
  input logic [BUDGET_W-1:0]               ramp_step,
  input logic                              window_start
);

  localparam int unsigned HOLD = WINDOW + RAMP_MARGIN;
  localparam int unsigned SLOT_CYCLES = 8;
  localparam int unsigned SLOTS = HOLD / SLOT_CYCLES;
  localparam int unsigned COUNT_W = $clog2(HOLD + 1);
  localparam int unsigned SUM_W = TOTAL_W + 2;

  // ===========================================================================
  // Units under proof
  // ===========================================================================

  logic        [NUM_SESS-1:0] grant_start;
  logic        [NUM_SESS-1:0] grant_raise;
  logic                       grant_admit;
  logic signed [  COST_W+1:0] ramp_left;
  logic                       ramp_busy;
  logic        [ TOTAL_W-1:0] ramp_spent;
  logic        [  COST_W-1:0] draw_amount;

  // Admission order: session j is older than s when it has the lower rank
  logic        [NUM_SESS-1:0][NUM_SESS-1:0] older;

  always_comb begin
    for (int j = 0; j < NUM_SESS; j++) begin
      for (int s = 0; s < NUM_SESS; s++) begin
        older[j][s] = (rank[j] < rank[s]);
      end
    end
  end

  lhs_pwr_grant #(
    .NUM_SESS(NUM_SESS)
  ) u_grant (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .stop_i           (stop),
    .reserve_i        (reserve),
    .reserve_session_i(reserve_session),
    .older_i          (older),
    .start_i          (start_req),
    .raise_i          (raise_req),
    .admit_reserved_i (admit_reserved),
    .admit_other_i    (admit_other),
    .start_o          (grant_start),
    .raise_o          (grant_raise),
    .admit_o          (grant_admit)
  );

  // Ramp amounts of the grant, combined as lhs_pwr combines them. An
  // admission or a re-booking draws nothing.
  always_comb begin
    draw_amount = '0;
    for (int s = 0; s < NUM_SESS; s++) begin
      draw_amount = draw_amount | (grant_start[s] ? start_amount[s] : '0) |
                    (grant_raise[s] ? raise_amount[s] : '0);
    end
  end

  lhs_pwr_ramp #(
    .WINDOW(WINDOW),
    .MARGIN(RAMP_MARGIN)
  ) u_ramp (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .step_i (ramp_step),
    .draw_i (draw_amount),
    .allow_o(ramp_left),
    .busy_o (ramp_busy),
    .spent_o(ramp_spent)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  function automatic logic ramp_fits(input logic [COST_W-1:0] amount);
    return !ramp_busy && ($signed({2'b00, amount}) <= ramp_left);
  endfunction

  always @(posedge clk) begin
    first_q <= 1'b0;
    if (first_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end

    for (int s = 0; s < NUM_SESS; s++) begin
      // A session requests only what fits the allowance (TOK-19). A
      // re-booking asks for a start grant with no ramp amount.
      assume (!start_req[s] || start_amount[s] == '0 || ramp_fits(start_amount[s]));
      assume (!raise_req[s] || ramp_fits(raise_amount[s]));

      // Sessions are admitted one at a time, so no two share a rank
      for (int j = 0; j < s; j++) begin
        assume (rank[j] != rank[s]);
      end
    end
  end

  // ===========================================================================
  // Grant selection
  // ===========================================================================

  logic [2*NUM_SESS:0] grants;
  logic                start_any;
  logic                raise_any;
  logic                admit_reserved_open;
  logic                admit_other_open;
  logic [NUM_SESS-1:0] start_older;
  logic [NUM_SESS-1:0] raise_older;
  logic [NUM_SESS-1:0] start_first;
  logic [NUM_SESS-1:0] raise_first;

  assign grants              = {grant_start, grant_raise, grant_admit};
  assign start_any           = |start_req;
  assign raise_any           = |raise_req && !reserve;
  assign admit_reserved_open = admit_reserved && !reserve_session;
  assign admit_other_open    = admit_other && !reserve;

  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      start_older[s] = 1'b0;
      raise_older[s] = 1'b0;
      for (int j = 0; j < NUM_SESS; j++) begin
        start_older[s] = start_older[s] | (start_req[j] && older[j][s]);
        raise_older[s] = raise_older[s] | (raise_req[j] && older[j][s]);
      end
    end
  end

  // Oldest request of each class, found by a scan over the ranks
  always_comb begin
    logic              start_found;
    logic              raise_found;
    logic [PART_W-1:0] start_rank;
    logic [PART_W-1:0] raise_rank;
    start_found = 1'b0;
    raise_found = 1'b0;
    start_rank  = '0;
    raise_rank  = '0;
    start_first = '0;
    raise_first = '0;
    for (int s = 0; s < NUM_SESS; s++) begin
      if (start_req[s] && (!start_found || rank[s] < start_rank)) begin
        start_found = 1'b1;
        start_rank  = rank[s];
        start_first = '0;
        start_first[s] = 1'b1;
      end
      if (raise_req[s] && (!raise_found || rank[s] < raise_rank)) begin
        raise_found = 1'b1;
        raise_rank  = rank[s];
        raise_first = '0;
        raise_first[s] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_one_grant: assert ((grants & (grants - 1'b1)) == '0);
      a_none_stopped: assert (!stop || grants == '0);
      a_start_requested: assert ((grant_start & ~start_req) == '0);
      a_raise_requested: assert ((grant_raise & ~raise_req) == '0);
      a_start_oldest: assert ((grant_start & start_older) == '0);
      a_raise_oldest: assert ((grant_raise & raise_older) == '0);
      a_raise_not_reserved: assert (grant_raise == '0 || !reserve);

      // Classes of TOK-17, oldest first within each, and no raise or other
      // admission while a command reserves
      a_start_first: assert (grant_start == (stop ? '0 : start_first));
      a_admit_reserved: assert (!(grant_admit && admit_reserved_open) ||
                                (!stop && !start_any));
      a_raise_third: assert (grant_raise == ((stop || start_any || admit_reserved_open ||
                                              !raise_any) ? '0 : raise_first));
      a_admit_other: assert (!grant_admit || admit_reserved_open ||
                             (admit_other_open && !start_any && !raise_any));
      a_admit_served: assert (grant_admit == (!stop && !start_any && (admit_reserved_open ||
                              (!raise_any && admit_other_open))));

      c_start_contest: cover (grant_start != '0 && start_older != '0);
      c_raise_contest: cover (grant_raise != '0 && raise_older != '0 && admit_other);
      c_admit_reserved: cover (grant_admit && admit_reserved_open && raise_any);
    end
  end

  // ===========================================================================
  // Ramp window
  // ===========================================================================

  // One window of HOLD cycles, from a start that the solver picks, stands for
  // every window. The grant in its first cycle is part of it.
  logic               track_q;
  logic [COUNT_W-1:0] track_count_q;
  logic [  SUM_W-1:0] track_sum_q;
  logic               window_open;
  logic [  SUM_W-1:0] window_sum;

  assign window_open = track_q || window_start;
  assign window_sum  = (track_q ? track_sum_q : '0) + SUM_W'(draw_amount);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q       <= 1'b0;
      track_count_q <= '0;
      track_sum_q   <= '0;
    end else if (window_open) begin
      track_count_q <= track_q ? track_count_q + 1'b1 : COUNT_W'(1);
      track_sum_q   <= window_sum;
      track_q       <= !(track_q && track_count_q == COUNT_W'(HOLD - 1));
    end
  end

  // Ghost copy of the ramp's slots holding only the amounts charged before
  // the window. It follows the ramp while no window is open and leaves out
  // the grants of an open window. Slot i was filled no earlier than
  // 8 i + slot cycle + 2 cycles ago, so it holds grants of the window only
  // once the window is that old, and none are returned before the window
  // ends.
  logic                         closing;
  logic                         copy;
  logic [COST_W-1:0]            before_draw_q;
  logic [COST_W-1:0]            before_current_q;
  logic [ SLOTS-1:0][COST_W-1:0] before_ring_q;
  logic [COST_W-1:0]            source_draw;
  logic [COST_W-1:0]            source_current;
  logic [ SLOTS-1:0][COST_W-1:0] source_ring;
  logic [COST_W-1:0]            source_sum;
  logic [ SUM_W-1:0]            ring_total;
  logic [ SUM_W-1:0]            before_total;

  assign closing        = track_q && 32'(track_count_q) == HOLD - 1;
  assign copy           = !window_open || closing;
  assign source_draw    = copy ? u_ramp.draw_q : before_draw_q;
  assign source_current = copy ? u_ramp.current_q : before_current_q;
  assign source_ring    = copy ? u_ramp.ring_q : before_ring_q;
  assign source_sum     = source_current + source_draw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      before_draw_q    <= '0;
      before_current_q <= '0;
      before_ring_q    <= '0;
    end else begin
      before_draw_q <= copy ? draw_amount : '0;
      if (u_ramp.slot_end) begin
        before_current_q <= '0;
        before_ring_q    <= {source_ring[SLOTS-2:0], source_sum};
      end else begin
        before_current_q <= source_sum;
        before_ring_q    <= source_ring;
      end
    end
  end

  always_comb begin
    ring_total   = SUM_W'(u_ramp.current_q);
    before_total = SUM_W'(before_current_q) + SUM_W'(before_draw_q);
    for (int i = 0; i < SLOTS; i++) begin
      ring_total   = ring_total + SUM_W'(u_ramp.ring_q[i]);
      before_total = before_total + SUM_W'(before_ring_q[i]);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !first_q) begin
      i_spent: assert (ring_total == SUM_W'(u_ramp.spent_q));
      i_spent_bound: assert (32'(u_ramp.spent_q) + 32'(u_ramp.draw_q) < 32'(1 << BUDGET_W));
      i_count: assert (!track_q || (track_count_q != '0 && 32'(track_count_q) < HOLD));
      i_track_bound: assert (!track_q || track_sum_q < SUM_W'(1 << BUDGET_W));
      i_copy: assert (track_q || (before_draw_q == u_ramp.draw_q &&
                                  before_current_q == u_ramp.current_q &&
                                  before_ring_q == u_ramp.ring_q));
      i_window: assert (!track_q || track_sum_q + before_total ==
                        ring_total + SUM_W'(u_ramp.draw_q));
    end
  end

  for (genvar i = 0; i < SLOTS; i++) begin : g_slot
    always @(posedge clk) begin
      if (rst_n && !first_q) begin
        i_age: assert (!track_q || before_ring_q[i] == u_ramp.ring_q[i] ||
                       32'(track_count_q) >= 32'(SLOT_CYCLES * i) +
                       32'(u_ramp.slot_cycle_q) + 32'd2);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // TOK-20 at every grant, against RAMP_STEP in force in its cycle
      a_ramp_window: assert (!(window_open && draw_amount != '0) ||
                             window_sum <= SUM_W'(ramp_step));

      c_window_end: cover (track_q && 32'(track_count_q) == HOLD - 1 && draw_amount != '0 &&
                           track_sum_q != '0);
      c_window_full: cover (window_open && draw_amount != '0 && track_sum_q != '0 &&
                            window_sum == SUM_W'(ramp_step));
    end
  end

endmodule
