// =============================================================================
// lhs_tb_pkg.sv
// Top-level testbench classes
// =============================================================================

package lhs_tb_pkg;

  import lhs_pkg::*;
  import lhs_tb_log_pkg::*;
  import lhs_mbist_tb_pkg::*;

  timeunit 1ps;
  timeprecision 1ps;

  typedef class lhs_session;
  typedef class lhs_mem_steps;
  typedef class lhs_ref_model;

  `include "lhs_tb_func.svh"
  `include "lhs_tb_session.svh"
  `include "lhs_tb_dp.svh"
  `include "lhs_tb_model.svh"
  `include "lhs_tb_apb.svh"
  `include "lhs_tb_axi.svh"
  `include "lhs_tb_pwr.svh"
  `include "lhs_tb_tap.svh"
  `include "lhs_tb_part.svh"
  `include "lhs_tb_scoreboard.svh"
  `include "lhs_tb_env.svh"
  `include "lhs_tb_tests.svh"
  `include "lhs_tb_corner.svh"
  `include "lhs_tb_tests_cover.svh"
  `include "lhs_tb_tests_reset_budget.svh"
  `include "lhs_tb_tests_mem.svh"
  `include "lhs_tb_tests_mem_closure.svh"
  `include "lhs_tb_tests_mem_cover.svh"
  `include "lhs_tb_tests_mem_repair.svh"
  `include "lhs_tb_soak.svh"
  `include "lhs_tb_los_selftest.svh"
  `include "lhs_tb_tests_counts.svh"

endpackage
