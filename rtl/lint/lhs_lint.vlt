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

// The session table uses only the state and held fields of ISO_STATUS.
lint_off -rule UNUSEDSIGNAL -file "*lhs_sess_row.sv" -match "*'iso_msg'*"

// A row reads only the status of a logic session's RESULT words, the
// outcome and index of a memory result, and the index and word of REPAIR.
lint_off -rule UNUSEDSIGNAL -file "*lhs_sess_row.sv" -match "*'result_record'*"
lint_off -rule UNUSEDSIGNAL -file "*lhs_sess_rec.sv" -match "*'held'*"
lint_off -rule UNUSEDSIGNAL -file "*lhs_sess_rec.sv" -match "*'arriving'*"
lint_off -rule UNUSEDSIGNAL -file "*lhs_sess_rec.sv" -match "*'repair_msg'*"

// The descriptor check reads only the fields that a word is checked on.
lint_off -rule UNUSEDSIGNAL -file "*lhs_sess_rules.sv" -match "*'sel_w0'*"
lint_off -rule UNUSEDSIGNAL -file "*lhs_sess_rules.sv" -match "*'beat_w0'*"
lint_off -rule UNUSEDSIGNAL -file "*lhs_sess_rules.sv" -match "*'beat_w1'*"
