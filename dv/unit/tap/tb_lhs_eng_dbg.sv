// =============================================================================
// tb_lhs_eng_dbg.sv
// Debug segment snapshot age and integrity across resets
// =============================================================================

`timescale 1ns / 1ps

module tb_lhs_eng_dbg;

  import lhs_pkg::*;

  localparam int  WIDTH     = 176;
  localparam int  COUNT_W   = 40;
  localparam real AGE_LIMIT = 12.0;   // TCK periods, from the debug segment section

  // ===========================================================================
  // Clocks, resets and the segment under test
  // ===========================================================================

  real  eng_half = 0.833;
  real  tck_half = 10.0;
  logic clk      = 1'b0;
  logic tck      = 1'b0;
  logic rst_n    = 1'b0;
  logic trst_n   = 1'b0;

  initial forever #(eng_half) clk = !clk;
  initial forever #(tck_half) tck = !tck;

  logic [COUNT_W-1:0] count_q = '0;
  logic [WIDTH-1:0]   snapshot;
  lhs_dbg_req_t       dbg_req;
  logic               dbg_tdo;

  always @(posedge clk) count_q <= count_q + 1'b1;

  // The count with its complement, repeated, so that a capture that mixes
  // two snapshots shows as a mismatch
  assign snapshot = {count_q[15:0], ~count_q, count_q, ~count_q, count_q};

  lhs_eng_dbg #(
    .WIDTH (WIDTH)
  ) u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .snapshot_i (snapshot),
    .tck_i      (tck),
    .trst_ni    (trst_n),
    .dbg_req_i  (dbg_req),
    .dbg_tdo_o  (dbg_tdo)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  int  errors    = 0;
  int  checks    = 0;
  int  aged      = 0;
  int  zero_seen = 0;
  real max_age   = 0.0;
  real last_reset_time = 0.0;

  task automatic fail(string msg);
    errors++;
    $error("ERROR %s (time %0t)", msg, $time);
  endtask

  // Capture, then shift the whole segment out. Requests change on the
  // falling edge of TCK, as the TAP drives them.
  task automatic read_segment(output logic [WIDTH-1:0] value, output logic [COUNT_W-1:0] count_at);
    @(negedge tck);
    dbg_req         = '0;
    dbg_req.select  = 1'b1;
    dbg_req.capture = 1'b1;
    @(posedge tck);
    count_at = count_q;
    @(negedge tck);
    dbg_req.capture = 1'b0;
    dbg_req.shift   = 1'b1;
    for (int i = 0; i < WIDTH; i++) begin
      value[i] = dbg_tdo;
      @(negedge tck);
    end
    dbg_req = '0;
  endtask

  task automatic check_segment(bit settled);
    logic [WIDTH-1:0]   value;
    logic [COUNT_W-1:0] count_at;
    logic [COUNT_W-1:0] c;
    real                age;
    read_segment(value, count_at);
    checks++;
    if (value == '0) begin
      zero_seen++;
      if (settled) fail("segment still at its reset value long after the last reset");
      return;
    end
    c = value[COUNT_W-1:0];
    if (value !== {c[15:0], ~c, c, ~c, c}) begin
      fail($sformatf("captured snapshot is not one snapshot: %h", value));
      return;
    end
    if (c > count_at) begin
      fail($sformatf("snapshot from the future: %0d at count %0d", c, count_at));
      return;
    end
    age = real'(count_at - c) * 2.0 * eng_half / (2.0 * tck_half);
    if (settled) begin
      aged++;
      if (age > max_age) max_age = age;
      if (age > AGE_LIMIT) fail($sformatf("snapshot %0.2f TCK periods old", age));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    dbg_req = '0;
    #(50.0);
    rst_n  = 1'b1;
    trst_n = 1'b1;
    for (int round = 0; round < 24; round++) begin
      // Clocks near 600 MHz and 50 MHz
      eng_half = real'($urandom_range(790, 880)) / 1000.0;
      tck_half = real'($urandom_range(9500, 10500)) / 1000.0;
      repeat (40) @(posedge tck);
      last_reset_time = -1.0e9;
      for (int k = 0; k < 6; k++) begin
        repeat ($urandom_range(0, 30)) @(posedge tck);
        check_segment(1'b1);
      end

      // A TAP or engine reset at a random point of a handshake, released
      // just after an edge of its own clock as a reset synchronizer does,
      // then reads from the first TCK cycle after it
      #(real'($urandom_range(0, 20000)) / 1000.0);
      if (round % 2 == 0) begin
        trst_n = 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge tck);
        #(0.1);
        trst_n = 1'b1;
      end else begin
        rst_n = 1'b0;
        repeat ($urandom_range(1, 30)) @(posedge clk);
        #(0.1);
        rst_n = 1'b1;
      end
      for (int k = 0; k < 3; k++) begin
        check_segment(1'b0);
      end
    end

    $display("%0d reads, %0d aged, %0d at the reset value, oldest %0.2f TCK periods", checks, aged,
             zero_seen, max_age);
    if (aged < 100) fail("too few reads to judge the snapshot age");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "FATAL timeout");
  end

endmodule
