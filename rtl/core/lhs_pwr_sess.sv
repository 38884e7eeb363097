// =============================================================================
// lhs_pwr_sess.sv
// Token manager session state, requests and rate messages
// =============================================================================

`include "lhs_assert.svh"

module lhs_pwr_sess
  import lhs_pkg::*;
#(
  parameter int unsigned NUM_SESS = NUM_PART
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [WAIT_BOUND_W-1:0] wait_bound_i,

  // Prices under the tables in force and under the shadow tables
  input lhs_pwr_prices_t [NUM_SESS-1:0] prices_i,
  input logic            [NUM_SESS-1:0] slow_valid_i,
  input logic            [NUM_SESS-1:0] rate_valid_i,
  input logic            [NUM_SESS-1:0] price_write_i,
  input lhs_pwr_prices_t [NUM_SESS-1:0] shadow_prices_i,
  input logic                           commit_apply_i,

  // Headroom and ramp allowance of this cycle
  input logic signed [TOTAL_W+1:0] room_i,
  input logic                      room_busy_i,
  input logic signed [ COST_W+1:0] allow_i,
  input logic                      allow_busy_i,

  // Requests and grants
  output logic         [NUM_SESS-1:0]             start_req_o,
  output logic         [NUM_SESS-1:0]             raise_req_o,
  output logic         [NUM_SESS-1:0][COST_W-1:0] raise_amount_o,
  input  logic         [NUM_SESS-1:0]             grant_start_i,
  input  logic         [NUM_SESS-1:0]             grant_raise_i,
  input  logic         [NUM_SESS-1:0]             admit_i,
  input  sess_kind_e                              admit_kind_i,
  input  toggle_mode_e                            admit_mode_i,
  input  launch_e                                 admit_launch_i,
  input  logic         [   DIV_W-1:0]             admit_target_i,
  input  logic         [  COST_W-1:0]             admit_cost_i,

  // Solver decisions
  input logic                solve_current_i,
  input logic [NUM_SESS-1:0] solve_throttle_i,
  input logic [NUM_SESS-1:0] solve_pause_i,

  // Session table
  output logic      [NUM_SESS-1:0]            rate_req_o,
  output rate_msg_t [NUM_SESS-1:0]            rate_msg_o,
  input  logic      [NUM_SESS-1:0]            rate_ready_i,
  input  logic      [NUM_SESS-1:0]            iso_ready_i,
  input  logic      [NUM_SESS-1:0]            loaded_i,
  input  logic      [NUM_SESS-1:0]            rate_done_i,
  input  rate_msg_t [NUM_SESS-1:0]            rate_done_msg_i,
  input  logic      [NUM_SESS-1:0]            stall_i,
  input  logic      [NUM_SESS-1:0][SEQ_W-1:0] stall_epoch_i,
  input  logic      [NUM_SESS-1:0]            end_i,

  // State
  output logic         [NUM_SESS-1:0]               live_o,
  output logic         [NUM_SESS-1:0]               started_o,
  output logic         [NUM_SESS-1:0]               confirmed_o,
  output logic         [NUM_SESS-1:0]               paused_o,
  output logic         [NUM_SESS-1:0]               outstanding_o,
  output logic         [NUM_SESS-1:0]               waited_o,
  output sess_kind_e   [NUM_SESS-1:0]               sess_kind_o,
  output toggle_mode_e [NUM_SESS-1:0]               mode_o,
  output launch_e      [NUM_SESS-1:0]               launch_o,
  output logic         [NUM_SESS-1:0]               loaded_o,
  output logic         [NUM_SESS-1:0][   DIV_W-1:0] div_o,
  output logic         [NUM_SESS-1:0][  COST_W-1:0] held_o,
  output logic         [NUM_SESS-1:0][NUM_SESS-1:0] older_o
);

  localparam logic [DIV_W-1:0] DIV_SLOW = DIV_W'(DIV_MAX);
  localparam logic [DIV_W-1:0] DIV_FAST = DIV_W'(DIV_MIN);

  typedef enum logic [2:0] {
    KIND_START    = 3'd0,
    KIND_RESUME   = 3'd1,
    KIND_RAISE    = 3'd2,
    KIND_THROTTLE = 3'd3,
    KIND_PAUSE    = 3'd4
  } rate_kind_e;

  // ===========================================================================
  // State
  // ===========================================================================

  logic [NUM_SESS-1:0] live_d, live_q;
  logic [NUM_SESS-1:0] started_d, started_q;
  logic [NUM_SESS-1:0] confirmed_d, confirmed_q;
  logic [NUM_SESS-1:0] iso_seen_d, iso_seen_q;
  logic [NUM_SESS-1:0] paused_d, paused_q;
  logic [NUM_SESS-1:0] loaded_d, loaded_q;
  logic [NUM_SESS-1:0] reprice_d, reprice_q;
  logic [NUM_SESS-1:0] outstanding_d, outstanding_q;
  logic [NUM_SESS-1:0] waited_d, waited_q;
  rate_kind_e [NUM_SESS-1:0] kind_d, kind_q;
  logic [NUM_SESS-1:0][SEQ_W-1:0] seq_d, seq_q;
  logic [NUM_SESS-1:0][SEQ_W-1:0] epoch_d, epoch_q;
  sess_kind_e [NUM_SESS-1:0] sess_kind_d, sess_kind_q;
  toggle_mode_e [NUM_SESS-1:0] mode_d, mode_q;
  launch_e [NUM_SESS-1:0] launch_d, launch_q;
  logic [NUM_SESS-1:0][DIV_W-1:0] target_d, target_q;
  logic [NUM_SESS-1:0][DIV_W-1:0] div_d, div_q;
  logic [NUM_SESS-1:0][COST_W-1:0] held_d, held_q;
  logic [NUM_SESS-1:0][WAIT_BOUND_W-1:0] pause_wait_d, pause_wait_q;
  logic [NUM_SESS-1:0][NUM_SESS-1:0] older_d, older_q;

  // ===========================================================================
  // Requests
  // ===========================================================================

  logic [NUM_SESS-1:0]             start_req;
  logic [NUM_SESS-1:0]             resume_req;
  logic [NUM_SESS-1:0]             rebook_req;
  logic [NUM_SESS-1:0]             raise_req;
  logic [NUM_SESS-1:0][COST_W-1:0] raise_amount;
  logic [NUM_SESS-1:0][COST_W-1:0] raise_amount_q;
  logic [NUM_SESS-1:0]             raise_fresh;
  logic [NUM_SESS-1:0][COST_W-1:0] held_last_q;
  logic [NUM_SESS-1:0]             price_written_q;
  logic [NUM_SESS-1:0][COST_W-1:0] raise_held;
  logic [NUM_SESS-1:0][COST_W-1:0] now_held;
  logic [NUM_SESS-1:0][COST_W-1:0] slow_held;

  // Headroom and allowance go negative rather than saturate, which keeps a
  // clamp and its fan-out off the grant path
  function automatic logic fits(input logic [COST_W-1:0] amount,
                                input logic signed [TOTAL_W+1:0] free, input logic busy);
    return !busy && ($signed({2'b00, TOTAL_W'(amount)}) <= free);
  endfunction

  function automatic logic ramp_fits(input logic [COST_W-1:0] amount,
                                     input logic signed [COST_W+1:0] allow, input logic busy);
    return !busy && ($signed({2'b00, amount}) <= allow);
  endfunction

  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      logic [COST_W-1:0] next;
      logic [COST_W-1:0] slow;
      next = prices_i[s].next;
      slow = prices_i[s].slow;

      raise_amount[s] = (next > held_q[s]) ? next - held_q[s] : '0;
      raise_held[s] = (next > held_q[s]) ? next : held_q[s];
      now_held[s] = (prices_i[s].now < held_q[s]) ? prices_i[s].now : held_q[s];
      slow_held[s] = (slow < held_q[s]) ? slow : held_q[s];

      start_req[s]  = live_q[s] && !started_q[s] && !paused_q[s] && iso_seen_q[s] &&
                      rate_ready_i[s] && ramp_fits(held_q[s], allow_i, allow_busy_i);
      resume_req[s] = live_q[s] && started_q[s] && paused_q[s] && !outstanding_q[s] &&
                      rate_ready_i[s] && slow_valid_i[s] && ramp_fits(
          slow, allow_i, allow_busy_i) && fits(slow, room_i, room_busy_i);
      rebook_req[s] = live_q[s] && !started_q[s] && paused_q[s] && slow_valid_i[s] &&
          fits(slow, room_i, room_busy_i);
      raise_req[s]  = live_q[s] && started_q[s] && confirmed_q[s] && !paused_q[s] &&
                      !outstanding_q[s] && !reprice_q[s] && rate_valid_i[s] &&
                      (div_q[s] > target_q[s]) && rate_ready_i[s] &&
                      raise_fresh[s] && ramp_fits(raise_amount_q[s], allow_i, allow_busy_i) &&
          fits(raise_amount_q[s], room_i, room_busy_i);
    end
  end

  assign start_req_o    = start_req | resume_req | rebook_req;
  assign raise_req_o    = raise_req;
  assign raise_amount_o = raise_amount_q;

  // The raise amount is computed a cycle ahead. It is used only while the
  // holding and the next price are the ones it was computed from. The
  // holding is compared with its copy of the cycle before rather than with
  // held_d, which keeps the grant decision off this path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raise_amount_q  <= '0;
      held_last_q     <= '0;
      price_written_q <= '0;
    end else begin
      raise_amount_q  <= raise_amount;
      held_last_q     <= held_q;
      price_written_q <= price_write_i;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      raise_fresh[s] = (held_q[s] == held_last_q[s]) && !price_written_q[s];
    end
  end

  // ===========================================================================
  // Throttles and pauses from the solver
  // ===========================================================================

  logic [NUM_SESS-1:0] send_throttle;
  logic [NUM_SESS-1:0] send_pause;
  logic [NUM_SESS-1:0] release_early;

  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      logic slowing;
      slowing = outstanding_q[s] && (kind_q[s] == KIND_THROTTLE || kind_q[s] == KIND_PAUSE);

      send_pause[s]    = solve_current_i && solve_pause_i[s] && live_q[s] && started_q[s] &&
                         !paused_q[s] && rate_ready_i[s] &&
                         !(outstanding_q[s] && kind_q[s] == KIND_PAUSE);
      send_throttle[s] = solve_current_i && solve_throttle_i[s] && !solve_pause_i[s] &&
                         live_q[s] && started_q[s] && !paused_q[s] && (div_q[s] != DIV_SLOW) &&
                         rate_ready_i[s] && !slowing;
      release_early[s] = solve_current_i && solve_pause_i[s] && live_q[s] && !started_q[s] &&
                         !paused_q[s];
    end
  end

  // ===========================================================================
  // Session updates
  // ===========================================================================

  always_comb begin
    for (int s = 0; s < NUM_SESS; s++) begin
      rate_msg_t msg;
      logic      send;
      logic      counted;

      live_d[s] = live_q[s];
      started_d[s] = started_q[s];
      confirmed_d[s] = confirmed_q[s];
      iso_seen_d[s] = iso_seen_q[s];
      paused_d[s] = paused_q[s];
      loaded_d[s] = loaded_q[s];
      reprice_d[s] = reprice_q[s];
      outstanding_d[s] = outstanding_q[s];
      kind_d[s] = kind_q[s];
      seq_d[s] = seq_q[s];
      epoch_d[s] = epoch_q[s];
      sess_kind_d[s] = sess_kind_q[s];
      mode_d[s] = mode_q[s];
      launch_d[s] = launch_q[s];
      target_d[s] = target_q[s];
      div_d[s] = div_q[s];
      held_d[s] = held_q[s];

      // An admission finds the partition idle, so the pause count needs no
      // grant and stays off the grant path
      pause_wait_d[s]  = !(live_q[s] && paused_q[s]) ? '0 :
                         waited_q[s] ? pause_wait_q[s] : pause_wait_q[s] + WAIT_BOUND_W'(1);

      // Outgoing message
      msg = '0;
      msg.seq = seq_q[s] + SEQ_W'(1);
      msg.epoch = epoch_q[s];
      msg.rate.div = DIV_SLOW;
      send = 1'b0;

      counted = rate_done_i[s] && outstanding_q[s] && (rate_done_msg_i[s].seq == seq_q[s]);

      if (admit_i[s]) begin
        live_d[s] = 1'b1;
        started_d[s] = 1'b0;
        confirmed_d[s] = 1'b0;
        iso_seen_d[s] = 1'b0;
        paused_d[s] = 1'b0;
        loaded_d[s] = 1'b0;
        reprice_d[s] = 1'b0;
        outstanding_d[s] = 1'b0;
        kind_d[s] = KIND_START;
        seq_d[s] = '1;
        epoch_d[s] = '0;
        sess_kind_d[s] = admit_kind_i;
        mode_d[s] = admit_mode_i;
        launch_d[s] = (admit_kind_i == KIND_MEMORY) ? LAUNCH_LOC : admit_launch_i;
        target_d[s]      = (admit_target_i < DIV_FAST) ? DIV_FAST :
                           (admit_target_i > DIV_SLOW) ? DIV_SLOW : admit_target_i;
        div_d[s] = DIV_SLOW;
        held_d[s] = admit_cost_i;
      end else if (live_q[s]) begin
        // Repricing keys on the pause state rather than the holding, because
        // a session admitted at a start cost of 0 holds nothing
        if (commit_apply_i && !paused_q[s]) begin
          held_d[s] = shadow_prices_i[s].now;
        end

        // Confirmation of the newest rate change
        if (counted) begin
          if (!rate_done_msg_i[s].no_effect) begin
            outstanding_d[s] = 1'b0;
            confirmed_d[s]   = 1'b1;
            unique case (kind_q[s])
              KIND_THROTTLE: begin
                div_d[s] = DIV_SLOW;
                if (slow_valid_i[s] && !commit_apply_i) begin
                  held_d[s] = slow_held[s];
                end else begin
                  reprice_d[s] = 1'b1;
                end
              end
              KIND_PAUSE: begin
                paused_d[s] = 1'b1;
                held_d[s]   = '0;
                div_d[s]    = DIV_SLOW;
              end
              KIND_START, KIND_RESUME, KIND_RAISE: begin
              end
              default: begin
              end
            endcase
          end
        end

        if (loaded_i[s]) begin
          loaded_d[s]  = 1'b1;
          reprice_d[s] = 1'b1;
        end

        // Lower the holding to the price at the covered divider
        if (reprice_q[s] && rate_valid_i[s] && !commit_apply_i && !loaded_i[s] && !counted) begin
          reprice_d[s] = 1'b0;
          held_d[s]    = now_held[s];
        end

        if (iso_ready_i[s]) begin
          iso_seen_d[s] = 1'b1;
        end

        // Grants
        if (grant_start_i[s]) begin
          if (!started_q[s] && !paused_q[s]) begin
            started_d[s] = 1'b1;
            msg.start    = 1'b1;
            send         = 1'b1;
            kind_d[s]    = KIND_START;
          end else if (!started_q[s]) begin
            paused_d[s] = 1'b0;
            held_d[s]   = prices_i[s].slow;
          end else begin
            paused_d[s] = 1'b0;
            held_d[s]   = prices_i[s].slow;
            div_d[s]    = DIV_SLOW;
            send        = 1'b1;
            kind_d[s]   = KIND_RESUME;
          end
        end
        if (grant_raise_i[s]) begin
          div_d[s]     = div_q[s] - DIV_W'(1);
          msg.rate.div = div_q[s] - DIV_W'(1);
          send         = 1'b1;
          kind_d[s]    = KIND_RAISE;
          held_d[s]    = raise_held[s];
        end

        // Cuts and reservations
        if (send_pause[s]) begin
          msg.rate.pause = 1'b1;
          send           = 1'b1;
          kind_d[s]      = KIND_PAUSE;
        end else if (send_throttle[s]) begin
          send      = 1'b1;
          kind_d[s] = KIND_THROTTLE;
        end
        if (release_early[s]) begin
          paused_d[s] = 1'b1;
          held_d[s]   = '0;
        end

        if (send) begin
          seq_d[s]         = msg.seq;
          outstanding_d[s] = 1'b1;
        end

        // A stall releases every token at once
        if (stall_i[s]) begin
          paused_d[s]      = 1'b1;
          held_d[s]        = '0;
          div_d[s]         = DIV_SLOW;
          epoch_d[s]       = stall_epoch_i[s];
          outstanding_d[s] = 1'b0;
          reprice_d[s]     = 1'b0;
        end

      end

      if (end_i[s]) begin
        live_d[s]        = 1'b0;
        started_d[s]     = 1'b0;
        confirmed_d[s]   = 1'b0;
        paused_d[s]      = 1'b0;
        outstanding_d[s] = 1'b0;
        reprice_d[s]     = 1'b0;
        held_d[s]        = '0;
        div_d[s]         = DIV_SLOW;
      end

      waited_d[s]   = paused_d[s] && (pause_wait_d[s] >= wait_bound_i);
      rate_req_o[s] = send && !end_i[s];
      rate_msg_o[s] = msg;
    end
  end

  // Admission order
  always_comb begin
    older_d = older_q;
    for (int s = 0; s < NUM_SESS; s++) begin
      if (admit_i[s]) begin
        for (int j = 0; j < NUM_SESS; j++) begin
          older_d[j][s] = (j != s);
          older_d[s][j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= '0;
      started_q     <= '0;
      confirmed_q   <= '0;
      iso_seen_q    <= '0;
      paused_q      <= '0;
      loaded_q      <= '0;
      reprice_q     <= '0;
      outstanding_q <= '0;
      waited_q      <= '0;
      kind_q        <= {NUM_SESS{KIND_START}};
      seq_q         <= '0;
      epoch_q       <= '0;
      sess_kind_q   <= {NUM_SESS{KIND_LOGIC}};
      mode_q        <= {NUM_SESS{TOGGLE_PLAIN}};
      launch_q      <= {NUM_SESS{LAUNCH_LOC}};
      target_q      <= '0;
      div_q         <= {NUM_SESS{DIV_SLOW}};
      held_q        <= '0;
      pause_wait_q  <= '0;
      older_q       <= '0;
    end else begin
      live_q        <= live_d;
      started_q     <= started_d;
      confirmed_q   <= confirmed_d;
      iso_seen_q    <= iso_seen_d;
      paused_q      <= paused_d;
      loaded_q      <= loaded_d;
      reprice_q     <= reprice_d;
      outstanding_q <= outstanding_d;
      waited_q      <= waited_d;
      kind_q        <= kind_d;
      seq_q         <= seq_d;
      epoch_q       <= epoch_d;
      sess_kind_q   <= sess_kind_d;
      mode_q        <= mode_d;
      launch_q      <= launch_d;
      target_q      <= target_d;
      div_q         <= div_d;
      held_q        <= held_d;
      pause_wait_q  <= pause_wait_d;
      older_q       <= older_d;
    end
  end

  assign live_o        = live_q;
  assign started_o     = started_q;
  assign confirmed_o   = confirmed_q;
  assign paused_o      = paused_q;
  assign outstanding_o = outstanding_q;
  assign waited_o      = waited_q;
  assign sess_kind_o   = sess_kind_q;
  assign mode_o        = mode_q;
  assign launch_o      = launch_q;
  assign loaded_o      = loaded_q;
  assign div_o         = div_q;
  assign held_o        = held_q;
  assign older_o       = older_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar s = 0; s < NUM_SESS; s++) begin : g_assert
    `LHS_ASSERT_I(a_raise_amount_exact, !raise_req[s] || raise_amount_q[s] == raise_amount[s],
                  clk_i, rst_ni)
  end

  // Commit repricing
  for (genvar s = 0; s < NUM_SESS; s++) begin : g_assert_commit
    `LHS_ASSERT_I(a_commit_repriced,
                  !(commit_apply_i && live_q[s] && !paused_d[s] && !end_i[s] && !grant_start_i[s] &&
                    !grant_raise_i[s]) || held_d[s] == shadow_prices_i[s].now,
                  clk_i, rst_ni)
  end

  `LHS_ASSERT_I(a_admit_one_hot, (admit_i & (admit_i - 1'b1)) == '0, clk_i, rst_ni)
  `LHS_ASSERT_I(a_admit_idle, (admit_i & live_q) == '0, clk_i, rst_ni)

endmodule
