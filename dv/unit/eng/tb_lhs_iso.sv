// =============================================================================
// tb_lhs_iso.sv
// Partition sequencer ordering, abort, timeout and reset checks
// =============================================================================

`timescale 1ns / 1ps

`include "lhs_tb_clock.svh"

module tb_lhs_iso;

  import lhs_pkg::*;

  // ===========================================================================
  // Clock, resets and the sequencer under test
  // ===========================================================================

  logic    clk;
  realtime half = 0.833;

  `LHS_TB_CLOCK(clk, half)

  logic                  por_n = 1'b0;
  logic                  eng_rst_n;
  logic                  run_req;
  logic                  abort_req;
  logic                  release_req;
  logic                  quiesce_req;
  logic                  quiesce_ack;
  logic                  clamp;
  logic                  part_reset;
  logic                  scan_en_in;
  logic [NUM_GROUPS-1:0] shift_en_in;
  logic                  capture_full_in;
  logic                  capture_half_in;
  logic                  scan_en;
  logic [NUM_GROUPS-1:0] shift_en;
  logic                  capture_full;
  logic                  capture_half;
  iso_state_e            state;
  logic                  held;
  logic                  timeout;
  logic                  engine_reset;
  logic                  live;
  logic                  ack_seen;

  lhs_iso u_dut (
    .clk_i          (clk),
    .por_ni         (por_n),
    .eng_rst_ni     (eng_rst_n),
    .run_req_i      (run_req),
    .abort_req_i    (abort_req),
    .release_req_i  (release_req),
    .quiesce_req_o  (quiesce_req),
    .quiesce_ack_i  (quiesce_ack),
    .clamp_o        (clamp),
    .part_reset_o   (part_reset),
    .scan_en_i      (scan_en_in),
    .shift_en_i     (shift_en_in),
    .capture_full_i (capture_full_in),
    .capture_half_i (capture_half_in),
    .scan_en_o      (scan_en),
    .shift_en_o     (shift_en),
    .capture_full_o (capture_full),
    .capture_half_o (capture_half),
    .state_o        (state),
    .held_o         (held),
    .timeout_o      (timeout),
    .engine_reset_o (engine_reset),
    .live_o         (live),
    .ack_seen_o     (ack_seen)
  );

  // The enables ask for scan all the time; only the gate decides
  assign scan_en_in      = 1'b1;
  assign shift_en_in     = '1;
  assign capture_full_in = 1'b1;
  assign capture_half_in = 1'b1;

  // ===========================================================================
  // Partition-side monitor
  // ===========================================================================

  int unsigned errors;
  int unsigned checks;

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  task automatic check(input bit cond, input string msg);
    checks++;
    if (!cond) begin
      fail(msg);
    end
  endtask

  // Every cycle: enables only while quiesced, acknowledged, clamped, out of
  // reset; reset only under the clamp; clamp only with the quiesce request.
  logic ack_seen_ref_q1;
  logic ack_seen_ref_q2;

  always_ff @(posedge clk) begin
    ack_seen_ref_q1 <= quiesce_ack;
    ack_seen_ref_q2 <= ack_seen_ref_q1;
  end

  always @(negedge clk) begin
    if (por_n) begin
      if (scan_en || (|shift_en) || capture_full || capture_half) begin
        if (!(clamp && quiesce_req && !part_reset && ack_seen_ref_q2)) begin
          fail($sformatf("enable while not isolated: clamp %0b req %0b reset %0b ack %0b",
                         clamp, quiesce_req, part_reset, ack_seen_ref_q2));
        end
      end
      if (part_reset && !clamp) begin
        fail("partition reset without clamp");
      end
      if (clamp && !quiesce_req) begin
        fail("clamp without quiesce request");
      end
    end
  end

  // ===========================================================================
  // Common tasks
  // ===========================================================================

  task automatic cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drive_idle();
    run_req     <= 1'b0;
    abort_req   <= 1'b0;
    release_req <= 1'b0;
    quiesce_ack <= 1'b0;
    eng_rst_n   <= 1'b1;
  endtask

  task automatic por_cycle();
    drive_idle();
    por_n <= 1'b0;
    cycles(3);
    por_n <= 1'b1;
    cycles(3);
    check(state == ISO_IDLE && !quiesce_req && !clamp && !part_reset, "idle after por");
  endtask

  // Waits for a state with a bound, counting cycles
  task automatic wait_state(input iso_state_e want, input int unsigned bound,
                            output int unsigned took);
    took = 0;
    while (state != want && took < bound) begin
      @(posedge clk);
      #0.1;
      took++;
    end
    check(state == want, $sformatf("state %s not reached in %0d cycles (at %s)",
                                   want.name(), bound, state.name()));
  endtask

  // Normal bring-up with an acknowledge after a few cycles
  task automatic bring_up();
    int unsigned took;
    run_req <= 1'b1;
    wait_state(ISO_QUIESCE, 6, took);
    cycles(4);
    quiesce_ack <= 1'b1;
    wait_state(ISO_READY, 12, took);
  endtask

  // Drives the sequence to a given state
  task automatic reach(input iso_state_e want);
    int unsigned took;
    por_cycle();
    unique case (want)
      ISO_QUIESCE: begin
        run_req <= 1'b1;
        wait_state(ISO_QUIESCE, 6, took);
      end
      ISO_CLAMP: begin
        run_req <= 1'b1;
        wait_state(ISO_QUIESCE, 6, took);
        quiesce_ack <= 1'b1;
        wait_state(ISO_CLAMP, 6, took);
      end
      ISO_READY: begin
        bring_up();
      end
      ISO_RESET, ISO_UNCLAMP, ISO_UNQUIESCE: begin
        bring_up();
        run_req <= 1'b0;
        wait_state(want, 40, took);
      end
      ISO_ACK_WAIT: begin
        bring_up();
        run_req <= 1'b0;
        wait_state(ISO_ACK_WAIT, 60, took);
      end
      default: begin
      end
    endcase
  endtask

  // Release from HELD: reset, clamp, then quiesce request fall in that order
  task automatic release_and_check();
    int unsigned  took;
    int unsigned  t_reset;
    int unsigned  t_clamp;
    int unsigned  t_req;
    int unsigned  n;
    check(held && clamp && part_reset && quiesce_req, "held outputs before release");
    release_req <= 1'b1;
    t_reset = 0;
    t_clamp = 0;
    t_req   = 0;
    n       = 0;
    while ((t_reset == 0 || t_clamp == 0 || t_req == 0) && n < 60) begin
      @(posedge clk);
      #0.1;
      n++;
      if (t_reset == 0 && !part_reset) t_reset = n;
      if (t_clamp == 0 && !clamp) t_clamp = n;
      if (t_req == 0 && !quiesce_req) t_req = n;
    end
    release_req <= 1'b0;
    check(t_reset != 0 && t_clamp > t_reset && t_req > t_clamp,
          $sformatf("release order reset %0d clamp %0d request %0d", t_reset, t_clamp, t_req));
    check(t_clamp - t_reset == 4 && t_req - t_clamp == 4,
          $sformatf("release spacing %0d %0d", t_clamp - t_reset, t_req - t_clamp));
    check(!held && !timeout && !engine_reset, "flags cleared by release");
    // Acknowledge still high: the sequencer waits for it to fall
    cycles(10);
    check(state == ISO_ACK_WAIT || (state == ISO_IDLE && !quiesce_ack),
          $sformatf("waits for the acknowledge to fall (%s)", state.name()));
    quiesce_ack <= 1'b0;
    wait_state(ISO_IDLE, 6, took);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_normal();
    int unsigned took;
    int unsigned n;
    int unsigned t_ack;
    int unsigned t_clamp;
    int unsigned t_scan;
    $display("test_normal");
    por_cycle();
    run_req <= 1'b1;
    wait_state(ISO_QUIESCE, 6, took);
    check(quiesce_req && !clamp && !scan_en, "quiesce request alone");
    cycles(7);
    check(state == ISO_QUIESCE && !clamp, "waits for the acknowledge");
    quiesce_ack <= 1'b1;
    t_ack   = 0;
    t_clamp = 0;
    t_scan  = 0;
    n       = 0;
    while (t_scan == 0 && n < 20) begin
      @(posedge clk);
      #0.1;
      n++;
      if (t_clamp == 0 && clamp) t_clamp = n;
      if (t_scan == 0 && scan_en) t_scan = n;
    end
    // Acknowledge is synchronized over two cycles, then the clamp; scan after 4 clamped cycles
    check(t_clamp == 3, $sformatf("clamp %0d cycles after the acknowledge", t_clamp));
    check(t_scan == t_clamp + 4, $sformatf("scan %0d cycles after the clamp", t_scan - t_clamp));
    check(&shift_en && capture_full && capture_half, "every enable passes when ready");
    cycles(20);
    check(state == ISO_READY && scan_en, "stays ready");

    // End of test: enables fall, 16-cycle reset pulse, then reverse release
    run_req <= 1'b0;
    wait_state(ISO_RESET, 6, took);
    check(!scan_en && !(|shift_en) && clamp && part_reset, "reset pulse under the clamp");
    n = 0;
    while (part_reset && n < 40) begin
      @(posedge clk);
      #0.1;
      n++;
    end
    check(n == 16, $sformatf("reset pulse of %0d cycles", n));
    check(clamp && quiesce_req, "clamp and request held after the reset pulse");
    n = 0;
    while (clamp && n < 20) begin
      @(posedge clk);
      #0.1;
      n++;
    end
    check(n == 4, $sformatf("clamp falls %0d cycles after reset", n));
    n = 0;
    while (quiesce_req && n < 20) begin
      @(posedge clk);
      #0.1;
      n++;
    end
    check(n == 4, $sformatf("request falls %0d cycles after clamp", n));
    cycles(5);
    check(state == ISO_ACK_WAIT, "waits for the acknowledge to fall");
    quiesce_ack <= 1'b0;
    wait_state(ISO_IDLE, 6, took);
    check(!quiesce_req && !clamp && !part_reset, "idle outputs");
  endtask

  task automatic test_abort_each_state();
    iso_state_e states[7];
    int unsigned took;
    states = '{ISO_QUIESCE, ISO_CLAMP, ISO_READY, ISO_RESET, ISO_UNCLAMP, ISO_UNQUIESCE,
               ISO_ACK_WAIT};
    foreach (states[i]) begin
      $display("test_abort in %s", states[i].name());
      reach(states[i]);
      check(state == states[i], $sformatf("reached %s", states[i].name()));
      abort_req <= 1'b1;
      wait_state(ISO_HELD, 4, took);
      check(took <= 3, $sformatf("abort took %0d cycles", took));
      @(posedge clk);
      #0.1;
      check(clamp && part_reset && quiesce_req && !scan_en && !(|shift_en), "held outputs");
      check(!timeout && !engine_reset, "abort flags");
      abort_req <= 1'b0;
      run_req   <= 1'b0;
      cycles(10);
      check(held, "stays held without release");
      quiesce_ack <= 1'b1;
      release_and_check();
    end
  endtask

  task automatic test_engine_reset_each_state();
    iso_state_e states[7];
    int unsigned took;
    states = '{ISO_QUIESCE, ISO_CLAMP, ISO_READY, ISO_RESET, ISO_UNCLAMP, ISO_UNQUIESCE,
               ISO_ACK_WAIT};
    foreach (states[i]) begin
      $display("test_engine_reset in %s", states[i].name());
      reach(states[i]);
      // Engine reset drops every engine-side level at once
      eng_rst_n   <= 1'b0;
      run_req     <= 1'b0;
      abort_req   <= 1'b0;
      release_req <= 1'b0;
      wait_state(ISO_HELD, 5, took);
      @(posedge clk);
      #0.1;
      check(clamp && part_reset && quiesce_req && !scan_en, "held through engine reset");
      check(engine_reset && !timeout, "engine reset reported");
      // A release while the engine is in reset has no effect
      release_req <= 1'b1;
      cycles(10);
      check(held && clamp && part_reset, "no release during engine reset");
      release_req <= 1'b0;
      cycles(2);
      eng_rst_n <= 1'b1;
      cycles(10);
      check(held && engine_reset, "held after the engine reset ends");
      quiesce_ack <= 1'b1;
      release_and_check();
    end

    // Engine reset while idle leaves the partition alone
    $display("test_engine_reset idle");
    por_cycle();
    eng_rst_n <= 1'b0;
    cycles(10);
    check(state == ISO_IDLE && !clamp && !part_reset && !quiesce_req, "idle untouched");
    eng_rst_n <= 1'b1;
    cycles(4);
  endtask

  task automatic test_timeout_and_late_ack();
    int unsigned n;
    int unsigned took;
    $display("test_timeout");
    por_cycle();
    run_req <= 1'b1;
    wait_state(ISO_QUIESCE, 6, took);
    n = 0;
    while (!clamp && n < 70000) begin
      @(posedge clk);
      #0.1;
      n++;
    end
    check(n == 65535, $sformatf("timeout after %0d cycles", n));
    check(held && timeout && part_reset && quiesce_req, "timeout holds the partition");

    // A late acknowledge changes nothing
    quiesce_ack <= 1'b1;
    cycles(20);
    check(held && clamp && part_reset && !scan_en, "late acknowledge ignored");
    run_req <= 1'b0;
    release_and_check();

    // A new request is served normally once the acknowledge has fallen
    run_req <= 1'b1;
    wait_state(ISO_QUIESCE, 6, took);
    quiesce_ack <= 1'b1;
    wait_state(ISO_READY, 12, took);
    run_req <= 1'b0;
    wait_state(ISO_ACK_WAIT, 60, took);
    quiesce_ack <= 1'b0;
    wait_state(ISO_IDLE, 6, took);
  endtask

  task automatic test_ack_corner_cases();
    int unsigned took;
    $display("test_ack_corner_cases");
    // Acknowledge still high from before: no request until it falls
    por_cycle();
    quiesce_ack <= 1'b1;
    cycles(4);
    run_req <= 1'b1;
    wait_state(ISO_ACK_WAIT, 6, took);
    cycles(10);
    check(!quiesce_req && !clamp, "no request while a stale acknowledge is high");
    quiesce_ack <= 1'b0;
    wait_state(ISO_QUIESCE, 8, took);
    quiesce_ack <= 1'b1;
    wait_state(ISO_READY, 12, took);

    // Acknowledge withdrawn while ready: held, not a timeout
    quiesce_ack <= 1'b0;
    wait_state(ISO_HELD, 5, took);
    check(!scan_en && clamp && part_reset && !timeout && !engine_reset, "lost acknowledge");
    run_req <= 1'b0;
    quiesce_ack <= 1'b1;
    release_and_check();

    // Abort while idle has no effect
    abort_req <= 1'b1;
    cycles(10);
    check(state == ISO_IDLE && !clamp && !quiesce_req, "abort while idle ignored");
    abort_req <= 1'b0;

    // Release while idle has no effect
    release_req <= 1'b1;
    cycles(10);
    check(state == ISO_IDLE, "release while idle ignored");
    release_req <= 1'b0;

    // Run dropped during the quiesce wait is treated as an abort
    run_req <= 1'b1;
    wait_state(ISO_QUIESCE, 6, took);
    run_req <= 1'b0;
    wait_state(ISO_HELD, 5, took);
    quiesce_ack <= 1'b1;
    release_and_check();

    // Power-on reset returns a held partition to idle
    run_req <= 1'b1;
    wait_state(ISO_QUIESCE, 6, took);
    abort_req <= 1'b1;
    wait_state(ISO_HELD, 5, took);
    por_cycle();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    errors = 0;
    checks = 0;
    // Reset is low from time zero, so no clock edge sees the sequencer
    // before its reset has acted
    drive_idle();
    cycles(4);
    test_normal();
    test_abort_each_state();
    test_engine_reset_each_state();
    test_timeout_and_late_ack();
    test_ack_corner_cases();
    if (errors == 0 && checks > 100) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #2ms;
    $fatal(1, "timeout");
  end

endmodule
