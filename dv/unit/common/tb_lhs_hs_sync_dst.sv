// =============================================================================
// tb_lhs_hs_sync_dst.sv
// Handshake destination with requests held across its reset
// =============================================================================

`include "lhs_tb_clock.svh"

module tb_lhs_hs_sync_dst;

  localparam int unsigned WIDTH = 3;

  // Handshake phase at which the reset falls
  typedef enum int {
    PHASE_RAISED,
    PHASE_OFFERED,
    PHASE_ACKED,
    PHASE_LOWERED,
    PHASE_IDLE
  } phase_e;

  // ===========================================================================
  // Clocks, reset and the wrapper under test
  // ===========================================================================

  logic    src_clk;
  logic    dst_clk;
  logic    rst_n;
  realtime src_half = 1.0;
  realtime dst_half = 1.667;

  `LHS_TB_CLOCK(src_clk, src_half)
  `LHS_TB_CLOCK(dst_clk, dst_half)

  logic             req;
  logic [WIDTH-1:0] level;
  logic             ack;
  logic             resp;
  logic             valid;
  logic [WIDTH-1:0] data;
  logic             ready;

  lhs_hs_sync_dst #(
    .WIDTH      (WIDTH),
    .RESP_WIDTH (1)
  ) u_dut (
    .clk_i   (dst_clk),
    .rst_ni  (rst_n),
    .req_i   (req),
    .data_i  (level),
    .ack_o   (ack),
    .resp_o  (resp),
    .valid_o (valid),
    .data_o  (data),
    .ready_i (ready),
    .resp_i  (data[0])
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  int errors      = 0;
  int checks      = 0;
  int deliveries  = 0;
  int episodes    = 0;
  int held_resets = 0;

  function automatic void fail(string text);
    errors++;
    $error("%0t: %s", $realtime, text);
  endfunction

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  // Nothing is offered or acknowledged while in reset, from the instant it
  // is asserted
  always @(negedge rst_n) begin
    #(0.01);
    check(ack === 1'b0 && valid === 1'b0, "acknowledge or offer left up at reset");
  end

  // Sampled once the edge has settled, so that a reset asserted at the same
  // edge, as at time zero, has acted
  always @(posedge dst_clk) begin
    #(0.01);
    if (!rst_n) begin
      check(ack === 1'b0 && valid === 1'b0, "acknowledge or offer while in reset");
    end
  end

  always @(posedge dst_clk) begin
    if (rst_n && valid && ready) begin
      deliveries++;
      check(req === 1'b1, "offer answered with the request low");
      check(data === level, $sformatf("delivered level %0d, request holds %0d", data, level));
    end
  end

  // The acknowledge rises only on a request and carries the response. The
  // request is taken at the rising edge itself, because the source may drop
  // it at once after seeing the acknowledge.
  always @(posedge ack) begin
    check(req === 1'b1 && rst_n === 1'b1, "acknowledge raised without a request");
    #(0.01);
    check(resp === level[0], "response not held with the acknowledge");
  end

  // ===========================================================================
  // Power-controller side
  // ===========================================================================

  task automatic src_cycles(int n);
    repeat (n) @(posedge src_clk);
    #(0.1);
  endtask

  task automatic raise(logic [WIDTH-1:0] value);
    level = value;
    src_cycles(1);
    req = 1'b1;
  endtask

  // Waits until the source sees the acknowledge high, then drops the request
  task automatic lower_on_ack(int limit);
    int waited = 0;
    while (ack !== 1'b1 && waited < limit) begin
      src_cycles(1);
      waited++;
    end
    check(ack === 1'b1, "no acknowledge for a held request");
    src_cycles(1);
    req = 1'b0;
  endtask

  task automatic wait_ack_low(int limit);
    int waited = 0;
    while (ack !== 1'b0 && waited < limit) begin
      src_cycles(1);
      waited++;
    end
    check(ack === 1'b0, "acknowledge did not fall after the request");
  endtask

  task automatic wait_dst(int n);
    repeat (n) @(posedge dst_clk);
    #(0.1);
  endtask

  // ===========================================================================
  // One episode: a request, a reset at the given phase, then a new request in
  // the first cycle after the reset ends
  // ===========================================================================

  task automatic episode(phase_e phase, int reset_cycles, bit ready_after);
    int               start_count;
    int               after_release;
    int               edges;
    bit               held;
    logic [WIDTH-1:0] value;

    value  = WIDTH'($urandom());
    start_count = deliveries;
    ready  = (phase != PHASE_OFFERED);

    // Bring the handshake to the phase
    raise(value);
    unique case (phase)
      PHASE_RAISED:  #(real'($urandom_range(0, 1000)) / 1000.0 * dst_half);
      PHASE_OFFERED: while (valid !== 1'b1) wait_dst(1);
      PHASE_ACKED:   while (ack !== 1'b1) wait_dst(1);
      PHASE_LOWERED: begin
        while (ack !== 1'b1) src_cycles(1);
        req = 1'b0;
        #(real'($urandom_range(0, 500)) / 1000.0 * dst_half);
      end
      PHASE_IDLE: begin
        lower_on_ack(100);
        wait_ack_low(100);
      end
    endcase
    held = req;

    // Reset, with the request held as it is
    rst_n = 1'b0;
    wait_dst(reset_cycles);
    check(req === held, "request changed during the reset");
    ready = ready_after;
    #(real'($urandom_range(50, 950)) / 1000.0 * 2.0 * dst_half);
    rst_n = 1'b1;
    after_release = deliveries;
    if (held) held_resets++;

    if (held) begin
      // Taken as a new request: with ready high the acknowledge rises at the
      // third edge after the first edge that samples the request
      edges = 0;
      while (ack !== 1'b1 && edges < 40) begin
        @(posedge dst_clk);
        #(0.01);
        edges++;
        if (edges == 20) ready = 1'b1;
      end
      check(ack === 1'b1, "held request not acknowledged after the reset");
      if (ready_after) begin
        check(edges == 4, $sformatf("acknowledge seen after %0d edges, expected 4", edges));
      end
      check(deliveries - after_release == 1, $sformatf("held request delivered %0d times after the reset",
                                                       deliveries - after_release));
      lower_on_ack(10);
      wait_ack_low(100);
    end else begin
      ready = 1'b1;
      wait_dst(12);
      check(deliveries == after_release, "a request offered after the reset with none held");
      check(ack === 1'b0, "acknowledge after the reset with no request held");
    end

    // Deliveries of the request, counting the one the reset cut off
    unique case (phase)
      PHASE_RAISED, PHASE_OFFERED: check(deliveries - start_count == 1 || deliveries - start_count == 2,
                                         "request of the raised or offered phase");
      PHASE_ACKED:                 check(deliveries - start_count == 2, "acknowledged request taken again");
      default:                     check(deliveries - start_count == 1, "finished request taken again");
    endcase

    // A new request straight after the reset ends
    start_count = deliveries;
    ready  = 1'b1;
    raise(WIDTH'(value + 1));
    lower_on_ack(100);
    wait_ack_low(100);
    check(deliveries - start_count == 1, "request after the reset");
    episodes++;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int seed;

  initial begin
    `LHS_TB_SEED(seed)
    req   = 1'b0;
    level = '0;
    ready = 1'b1;
    // Reset is low from time zero, because a simulator may give every clock a
    // rising edge at time zero
    rst_n = 1'b0;
    #(10.4);
    rst_n = 1'b1;
    wait_dst(4);

    for (int round = 0; round < 6; round++) begin
      src_half = real'($urandom_range(300, 6000)) / 1000.0;
      for (int p = PHASE_RAISED; p <= PHASE_IDLE; p++) begin
        for (int length = 1; length <= 3; length++) begin
          episode(phase_e'(p), length, 1'b1);
          episode(phase_e'(p), length, 1'b0);
        end
      end
    end

    $display("%0d episodes, %0d with the request held across the reset, %0d deliveries, %0d checks",
             episodes, held_resets, deliveries, checks);
    if (episodes < 150 || held_resets < 60) fail("too few episodes to judge the test");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(2_000_000.0);
    $fatal(1, "watchdog: test did not end");
  end

endmodule
