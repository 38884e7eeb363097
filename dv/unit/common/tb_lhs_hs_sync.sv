// =============================================================================
// tb_lhs_hs_sync.sv
// Handshake crossing under clock ratios, back-pressure and resets
// =============================================================================

`include "lhs_tb_clock.svh"

module tb_lhs_hs_sync;

  localparam int unsigned ID_W       = 12;
  localparam int unsigned WIDTH      = 2 * ID_W;
  localparam int unsigned RESP_WIDTH = ID_W;

  // ===========================================================================
  // Clocks, resets and the crossing under test
  // ===========================================================================

  logic    src_clk;
  logic    dst_clk;
  logic    src_rst_n;
  logic    dst_rst_n;
  realtime src_half = 1.0;
  realtime dst_half = 1.0;

  `LHS_TB_CLOCK(src_clk, src_half)
  `LHS_TB_CLOCK(dst_clk, dst_half)

  logic                  src_valid;
  logic [WIDTH-1:0]      src_data;
  logic                  src_ready;
  logic                  src_done;
  logic [RESP_WIDTH-1:0] src_resp;
  logic                  dst_valid;
  logic [WIDTH-1:0]      dst_data;
  logic                  dst_ready;
  logic [RESP_WIDTH-1:0] dst_resp;

  lhs_hs_sync #(
    .WIDTH      (WIDTH),
    .RESP_WIDTH (RESP_WIDTH)
  ) u_dut (
    .src_clk_i   (src_clk),
    .src_rst_ni  (src_rst_n),
    .src_valid_i (src_valid),
    .src_data_i  (src_data),
    .src_ready_o (src_ready),
    .src_done_o  (src_done),
    .src_resp_o  (src_resp),
    .dst_clk_i   (dst_clk),
    .dst_rst_ni  (dst_rst_n),
    .dst_valid_o (dst_valid),
    .dst_data_o  (dst_data),
    .dst_ready_i (dst_ready),
    .dst_resp_i  (dst_resp)
  );

  // ===========================================================================
  // Transfer encoding
  // ===========================================================================

  // The upper half carries an index and the lower half a check word, so a
  // torn capture cannot pass as another transfer.
  function automatic logic [ID_W-1:0] check_word(logic [ID_W-1:0] id);
    return (id * 12'd1103) ^ 12'hA5C;
  endfunction

  function automatic logic [RESP_WIDTH-1:0] response_of(logic [WIDTH-1:0] data);
    return data[WIDTH-1 -: ID_W] ^ data[ID_W-1:0] ^ 12'h3C7;
  endfunction

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  int      accepted_src_resets[$];
  int      src_resets      = 0;
  int      dst_resets      = 0;
  int      last_id         = -1;
  int      delivered       = 0;
  int      dropped         = 0;
  int      dones           = 0;
  int      first_checks    = 0;
  int      stalled_resets  = 0;
  int      delivery_resets = 0;
  int      errors          = 0;
  bit      outstanding     = 1'b0;
  logic [WIDTH-1:0] outstanding_data;

  function automatic void fail(string text);
    errors++;
    $error("%0t: %s", $realtime, text);
  endfunction

  // A transfer arrives once and may be missing only if the source was reset
  // after accepting it. A destination reset drops the acknowledge, so the
  // last transfer delivered before that reset is delivered once more after
  // it if its request is still up when the reset ends.
  int      dst_resets_at_delivery = 0;
  int      redelivered            = 0;

  function automatic void check_delivery(logic [WIDTH-1:0] data);
    int id;
    id = int'(data[WIDTH-1 -: ID_W]);
    if (data[ID_W-1:0] !== check_word(ID_W'(id)) || id >= accepted_src_resets.size()) begin
      fail($sformatf("delivered data %h was never sent", data));
      return;
    end
    if (id == last_id && dst_resets != dst_resets_at_delivery) begin
      dst_resets_at_delivery = dst_resets;
      redelivered++;
      return;
    end
    if (id <= last_id) begin
      fail($sformatf("transfer %0d delivered after %0d", id, last_id));
      return;
    end
    for (int j = last_id + 1; j < id; j++) begin
      if (accepted_src_resets[j] == src_resets) begin
        fail($sformatf("transfer %0d lost without a source reset", j));
      end
      dropped++;
    end
    last_id = id;
    dst_resets_at_delivery = dst_resets;
    delivered++;
  endfunction

  // ===========================================================================
  // Source side
  // ===========================================================================

  int unsigned src_percent = 50;
  bit          src_enable  = 1'b1;
  bit          src_force   = 1'b0;

  always @(negedge src_rst_n) begin
    outstanding = 1'b0;
  end

  // Outputs in reset are sampled once the edge has settled, so that a reset
  // asserted at the same edge, as at time zero, has acted
  always @(posedge src_clk) begin
    #0.01;
    if (!src_rst_n && (src_ready || src_done)) begin
      fail("source active while in reset");
    end
  end

  always @(posedge dst_clk) begin
    #0.01;
    if (!dst_rst_n && dst_valid) begin
      fail("destination offering while in reset");
    end
  end

  // A done in reset is the check above's to report
  always @(posedge src_clk) begin
    if (src_rst_n && src_done) begin
      if (!outstanding) begin
        fail("done without an outstanding transfer");
      end else if (src_resp !== response_of(outstanding_data)) begin
        fail($sformatf("response %h, expected %h", src_resp, response_of(outstanding_data)));
      end
      outstanding = 1'b0;
      dones++;
    end
    if (src_valid && src_ready) begin
      if (outstanding) begin
        fail("second transfer accepted before the first was done");
      end
      outstanding      = 1'b1;
      outstanding_data = src_data;
      accepted_src_resets.push_back(src_resets);
      src_valid <= 1'b0;
    end
    if (!(src_valid && !src_ready)) begin
      if (src_force || (src_enable && $urandom_range(99) < src_percent)) begin
        src_valid <= 1'b1;
        src_data  <= {ID_W'(accepted_src_resets.size()),
                      check_word(ID_W'(accepted_src_resets.size()))};
      end else begin
        src_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Destination side
  // ===========================================================================

  int unsigned dst_percent = 50;
  bit          dst_force   = 1'b0;

  assign dst_resp = response_of(dst_data);

  always @(posedge dst_clk) begin
    if (dst_valid && dst_ready) begin
      check_delivery(dst_data);
    end
    dst_ready <= dst_force || ($urandom_range(99) < dst_percent);
  end

  // ===========================================================================
  // Resets
  // ===========================================================================

  function automatic realtime fraction_of(realtime half);
    return half * 2.0 * real'($urandom_range(50, 950)) / 1000.0;
  endfunction

  // A transfer is offered in the first cycle after the release; it must be
  // refused there and then delivered once the crossing has settled.
  task automatic reset_source(int cycles);
    int first_id;
    src_force = 1'b1;
    #(fraction_of(src_half));
    src_rst_n = 1'b0;
    src_resets++;
    repeat (cycles) @(posedge src_clk);
    #(fraction_of(src_half));
    src_rst_n = 1'b1;
    @(posedge src_clk);
    if (src_valid !== 1'b1 || src_ready !== 1'b0) begin
      fail("source accepted a transfer in the first cycle after reset");
    end
    first_id  = accepted_src_resets.size();
    src_force = 1'b0;
    while (last_id < first_id) begin
      @(posedge src_clk);
    end
    first_checks++;
  endtask

  task automatic reset_destination(int cycles);
    dst_force = 1'b1;
    #(fraction_of(dst_half));
    dst_rst_n = 1'b0;
    dst_resets++;
    repeat (cycles) @(posedge dst_clk);
    #(fraction_of(dst_half));
    dst_rst_n = 1'b1;
    @(posedge dst_clk);
    if (dst_ready !== 1'b1 || dst_valid !== 1'b0) begin
      fail("destination offered a transfer in the first cycle after reset");
    end
    first_checks++;
    dst_force = 1'b0;
  endtask

  // The destination holds an offer while the source is reset and then stays
  // stalled long enough for the source to raise its next request.
  task automatic reset_source_under_stall();
    int unsigned saved;
    saved       = dst_percent;
    dst_percent = 0;
    wait_for_offer();
    fork
      reset_source($urandom_range(1, 3));
      begin
        repeat ($urandom_range(40, 120)) @(posedge src_clk);
        dst_percent = saved;
      end
    join
    stalled_resets++;
  endtask

  // The destination is reset while its acknowledge is on its way to the
  // source, which then keeps its request up and has it delivered again
  task automatic reset_destination_after_delivery();
    do begin
      @(posedge dst_clk);
    end while (!(dst_valid && dst_ready));
    reset_destination($urandom_range(1, 3));
    delivery_resets++;
  endtask

  task automatic wait_for_offer();
    realtime limit;
    limit = $realtime + 200.0 * 2.0 * ((src_half > dst_half) ? src_half : dst_half);
    while (dst_valid !== 1'b1 && $realtime < limit) begin
      @(posedge dst_clk);
    end
  endtask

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
    // Resets are low from time zero, because a simulator may give every clock
    // a rising edge at time zero
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    src_valid = 1'b0;
    src_data  = '0;
    dst_ready = 1'b0;
    pick_clocks();
    #(10.8);
    src_rst_n = 1'b1;
    #(1.3);
    dst_rst_n = 1'b1;

    for (int episode = 0; episode < 80; episode++) begin
      pick_clocks();
      src_percent = $urandom_range(20, 100);
      dst_percent = $urandom_range(10, 100);
      repeat ($urandom_range(100, 400)) @(posedge src_clk);
      case ($urandom_range(6))
        0, 1: reset_source($urandom_range(1, 6));
        2, 3: reset_destination($urandom_range(1, 6));
        4: begin
          fork
            reset_source($urandom_range(1, 6));
            reset_destination($urandom_range(1, 6));
          join
        end
        5: reset_source_under_stall();
        default: reset_destination_after_delivery();
      endcase
    end

    // Drain: every transfer since the last source reset must arrive
    src_enable  = 1'b0;
    dst_percent = 100;
    repeat (200) @(posedge src_clk);
    if (src_valid === 1'b1 || outstanding) begin
      fail("crossing did not drain");
    end
    for (int j = last_id + 1; j < accepted_src_resets.size(); j++) begin
      if (accepted_src_resets[j] == src_resets) begin
        fail($sformatf("transfer %0d never delivered", j));
      end
    end

    $display("sent %0d, delivered %0d, delivered again after a reset %0d, dropped by reset %0d, done %0d",
             accepted_src_resets.size(), delivered, redelivered, dropped, dones);
    $display("source resets %0d (%0d under a held offer), destination resets %0d (%0d after a delivery)",
             src_resets, stalled_resets, dst_resets, delivery_resets);
    $display("first-cycle checks %0d", first_checks);
    if (delivered < 500 || stalled_resets == 0 || delivery_resets == 0 || redelivered == 0) begin
      fail("too little traffic or too few resets to judge the test");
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
