// =============================================================================
// tb_lhs_sync.sv
// Level and Gray-code synchronizer checks
// =============================================================================

`include "lhs_tb_clock.svh"

module tb_lhs_sync;

  localparam int unsigned STAGES     = 2;
  localparam int unsigned GRAY_W     = 4;
  localparam logic        LEVEL_INIT = 1'b1;

  // ===========================================================================
  // Clocks, resets and the synchronizers under test
  // ===========================================================================

  logic    src_clk;
  logic    dst_clk;
  logic    dst_rst_n;
  realtime src_half = 1.0;
  realtime dst_half = 1.0;

  `LHS_TB_CLOCK(src_clk, src_half)
  `LHS_TB_CLOCK(dst_clk, dst_half)

  logic              level_d;
  logic              level_q;
  logic [GRAY_W-1:0] count_q;
  logic [GRAY_W-1:0] gray_d;
  logic [GRAY_W-1:0] gray_q;

  lhs_sync #(
    .WIDTH       (1),
    .STAGES      (STAGES),
    .RESET_VALUE (LEVEL_INIT)
  ) u_level (
    .clk_i  (dst_clk),
    .rst_ni (dst_rst_n),
    .d_i    (level_d),
    .q_o    (level_q)
  );

  lhs_sync #(
    .WIDTH       (GRAY_W),
    .STAGES      (STAGES),
    .RESET_VALUE ('0)
  ) u_gray (
    .clk_i  (dst_clk),
    .rst_ni (dst_rst_n),
    .d_i    (gray_d),
    .q_o    (gray_q)
  );

  // ===========================================================================
  // Source side stimulus
  // ===========================================================================

  int unsigned level_hold = 0;
  int unsigned count_percent = 50;

  function automatic logic [GRAY_W-1:0] to_gray(logic [GRAY_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [GRAY_W-1:0] from_gray(logic [GRAY_W-1:0] value);
    logic [GRAY_W-1:0] result;
    result[GRAY_W-1] = value[GRAY_W-1];
    for (int i = GRAY_W - 2; i >= 0; i--) begin
      result[i] = result[i+1] ^ value[i];
    end
    return result;
  endfunction

  always @(posedge src_clk) begin
    if (level_hold == 0) begin
      level_d    <= $urandom_range(1);
      level_hold <= $urandom_range(0, 6);
    end else begin
      level_hold <= level_hold - 1;
    end
    if ($urandom_range(99) < count_percent) begin
      count_q <= count_q + 1'b1;
      gray_d  <= to_gray(count_q + 1'b1);
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  // The expected output is the input as sampled STAGES destination edges ago,
  // or the reset value for the first STAGES edges after a reset.
  logic              level_seen [$];
  logic [GRAY_W-1:0] gray_seen  [$];
  logic [GRAY_W-1:0] gray_last;
  bit                gray_known = 1'b0;
  bit                reset_seen = 1'b0;
  int                errors  = 0;
  int                checks  = 0;
  int                changes = 0;

  function automatic void fail(string text);
    errors++;
    $error("%0t: %s", $realtime, text);
  endfunction

  always @(negedge dst_rst_n) begin
    level_seen.delete();
    gray_seen.delete();
    #0.001;
    reset_seen = 1'b1;
    if (level_q !== LEVEL_INIT || gray_q !== '0) begin
      fail("outputs did not take their reset values at once");
    end
  end

  // Checks start once the first reset has acted, because the outputs hold no
  // known value before it. That reset may fall at the same time as the first
  // clock edge.
  always @(posedge dst_clk) begin
    if (reset_seen) begin
      if (!dst_rst_n) begin
        if (level_q !== LEVEL_INIT || gray_q !== '0) begin
          fail("outputs left their reset values during reset");
        end
      end else begin
        if (level_seen.size() < STAGES) begin
          if (level_q !== LEVEL_INIT || gray_q !== '0) begin
            fail("outputs changed before the reset value had passed through");
          end
        end else begin
          if (level_q !== level_seen[0]) begin
            fail($sformatf("level %b, expected %b", level_q, level_seen[0]));
          end
          if (gray_q !== gray_seen[0]) begin
            fail($sformatf("gray %h, expected %h", gray_q, gray_seen[0]));
          end
          if (gray_known &&
              from_gray(gray_q) - from_gray(gray_last) > GRAY_W'(2 * STAGES + 4)) begin
            fail("gray count went backwards");
          end
          gray_known = 1'b1;
          if (gray_q != gray_last) begin
            changes++;
          end
          gray_last = gray_q;
          checks++;
          void'(level_seen.pop_front());
          void'(gray_seen.pop_front());
        end
        level_seen.push_back(level_d);
        gray_seen.push_back(gray_d);
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic pick_clocks();
    realtime base;
    real     ratio;
    base  = real'($urandom_range(500, 1500)) / 1000.0;
    ratio = ($urandom_range(3) == 0) ? real'($urandom_range(1, 3))
                                     : real'($urandom_range(100, 300)) / 100.0;
    if ($urandom_range(1) == 0) begin
      src_half = base;
      dst_half = base * ratio;
    end else begin
      dst_half = base;
      src_half = base * ratio;
    end
  endtask

  int seed;

  initial begin
    `LHS_TB_SEED(seed)
    // The reset is low from time zero, because a simulator may give every
    // clock a rising edge at time zero
    dst_rst_n = 1'b0;
    level_d   = 1'b0;
    count_q   = '0;
    gray_d    = '0;
    gray_last = '0;
    #(10.4);
    dst_rst_n = 1'b1;
    for (int phase = 0; phase < 30; phase++) begin
      pick_clocks();
      count_percent = $urandom_range(5, 100);
      repeat ($urandom_range(200, 800)) @(posedge dst_clk);
      #(dst_half * real'($urandom_range(10, 190)) / 100.0);
      dst_rst_n = 1'b0;
      repeat ($urandom_range(1, 5)) @(posedge dst_clk);
      #(dst_half * real'($urandom_range(10, 190)) / 100.0);
      gray_known = 1'b0;
      dst_rst_n  = 1'b1;
    end
    repeat (100) @(posedge dst_clk);
    $display("checks %0d, gray changes seen %0d", checks, changes);
    if (checks < 5000 || changes < 1000) begin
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
    #(5_000_000.0);
    $fatal(1, "watchdog: test did not end");
  end

endmodule
