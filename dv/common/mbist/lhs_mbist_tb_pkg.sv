// =============================================================================
// lhs_mbist_tb_pkg.sv
// Memory BIST fault models, collar and reference model
// =============================================================================

// Compile lhs_pkg, lhs_tb_log_pkg and lhs_tb_mem_if.sv ahead of this package.

package lhs_mbist_tb_pkg;

  timeunit 1ps;
  timeprecision 1ps;

  import lhs_pkg::*;

  typedef class lhs_mem_model;

  `include "lhs_mem_model.svh"
  `include "lhs_mem_desc.svh"
  `include "lhs_mem_collar.svh"
  `include "lhs_mbist_ref.svh"

endpackage
