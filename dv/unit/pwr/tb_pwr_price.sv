// =============================================================================
// tb_pwr_price.sv
// Price pipeline against the pricing formula
// =============================================================================

module tb_pwr_price;
  import lhs_pkg::*;

  localparam int unsigned KEY_W = 32;

  logic                clk;
  logic                rst_n;
  logic [BASE_W-1:0]   base;
  logic [FACTOR_W-1:0] factor;
  logic [DIV_W-1:0]    div;
  logic [KEY_W-1:0]    key_in;
  logic [COST_W-1:0]   cost;
  logic [KEY_W-1:0]    key_out;

  lhs_pwr_price #(
    .KEY_W (KEY_W)
  ) dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .base_i   (base),
    .factor_i (factor),
    .div_i    (div),
    .key_i    (key_in),
    .cost_o   (cost),
    .key_o    (key_out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reset is asserted at time zero, ahead of the rising edge that a simulator
  // may give every clock at time zero
  initial rst_n = 1'b0;

  // ===========================================================================
  // Reference
  // ===========================================================================

  function automatic int unsigned model_price(int unsigned b, int unsigned f, int unsigned d);
    int unsigned rate;
    rate = (256 + d - 1) / d;
    return (b * f * rate + 127) / 128;
  endfunction

  // A memory session at divider d costs ceil(mbase x rate(d) / 16) (MBS-8)
  function automatic int unsigned memory_price(int unsigned mbase, int unsigned d);
    int unsigned rate;
    rate = (256 + d - 1) / d;
    return (mbase * rate + 15) / 16;
  endfunction

  int unsigned expect_q[$];
  int unsigned errors;
  int unsigned checked;
  int unsigned sent;
  int unsigned largest;

  task automatic drive_expect(int unsigned b, int unsigned f, int unsigned d,
                             int unsigned expected);
    base   <= BASE_W'(b);
    factor <= FACTOR_W'(f);
    div    <= DIV_W'(d);
    key_in <= sent + 1;
    expect_q.push_back(expected);
    sent++;
    @(posedge clk);
  endtask

  task automatic drive(int unsigned b, int unsigned f, int unsigned d);
    drive_expect(b, f, d, model_price(b, f, d));
  endtask

  // Compare every result with the price queued for its key
  always @(posedge clk) begin
    if (rst_n && key_out != 0) begin
      if (key_out != checked + 1) begin
        $error("ERROR: key %0d out of order, expected %0d", key_out, checked + 1);
        errors++;
      end else begin
        int unsigned expected;
        expected = expect_q.pop_front();
        if (cost != COST_W'(expected) || expected >= (1 << COST_W)) begin
          $error("ERROR: price %0d, model %0d", cost, expected);
          errors++;
        end
        if (expected > largest) begin
          largest = expected;
        end
      end
      checked++;
    end
  end

  initial begin
    int unsigned seed;
    int unsigned bases[$];
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors  = 0;
    checked = 0;
    sent    = 0;
    largest = 0;
    base    = '0;
    factor  = '0;
    div     = 5'd16;
    key_in  = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Every factor and divider at the corner bases
    bases = '{0, 1, 2, 127, 128, 255, 511, 512, 1000, 1022, 1023};
    foreach (bases[i]) begin
      for (int f = 0; f < 16; f++) begin
        for (int d = DIV_MIN; d <= DIV_MAX; d++) begin
          drive(bases[i], f, d);
        end
      end
    end

    // Every memory base cost at every divider, through the fixed factor
    for (int b = 0; b < 1024; b++) begin
      for (int d = DIV_MIN; d <= DIV_MAX; d++) begin
        drive_expect(b, MEM_FACTOR, d, memory_price(b, d));
      end
    end

    // Random points
    repeat (5000) begin
      drive($urandom_range(0, 1023), $urandom_range(0, 15), $urandom_range(DIV_MIN, DIV_MAX));
    end

    key_in <= '0;
    repeat (4) @(posedge clk);

    if (checked != sent) begin
      $error("ERROR: %0d prices sent, %0d checked", sent, checked);
      errors++;
    end
    if (largest != model_price(1023, 15, 4)) begin
      $error("ERROR: largest price %0d never seen", model_price(1023, 15, 4));
      errors++;
    end
    $display("prices checked: %0d, largest %0d", checked, largest);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "FATAL: %0d errors", errors);
    end
    $finish;
  end

endmodule
