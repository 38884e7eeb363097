// =============================================================================
// tb_lhs_eng_record.sv
// Stall and throttle counters of the engine record
// =============================================================================

module tb_lhs_eng_record;
  import lhs_pkg::*;
  import lhs_tb_log_pkg::*;

  localparam int unsigned PART = 3;
  localparam int unsigned COUNT_MAX = 65535;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               start;
  logic               grant;
  logic               end_session;
  logic               abort;
  logic               arm;
  logic               arm_blocked;
  logic               arm_paused;
  logic               self_paused;
  rate_t              rate_req;
  logic               apply;
  rate_t              rate_in_force;
  logic               self_pause;
  logic               stalled;
  lhs_record_t        record;
  logic        [63:0] mem_beat;

  always #1 clk = ~clk;

  lhs_eng_record #(
    .PART(PART)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .start_i        (start),
    .grant_i        (grant),
    .end_i          (end_session),
    .abort_i        (abort),
    .arm_i          (arm),
    .arm_blocked_i  (arm_blocked),
    .arm_paused_i   (arm_paused),
    .self_paused_i  (self_paused),
    .rate_req_i     (rate_req),
    .apply_i        (apply),
    .rate_in_force_i(rate_in_force),
    .self_pause_o   (self_pause),
    .stalled_o      (stalled),
    .flush_run_i    (1'b0),
    .flush_pass_i   (1'b0),
    .flush_chain_i  ('0),
    .fail_i         (1'b0),
    .fail_window_i  ('0),
    .windows_i      ('0),
    .patterns_i     ('0),
    .misr_i         ('0),
    .tag_i          ('0),
    .record_o       (record),
    .mem_beat_o     (mem_beat)
  );

  task automatic cycle();
    @(posedge clk);
    #0.1;
  endtask

  // One blocked pattern boundary, resolved after `wait_cycles` cycles
  task automatic stall_once(int unsigned wait_cycles);
    arm         = 1'b1;
    arm_blocked = 1'b1;
    repeat (wait_cycles) cycle();
    arm_blocked = 1'b0;
    arm         = 1'b0;
    cycle();
  endtask

  // A lowered rate applied while the session runs is a throttle
  task automatic throttle_once();
    rate_req.div      = 5'd16;
    rate_in_force.div = 5'd8;
    apply             = 1'b1;
    cycle();
    apply             = 1'b0;
    rate_in_force.div = 5'd16;
    rate_req.div      = 5'd8;
    cycle();
    rate_in_force.div = 5'd8;
  endtask

  initial begin
    int unsigned first_pause;

    start         = 1'b0;
    grant         = 1'b0;
    end_session   = 1'b0;
    abort         = 1'b0;
    arm           = 1'b0;
    arm_blocked   = 1'b0;
    arm_paused    = 1'b0;
    self_paused   = 1'b0;
    rate_req      = '{pause: 1'b0, div: 5'd8};
    rate_in_force = '{pause: 1'b0, div: 5'd8};
    apply         = 1'b0;
    repeat (4) cycle();
    rst_n = 1'b1;
    cycle();

    // Session start clears the counters
    start = 1'b1;
    cycle();
    start = 1'b0;
    grant = 1'b1;
    cycle();
    grant = 1'b0;
    tb_check(record.stalls == '0 && record.throttles == '0,
             "counters not cleared at the session start");
    tb_check(record.part == PART_W'(PART), $sformatf(
             "record part %0d, expected %0d", record.part, PART));

    // PAR-22: the self pause comes once the stall has lasted the divider
    arm         = 1'b1;
    arm_blocked = 1'b1;
    first_pause = 0;
    for (int unsigned n = 1; n <= 20 && first_pause == 0; n++) begin
      cycle();
      if (self_pause) begin
        first_pause = n;
      end
    end
    tb_check(first_pause == 9, $sformatf(
             "self pause %0d cycles into a stall at divider 8, 9 expected", first_pause));
    tb_check(stalled, "stall not shown while the boundary is blocked");

    // A resume that finds the data still missing pauses again at once, and
    // keeps the one stall however often it repeats
    for (int unsigned n = 0; n < 40; n++) begin
      arm_paused = 1'b1;
      cycle();
      tb_check(!self_pause, "self pause requested while paused");
      arm_paused = 1'b0;
      #0.1;
      tb_check(self_pause, $sformatf(
               "no self pause at resume %0d with the boundary still blocked", n));
      cycle();
    end
    tb_check(record.stalls == 16'd1, $sformatf(
             "%0d stalls after repeated resumes of one boundary", record.stalls));
    arm_blocked = 1'b0;
    arm         = 1'b0;
    cycle();
    tb_check(!stalled, "stall still shown after the boundary was resolved");
    tb_check(record.stalls == 16'd1, $sformatf(
             "%0d stalls after one blocked boundary", record.stalls));

    // One stall per blocked boundary, however long, saturating at 65,535
    for (int unsigned n = 2; n <= COUNT_MAX + 3; n++) begin
      stall_once(1 + (n % 3));
      if (n == 1000 || n == COUNT_MAX - 1 || n == COUNT_MAX || n == COUNT_MAX + 3) begin
        automatic int unsigned want = (n > COUNT_MAX) ? COUNT_MAX : n;
        tb_check(record.stalls == 16'(want), $sformatf(
                 "%0d stalls after %0d blocked boundaries, %0d expected", record.stalls, n, want));
      end
    end

    // Throttles count lowered rates and saturate as well
    for (int unsigned n = 1; n <= COUNT_MAX + 2; n++) begin
      throttle_once();
      if (n == 1 || n == COUNT_MAX || n == COUNT_MAX + 2) begin
        automatic int unsigned want = (n > COUNT_MAX) ? COUNT_MAX : n;
        tb_check(record.throttles == 16'(want), $sformatf(
                 "%0d throttles after %0d lowered rates, %0d expected", record.throttles, n, want));
      end
    end
    tb_check(mem_beat[47:32] == record.throttles && mem_beat[63:48] == '0, $sformatf(
             "memory record beat %016h does not carry the throttles alone", mem_beat));

    end_session = 1'b1;
    cycle();
    end_session = 1'b0;
    cycle();

    if (tb_errors == 0 && tb_checks > 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
