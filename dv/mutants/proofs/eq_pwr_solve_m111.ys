# =============================================================================
# eq_pwr_solve_m111.ys
# AIG of the m111 miter for the ABC prover
# =============================================================================

# Run from this folder, then prove with: yosys-abc -c "read_aiger
# eq_pwr_solve_m111.aig; dprove". The output is the mismatch flag.
read_slang -G NUM_SESS=4 ../../../rtl/common/lhs_pkg.sv ../../../rtl/core/lhs_pwr_solve.sv eq_pwr_solve_m111_miter.sv --top eq_pwr_solve_m111_miter -I../../../rtl/common
prep -top eq_pwr_solve_m111_miter
flatten
async2sync
chformal -remove
setundef -zero
opt -nosdff -nodffe
techmap
opt -fast -nosdff -nodffe
dffunmap
abc -g AND
aigmap
dffunmap
setundef -init -zero
write_aiger -zinit eq_pwr_solve_m111.aig
