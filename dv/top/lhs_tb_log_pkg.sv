// =============================================================================
// lhs_tb_log_pkg.sv
// Error and check counting shared by the testbench
// =============================================================================

package lhs_tb_log_pkg;

  timeunit 1ps;
  timeprecision 1ps;

  // ===========================================================================
  // Check bookkeeping
  // ===========================================================================

  int unsigned tb_errors;
  int unsigned tb_checks;
  int unsigned tb_max_errors = 20;

  function automatic void tb_error(string msg);
    tb_errors++;
    $error("%s", msg);
    if (tb_errors >= tb_max_errors) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void tb_check(bit ok, string msg);
    tb_checks++;
    if (!ok) begin
      tb_error(msg);
    end
  endfunction

  function automatic void tb_info(string msg);
    $display("[%0t] %s", $time, msg);
  endfunction

  // ===========================================================================
  // Random values
  // ===========================================================================

  function automatic int unsigned tb_range(int unsigned lo, int unsigned hi);
    if (hi <= lo) begin
      return lo;
    end
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit tb_chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [63:0] tb_rand64();
    return {$urandom, $urandom};
  endfunction

  // splitmix64, a deterministic stream for model-side tables
  function automatic logic [63:0] tb_mix64(logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9e3779b97f4a7c15;
    z = (z ^ (z >> 30)) * 64'hbf58476d1ce4e5b9;
    z = (z ^ (z >> 27)) * 64'h94d049bb133111eb;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [255:0] tb_mix256(logic [63:0] x);
    return {tb_mix64(x ^ 64'h3), tb_mix64(x ^ 64'h2), tb_mix64(x ^ 64'h1), tb_mix64(x)};
  endfunction

endpackage
