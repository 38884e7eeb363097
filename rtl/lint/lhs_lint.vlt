// =============================================================================
// lhs_lint.vlt
// Lint waivers for Verilator
// =============================================================================

`verilator_config

// The packages hold the project's shared sizes and types. A build of one unit
// uses only some of them, so unused package parameters are expected.
lint_off -rule UNUSEDPARAM -file "*lhs_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*lhs_tables_pkg.sv"

// The disable clause of every concurrent assertion reads the asynchronous
// reset at the clock edge, which is reported as a synchronous use of the
// reset net. Only the assertions do this.
lint_off -rule SYNCASYNCNET
