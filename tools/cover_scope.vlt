// =============================================================================
// cover_scope.vlt
// Line and branch coverage of the RTL only
// =============================================================================

`verilator_config

// Testbench files are left out by name, because the RTL is reached through
// dv/ in every file list. Their covergroups are still collected.
coverage_off -file "*/tb*.sv"
coverage_off -file "*/lhs_tb_*"
coverage_off -file "*/lhs_tgt_*"
coverage_off -file "*/axi_mem*"
coverage_off -file "*/regs_model_pkg.sv"
coverage_off -file "*/sess_eng_if.sv"
