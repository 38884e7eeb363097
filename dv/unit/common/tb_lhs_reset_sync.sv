// =============================================================================
// tb_lhs_reset_sync.sv
// Reset synchronizer assertion, release and bypass checks
// =============================================================================

`include "lhs_tb_clock.svh"

module tb_lhs_reset_sync;

  localparam int unsigned STAGES = 2;

  logic    clk;
  realtime half = 1.0;

  `LHS_TB_CLOCK(clk, half)

  logic rst_n;
  logic test_en;
  logic rst_out_n;

  lhs_reset_sync #(
    .STAGES (STAGES)
  ) u_dut (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .test_en_i (test_en),
    .rst_no    (rst_out_n)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  int errors    = 0;
  int releases  = 0;
  int asserts   = 0;
  int bypasses  = 0;
  int edges_low = 0;

  function automatic void fail(string text);
    errors++;
    $error("%0t: %s", $realtime, text);
  endfunction

  // Count rising edges from the release to the synchronized release
  always @(negedge rst_n) begin
    edges_low = 0;
  end

  always @(posedge clk) begin
    if (!test_en) begin
      if (!rst_n) begin
        edges_low = 0;
        // Sampled once the edge has settled, so that a reset asserted at the
        // same edge, as at time zero, has acted
        #0.001;
        if (rst_out_n !== 1'b0) begin
          fail("output released while the input reset is asserted");
        end
      end else begin
        edges_low++;
        #0.001;
        if (edges_low < STAGES && rst_out_n !== 1'b0) begin
          fail($sformatf("released after %0d edges, expected %0d", edges_low, STAGES));
        end
        if (edges_low == STAGES) begin
          if (rst_out_n !== 1'b1) begin
            fail($sformatf("still in reset after %0d edges", STAGES));
          end else begin
            releases++;
          end
        end
      end
    end
  end

  task automatic between_edges();
    #(half * real'($urandom_range(5, 195)) / 100.0);
  endtask

  // Assertion reaches the output without a clock edge
  task automatic assert_reset();
    between_edges();
    rst_n = 1'b0;
    #0.001;
    if (rst_out_n !== 1'b0) begin
      fail("assertion did not reach the output at once");
    end
    asserts++;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int seed;

  initial begin
    `LHS_TB_SEED(seed)
    // The reset is low from time zero, because a simulator may give every
    // clock a rising edge at time zero
    rst_n   = 1'b0;
    test_en = 1'b0;
    #(5.4);
    for (int i = 0; i < 200; i++) begin
      half = real'($urandom_range(500, 3000)) / 1000.0;
      between_edges();
      rst_n = 1'b1;
      repeat ($urandom_range(STAGES + 1, 10)) @(posedge clk);
      #0.01;
      if (rst_out_n !== 1'b1) begin
        fail("output not released");
      end
      assert_reset();
      repeat ($urandom_range(0, 3)) @(posedge clk);

      // A release shorter than the synchronizer must not reach the output
      if (i % 4 == 0) begin
        @(negedge clk);
        rst_n = 1'b1;
        @(posedge clk);
        #0.001;
        if (rst_out_n !== 1'b0) begin
          fail("a one-edge release reached the output");
        end
        assert_reset();
      end

      // Test mode follows the input in both directions
      if (i % 8 == 0) begin
        test_en = 1'b1;
        #0.001;
        for (int k = 0; k < 4; k++) begin
          between_edges();
          rst_n = ~rst_n;
          #0.001;
          if (rst_out_n !== rst_n) begin
            fail("test mode did not bypass the synchronizer");
          end
          bypasses++;
        end
        rst_n = 1'b0;
        #0.001;
        test_en = 1'b0;
        @(posedge clk);
      end
    end
    $display("assertions %0d, releases %0d, bypass checks %0d", asserts, releases, bypasses);
    if (releases < 150 || asserts < 200 || bypasses < 50) begin
      fail("too few checks to judge the test");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(1_000_000.0);
    $fatal(1, "watchdog: test did not end");
  end

endmodule
