// =============================================================================
// tb_lhs_clk_gate.sv
// Clock gate pulse and glitch checks
// =============================================================================

`include "lhs_tb_clock.svh"

module tb_lhs_clk_gate;

  logic    clk;
  realtime half = 1.0;

  `LHS_TB_CLOCK(clk, half)

  logic en;
  logic test_en;
  logic gated;

  lhs_clk_gate u_dut (
    .clk_i     (clk),
    .en_i      (en),
    .test_en_i (test_en),
    .clk_o     (gated)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  // A gated pulse starts only with a rising clock edge at which the enable
  // was high, and ends only with the falling edge of the same clock pulse.
  int errors  = 0;
  int pulses  = 0;
  int skipped = 0;
  int changes = 0;
  bit enable_at_rise;

  function automatic void fail(string text);
    errors++;
    $error("%0t: %s", $realtime, text);
  endfunction

  always @(posedge clk) begin
    enable_at_rise = en | test_en;
    #0.001;
    if (gated !== enable_at_rise) begin
      fail($sformatf("gated clock %b after a rising edge with enable %b", gated, enable_at_rise));
    end
    if (enable_at_rise) begin
      pulses++;
    end else begin
      skipped++;
    end
  end

  always @(gated) begin
    if (gated === 1'b1 && clk !== 1'b1) begin
      fail("gated clock rose while the clock was low");
    end
    if (gated === 1'b0 && clk === 1'b1 && $realtime > 0.0) begin
      fail("gated clock fell while the clock was high");
    end
  end

  always @(en) begin
    changes++;
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int seed;

  initial begin
    `LHS_TB_SEED(seed)
    en      = 1'b0;
    test_en = 1'b0;
    // Enables change inside either clock phase, clear of the edges
    for (int i = 0; i < 20000; i++) begin
      if ($urandom_range(1) == 0) begin
        @(posedge clk);
      end else begin
        @(negedge clk);
      end
      #(half * real'($urandom_range(5, 95)) / 100.0);
      if ($urandom_range(99) < 5) begin
        test_en = ~test_en;
      end else begin
        en = ~en;
      end
    end
    $display("pulses %0d, suppressed %0d, enable changes %0d", pulses, skipped, changes);
    if (pulses < 1000 || skipped < 1000) begin
      fail("too few pulses to judge the test");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
