// =============================================================================
// lhs_eng_record.sv
// Engine stall, throttle and cycle counters and records
// =============================================================================

`include "lhs_assert.svh"

module lhs_eng_record
  import lhs_pkg::*;
#(
  parameter int unsigned PART = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // Session events from the sequencer
  input logic  start_i,
  input logic  grant_i,
  input logic  end_i,
  input logic  abort_i,
  input logic  arm_i,
  input logic  arm_blocked_i,
  input logic  arm_paused_i,
  input logic  self_paused_i,
  input rate_t rate_req_i,
  input logic  apply_i,
  input rate_t rate_in_force_i,

  // Stall at a pattern boundary
  output logic self_pause_o,
  output logic stalled_o,

  // Logic session results
  input logic                 flush_run_i,
  input logic                 flush_pass_i,
  input logic [          7:0] flush_chain_i,
  input logic                 fail_i,
  input logic [PATTERN_W-1:0] fail_window_i,
  input logic [PATTERN_W-1:0] windows_i,
  input logic [PATTERN_W-1:0] patterns_i,
  input logic [   MISR_W-1:0] misr_i,
  input logic [    TAG_W-1:0] tag_i,

  // Records
  output lhs_record_t        record_o,
  output logic        [63:0] mem_beat_o
);

  localparam int unsigned COUNT16_W = 16;
  localparam int unsigned CYCLES_W = 32;
  localparam int unsigned TIMER_W = 5;

  logic                 stall_active_q;
  logic [  TIMER_W-1:0] stall_timer_q;
  logic [COUNT16_W-1:0] stalls_q;
  logic [COUNT16_W-1:0] throttles_q;
  logic [ CYCLES_W-1:0] cycles_q;
  logic                 cycles_run_q;
  logic                 cycles_low_max_q;
  logic                 cycles_max;
  logic                 rate_lowered;

  // ===========================================================================
  // Stall at a pattern boundary
  // ===========================================================================

  // A raise taken during the stall can lower d below the time already
  // stalled, so the bound is a threshold and not a single timer value
  assign self_pause_o = arm_i && !arm_paused_i && arm_blocked_i && stall_active_q
                     && (stall_timer_q >= TIMER_W'(rate_req_i.div));

  // ===========================================================================
  // Counters
  // ===========================================================================

  assign rate_lowered = (rate_req_i.pause && !rate_in_force_i.pause)
                     || (!rate_req_i.pause && !rate_in_force_i.pause
                         && (rate_req_i.div > rate_in_force_i.div));

  assign cycles_max = cycles_low_max_q && (cycles_q[CYCLES_W-1:CYCLES_W/2] == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_active_q   <= 1'b0;
      stall_timer_q    <= '0;
      stalls_q         <= '0;
      throttles_q      <= '0;
      cycles_q         <= '0;
      cycles_low_max_q <= 1'b0;
      cycles_run_q     <= 1'b0;
    end else if (start_i) begin
      stall_active_q   <= 1'b0;
      stall_timer_q    <= '0;
      stalls_q         <= '0;
      throttles_q      <= '0;
      cycles_q         <= '0;
      cycles_low_max_q <= 1'b0;
      cycles_run_q     <= 1'b0;
    end else begin
      // One stall per blocked boundary: a pause keeps it and its time, so a
      // resume that finds the data still missing pauses again at once
      if (!arm_i || !arm_blocked_i) begin
        stall_active_q <= 1'b0;
        stall_timer_q  <= '0;
      end else if (arm_paused_i) begin
        stall_timer_q <= stall_timer_q;
      end else if (!stall_active_q) begin
        stall_active_q <= 1'b1;
        stall_timer_q  <= '0;
        if (stalls_q != '1) begin
          stalls_q <= stalls_q + 1'b1;
        end
      end else if (stall_timer_q != '1) begin
        stall_timer_q <= stall_timer_q + 1'b1;
      end

      if (apply_i && cycles_run_q && !self_paused_i && rate_lowered && (throttles_q != '1)) begin
        throttles_q <= throttles_q + 1'b1;
      end

      if (grant_i) begin
        cycles_run_q <= 1'b1;
      end else if (end_i || abort_i) begin
        cycles_run_q <= 1'b0;
      end
      // The count saturates. The carry into the upper half and the
      // saturation test come from a registered flag for a full lower half,
      // so no 32-bit carry chain is left in one cycle.
      if (cycles_run_q && !cycles_max) begin
        cycles_q[CYCLES_W/2-1:0] <= cycles_q[CYCLES_W/2-1:0] + 1'b1;
        cycles_low_max_q         <= &cycles_q[CYCLES_W/2-1:1] && !cycles_q[0];
        if (cycles_low_max_q) begin
          cycles_q[CYCLES_W-1:CYCLES_W/2] <= cycles_q[CYCLES_W-1:CYCLES_W/2] + 1'b1;
        end
      end
    end
  end

  assign stalled_o = stall_active_q;

  // ===========================================================================
  // Records
  // ===========================================================================

  // The flush check holds its result until the next flush starts, so a
  // session that runs none takes chain 0 instead of an earlier session's
  always_comb begin
    record_o             = '0;
    record_o.signature   = misr_i;
    record_o.flush_chain = flush_run_i ? flush_chain_i : '0;
    record_o.windows     = windows_i;
    record_o.fail_window = fail_window_i;
    record_o.stalls      = stalls_q;
    record_o.throttles   = throttles_q;
    record_o.cycles      = cycles_q;
    record_o.patterns    = patterns_i;
    record_o.flush_run   = flush_run_i;
    record_o.flush_pass  = flush_run_i && flush_pass_i;
    record_o.pass        = !fail_i && (!flush_run_i || flush_pass_i);
    record_o.tag         = tag_i;
    record_o.status      = record_o.pass ? STATUS_PASS : STATUS_FAIL;
    record_o.part        = PART_W'(PART);
  end

  // Beat 1 of a memory session record. A memory session never stalls.
  assign mem_beat_o = {COUNT16_W'(0), throttles_q, cycles_q};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `LHS_ASSERT(a_cycles_low_max, cycles_low_max_q == (cycles_q[CYCLES_W/2-1:0] == '1), clk_i, rst_ni)
  `LHS_ASSERT(a_stall_at_boundary, stall_active_q |-> $past(arm_i), clk_i, rst_ni)
  `LHS_ASSERT(a_flush_chain_failed,
              !record_o.flush_run || record_o.flush_pass |-> record_o.flush_chain == '0, clk_i,
              rst_ni)

endmodule
