// =============================================================================
// tb_lhs_sig_buf.sv
// Unit testbench of the signature buffer
// =============================================================================

`timescale 1ns / 1ps

module tb_lhs_sig_buf;
  import lhs_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  // Reset low from time zero, ahead of the clock edge that Verilator gives
  // every clock there
  logic rst_n = 1'b0;

  always #0.833 clk = ~clk;

  logic                 clear;
  logic                 reserve;
  logic                 push;
  logic                 push_last;
  logic [MISR_W-1:0]    push_data;
  logic                 exp_valid;
  logic [MISR_W-1:0]    exp_data;
  logic                 exp_credit;
  logic                 full;
  logic                 fail;
  logic [PATTERN_W-1:0] fail_window;
  logic [PATTERN_W-1:0] windows;
  logic                 compared_all;

  lhs_sig_buf dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .clear_i       (clear),
    .reserve_i     (reserve),
    .push_i        (push),
    .push_last_i   (push_last),
    .push_data_i   (push_data),
    .exp_valid_i   (exp_valid),
    .exp_data_i    (exp_data),
    .exp_credit_o  (exp_credit),
    .full_o        (full),
    .fail_o        (fail),
    .fail_window_o (fail_window),
    .windows_o     (windows),
    .compared_all_o(compared_all)
  );

  // ===========================================================================
  // Session plan
  // ===========================================================================

  // Timing of the expected values against the snapshots
  typedef enum int {
    EXP_AHEAD,   // sent as soon as credits allow, so they wait in the buffer
    EXP_BEHIND,  // slow, so snapshots wait in the buffer and fill it
    EXP_NEXT,    // one cycle after each push, the read right after a store
    EXP_SAME     // in the cycle of each push, or one cycle later
  } exp_timing_e;

  int unsigned errors;
  int unsigned checks;
  int unsigned pairs_seen;
  int unsigned staged_reads;

  int unsigned num_windows;
  exp_timing_e timing;
  logic [MISR_W-1:0] snapshot [$];
  logic [MISR_W-1:0] expected [$];
  int          first_bad;

  int unsigned snaps_sent;
  int unsigned exp_sent;
  int unsigned exp_credits;
  bit          push_seen;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // ===========================================================================
  // Compare monitor
  // ===========================================================================

  // Every compare must pair the k-th snapshot with the k-th expected value
  always @(posedge clk) begin
    if (rst_n && !clear && dut.cmp_valid_q) begin
      if (pairs_seen < snapshot.size()) begin
        check(dut.cmp_snap_q === snapshot[pairs_seen] && dut.cmp_exp_q === expected[pairs_seen],
              $sformatf("pair %0d compared %h with %h, expected %h with %h", pairs_seen,
                        dut.cmp_snap_q, dut.cmp_exp_q, snapshot[pairs_seen], expected[pairs_seen]));
      end else begin
        check(1'b0, $sformatf("compare %0d beyond %0d windows", pairs_seen, snapshot.size()));
      end
      pairs_seen++;
    end
    if (rst_n && exp_credit) begin
      exp_credits++;
    end
    // A compare that takes the head in the cycle after it was stored
    if (rst_n && !clear && dut.bypass_q && dut.pop) begin
      staged_reads++;
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic cycle();
    @(posedge clk);
    #0.2;
    clear     = 1'b0;
    reserve   = 1'b0;
    push      = 1'b0;
    push_last = 1'b0;
    push_data = {$urandom, $urandom};
  endtask

  // Snapshots as the engine closes windows: wait while full, reserve, then
  // push once the MISR has settled
  task automatic send_snapshots();
    for (int unsigned k = 0; k < num_windows; k++) begin
      while (full) cycle();
      reserve = 1'b1;
      cycle();
      repeat ($urandom_range(3)) cycle();
      push      = 1'b1;
      push_last = (k == num_windows - 1);
      push_data = snapshot[k];
      snaps_sent++;
      cycle();
      repeat ((timing == EXP_BEHIND) ? $urandom_range(2) : $urandom_range(4)) cycle();
    end
  endtask

  // Expected values with credits, one word per cycle at most
  task automatic send_expected();
    exp_valid = 1'b0;
    while (exp_sent < num_windows) begin
      bit send;
      @(posedge clk);
      #0.1;
      push_seen = push;
      #0.1;
      unique case (timing)
        EXP_AHEAD:  send = 1'b1;
        EXP_BEHIND: send = ($urandom_range(40) == 0);
        EXP_NEXT:   send = push_seen;
        default:    send = push || push_seen;
      endcase
      exp_valid = send && (exp_credits != 0);
      exp_data  = exp_valid ? expected[exp_sent] : {$urandom, $urandom};
      if (exp_valid) begin
        exp_sent++;
        exp_credits--;
      end
    end
    @(posedge clk);
    #0.2;
    exp_valid = 1'b0;
  endtask

  task automatic session(exp_timing_e t, int unsigned windows_n, bit corrupt);
    int unsigned waits;
    timing      = t;
    num_windows = windows_n;
    snapshot.delete();
    expected.delete();
    first_bad = -1;
    for (int unsigned k = 0; k < num_windows; k++) begin
      snapshot.push_back({$urandom, $urandom});
      expected.push_back(snapshot[k]);
    end
    if (corrupt) begin
      first_bad = $urandom_range(num_windows - 1);
      expected[first_bad] ^= 64'(1) << $urandom_range(63);
      if (first_bad + 2 < num_windows) expected[first_bad+2] ^= 64'hFF;
    end

    clear = 1'b1;
    cycle();
    snaps_sent  = 0;
    exp_sent    = 0;
    exp_credits = SIG_DEPTH;
    pairs_seen  = 0;

    fork
      send_snapshots();
      send_expected();
    join

    waits = 0;
    while (!compared_all && waits < 200) begin
      cycle();
      waits++;
    end
    check(compared_all, $sformatf("%s: compared_all_o never rose", t.name()));
    check(pairs_seen == num_windows,
          $sformatf("%s: %0d compares for %0d windows", t.name(), pairs_seen, num_windows));
    check(windows == PATTERN_W'(num_windows),
          $sformatf("%s: windows_o %0d for %0d windows", t.name(), windows, num_windows));
    check(fail == (first_bad >= 0), $sformatf("%s: fail_o %b", t.name(), fail));
    check(fail_window == ((first_bad >= 0) ? PATTERN_W'(first_bad) : NO_FAIL_WINDOW),
          $sformatf("%s: fail_window_o %0d, first mismatch %0d", t.name(), fail_window, first_bad));
    $display("session %s: %0d windows, first mismatch %0d, %0d reads from the write stage so far",
             t.name(), num_windows, first_bad, staged_reads);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors       = 0;
    checks       = 0;
    staged_reads = 0;
    clear        = 1'b0;
    reserve      = 1'b0;
    push         = 1'b0;
    push_last    = 1'b0;
    push_data    = '0;
    exp_valid    = 1'b0;
    exp_data     = '0;
    exp_credits  = 0;
    pairs_seen   = 0;

    repeat (3) cycle();
    rst_n = 1'b1;
    repeat (2) cycle();

    for (int r = 0; r < 2; r++) begin
      session(EXP_AHEAD, $urandom_range(60, 20), r[0]);
      session(EXP_BEHIND, $urandom_range(90, 40), !r[0]);
      session(EXP_NEXT, $urandom_range(60, 20), r[0]);
      session(EXP_SAME, $urandom_range(60, 20), !r[0]);
    end

    check(staged_reads != 0, "no compare read the head in the cycle after it was stored");
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 100) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule
