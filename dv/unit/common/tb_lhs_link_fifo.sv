// =============================================================================
// tb_lhs_link_fifo.sv
// Link FIFO pair under clock ratios, back-pressure and resets
// =============================================================================

`include "lhs_tb_clock.svh"

module tb_lhs_link_fifo;
  import lhs_pkg::*;

  // ===========================================================================
  // Clocks, resets and the pair under test
  // ===========================================================================

  logic    wr_clk;
  logic    rd_clk;
  logic    wr_rst_n;
  logic    rd_rst_n;
  realtime wr_half = 1.0;
  realtime rd_half = 1.0;

  `LHS_TB_CLOCK(wr_clk, wr_half)
  `LHS_TB_CLOCK(rd_clk, rd_half)

  logic      wr_valid;
  lhs_msg_t  wr_data;
  logic      wr_ready;
  logic      wr_link_up;
  logic      rd_valid;
  lhs_msg_t  rd_data;
  logic      rd_ready;
  logic      rd_link_up;
  link_fwd_t fwd;
  link_bwd_t bwd;

  lhs_link_fifo_wr u_wr (
    .clk_i      (wr_clk),
    .rst_ni     (wr_rst_n),
    .wr_valid_i (wr_valid),
    .wr_data_i  (wr_data),
    .wr_ready_o (wr_ready),
    .link_up_o  (wr_link_up),
    .fwd_o      (fwd),
    .bwd_i      (bwd)
  );

  lhs_link_fifo_rd u_rd (
    .clk_i      (rd_clk),
    .rst_ni     (rd_rst_n),
    .rd_valid_o (rd_valid),
    .rd_data_o  (rd_data),
    .rd_ready_i (rd_ready),
    .link_up_o  (rd_link_up),
    .fwd_i      (fwd),
    .bwd_o      (bwd)
  );

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  // Every accepted message carries its index in payload[31:0]. A disruption
  // is a reset of either side or a fall of the writer's link_up; a message
  // may be lost only if a disruption followed its acceptance, and it must not
  // be delivered once the reader's link has come up again after one.
  lhs_msg_t accepted_msg[$];
  int       accepted_disruptions[$];
  realtime  disruption_time[$];
  realtime  rd_rise_time = 0.0;
  int       last_id         = -1;
  int       delivered       = 0;
  int       excused         = 0;
  int       errors          = 0;
  int       wr_resets       = 0;
  int       rd_resets       = 0;
  int       first_checks    = 0;
  int       recovery_resets = 0;
  int       full_cycles     = 0;
  int       stall_cycles    = 0;

  function automatic void fail(string text);
    errors++;
    $error("%0t: %s", $realtime, text);
  endfunction

  function automatic void check_delivery(lhs_msg_t msg);
    int id;
    id = int'(msg.payload[31:0]);
    if (id <= last_id || id >= accepted_msg.size()) begin
      fail($sformatf("message %0d out of order or never sent (last %0d, sent %0d)",
                     id, last_id, accepted_msg.size()));
      return;
    end
    if (msg !== accepted_msg[id]) begin
      fail($sformatf("message %0d corrupted: %h, expected %h", id, msg, accepted_msg[id]));
    end
    if (accepted_disruptions[id] < disruption_time.size() &&
        rd_rise_time > disruption_time[accepted_disruptions[id]]) begin
      fail($sformatf("message %0d from before a reset delivered after the link came back", id));
    end
    for (int j = last_id + 1; j < id; j++) begin
      if (accepted_disruptions[j] == disruption_time.size()) begin
        fail($sformatf("message %0d lost without a disruption", j));
      end else begin
        excused++;
      end
    end
    last_id = id;
    delivered++;
  endfunction

  always @(negedge wr_link_up) begin
    disruption_time.push_back($realtime);
  end

  always @(posedge rd_link_up) begin
    rd_rise_time = $realtime;
  end

  // ===========================================================================
  // Writer side driver
  // ===========================================================================

  int unsigned wr_percent = 50;
  bit          wr_enable  = 1'b1;
  bit          wr_force   = 1'b0;

  function automatic lhs_msg_t new_message(int id);
    lhs_msg_t msg;
    msg.kind    = 4'($urandom());
    msg.tag     = TAG_W'($urandom());
    msg.payload = {32'($urandom()), 32'(id)};
    return msg;
  endfunction

  always @(posedge wr_clk) begin
    if (!wr_rst_n && wr_ready) begin
      fail("writer ready while in reset");
    end
    if (wr_valid && wr_ready) begin
      accepted_msg.push_back(wr_data);
      accepted_disruptions.push_back(disruption_time.size());
      wr_valid <= 1'b0;
    end
    if (wr_link_up && !wr_ready) begin
      full_cycles++;
    end
    if (!(wr_valid && !wr_ready)) begin
      if (wr_force || (wr_enable && $urandom_range(99) < wr_percent)) begin
        wr_valid <= 1'b1;
        wr_data  <= new_message(accepted_msg.size());
      end else begin
        wr_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Reader side driver and checker
  // ===========================================================================

  int unsigned rd_percent = 50;
  bit          rd_force   = 1'b0;

  always @(posedge rd_clk) begin
    if (!rd_rst_n && rd_valid) begin
      fail("reader offering a message while in reset");
    end
    if (rd_valid && rd_ready) begin
      check_delivery(rd_data);
    end
    if (rd_valid && !rd_ready) begin
      stall_cycles++;
    end
    rd_ready <= rd_force || ($urandom_range(99) < rd_percent);
  end

  // ===========================================================================
  // Resets
  // ===========================================================================

  function automatic realtime fraction_of(realtime half);
    return half * 2.0 * real'($urandom_range(50, 950)) / 1000.0;
  endfunction

  // Asserted and released between clock edges. The first cycle after the
  // release must see a transfer attempt refused, because the link is down.
  task automatic reset_writer(int cycles);
    wr_force = 1'b1;
    #(fraction_of(wr_half));
    wr_rst_n = 1'b0;
    disruption_time.push_back($realtime);
    wr_resets++;
    repeat (cycles) @(posedge wr_clk);
    #(fraction_of(wr_half));
    wr_rst_n = 1'b1;
    @(posedge wr_clk);
    if (wr_valid !== 1'b1 || wr_ready !== 1'b0 || wr_link_up !== 1'b0) begin
      fail("writer accepted a message in the first cycle after reset");
    end
    first_checks++;
    wr_force = 1'b0;
  endtask

  task automatic reset_reader(int cycles);
    rd_force = 1'b1;
    #(fraction_of(rd_half));
    rd_rst_n = 1'b0;
    disruption_time.push_back($realtime);
    rd_resets++;
    repeat (cycles) @(posedge rd_clk);
    #(fraction_of(rd_half));
    rd_rst_n = 1'b1;
    @(posedge rd_clk);
    if (rd_ready !== 1'b1 || rd_valid !== 1'b0 || rd_link_up !== 1'b0) begin
      fail("reader offered a message in the first cycle after reset");
    end
    first_checks++;
    rd_force = 1'b0;
  endtask

  // Both halves must be up within a bound of the slower clock
  task automatic wait_link_up();
    realtime limit;
    limit = $realtime + 400.0 * 2.0 * ((wr_half > rd_half) ? wr_half : rd_half);
    while (!(wr_link_up === 1'b1 && rd_link_up === 1'b1)) begin
      if ($realtime > limit) begin
        fail("link did not come back up");
        return;
      end
      @(posedge wr_clk);
    end
  endtask

  // ===========================================================================
  // Clock ratios
  // ===========================================================================

  // Ratios from 1:1 to 1:3 in either direction, a quarter of them exact
  // integers so that the two clocks stay in phase.
  task automatic pick_clocks();
    realtime base;
    real     ratio;
    base = real'($urandom_range(500, 1500)) / 1000.0;
    if ($urandom_range(3) == 0) begin
      ratio = real'($urandom_range(1, 3));
    end else begin
      ratio = real'($urandom_range(100, 300)) / 100.0;
    end
    if ($urandom_range(1) == 0) begin
      wr_half = base;
      rd_half = base * ratio;
    end else begin
      rd_half = base;
      wr_half = base * ratio;
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int          seed;
  int          episodes;
  int unsigned cycle_limit;

  initial begin
    `LHS_TB_SEED(seed)
    if (!$value$plusargs("episodes=%d", episodes)) begin
      episodes = 60;
    end
    // Resets start high and fall, so every simulator sees the edge
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    wr_valid = 1'b0;
    wr_data  = '0;
    rd_ready = 1'b0;
    pick_clocks();
    #(0.1);
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    #(20.0);
    fork
      begin
        #(fraction_of(wr_half));
        wr_rst_n = 1'b1;
      end
      begin
        #(fraction_of(rd_half));
        rd_rst_n = 1'b1;
      end
    join
    wait_link_up();

    // One episode in five resets a side again while the link is still
    // coming back up from the previous reset.
    for (int episode = 0; episode < episodes; episode++) begin
      pick_clocks();
      wr_percent = $urandom_range(20, 100);
      rd_percent = $urandom_range(10, 100);
      if ($urandom_range(4) == 0) begin
        repeat ($urandom_range(1, 40)) @(posedge wr_clk);
        recovery_resets++;
      end else begin
        wait_link_up();
        repeat ($urandom_range(100, 600)) @(posedge wr_clk);
      end
      case ($urandom_range(4))
        0, 1:    reset_writer($urandom_range(1, 12));
        2, 3:    reset_reader($urandom_range(1, 12));
        default: begin
          fork
            reset_writer($urandom_range(1, 12));
            reset_reader($urandom_range(1, 12));
          join
        end
      endcase
    end
    wait_link_up();

    // Drain without disruptions: every message sent since the last one must arrive
    repeat (300) @(posedge wr_clk);
    wr_enable  = 1'b0;
    rd_percent = 100;
    begin
      realtime limit;
      limit = $realtime + 2000.0 * 2.0 * ((wr_half > rd_half) ? wr_half : rd_half);
      while (wr_valid === 1'b1 || last_id != accepted_msg.size() - 1) begin
        if ($realtime > limit) begin
          fail($sformatf("drain stalled at message %0d of %0d", last_id, accepted_msg.size()));
          break;
        end
        @(posedge rd_clk);
      end
    end
    for (int j = last_id + 1; j < accepted_msg.size(); j++) begin
      if (accepted_disruptions[j] == disruption_time.size()) begin
        fail($sformatf("message %0d never delivered", j));
      end
    end

    $display("sent %0d, delivered %0d, lost to resets %0d, writer resets %0d, reader resets %0d",
             accepted_msg.size(), delivered, excused, wr_resets, rd_resets);
    $display("resets during link recovery %0d", recovery_resets);
    $display("simulated %0t, first-cycle checks %0d, writer full cycles %0d, reader stall cycles %0d",
             $realtime, first_checks, full_cycles, stall_cycles);
    if (delivered < 1000 || wr_resets == 0 || rd_resets == 0 || full_cycles == 0 ||
        stall_cycles == 0 || recovery_resets == 0) begin
      fail("too little traffic or too few resets to judge the test");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    if (!$value$plusargs("cycle_limit=%d", cycle_limit)) begin
      cycle_limit = 2_000_000;
    end
    repeat (cycle_limit) @(posedge wr_clk);
    $fatal(1, "watchdog: no end after %0d writer cycles", cycle_limit);
  end

endmodule
