// =============================================================================
// lhs_tgt_pkg.sv
// Power target and token case tests
// =============================================================================

package lhs_tgt_pkg;

  import lhs_pkg::*;
  import lhs_tb_log_pkg::*;
  import lhs_mbist_tb_pkg::*;
  import lhs_tb_pkg::*;

  timeunit 1ps;
  timeprecision 1ps;

  `include "lhs_tgt_monitor.svh"
  `include "lhs_tgt_tests.svh"

endpackage
