# =============================================================================
# eq_sess_check_m13.ys
# Session checker with mutant m13 equal to the original
# =============================================================================

# Run from the repository root: yosys -q dv/mutants/proofs/eq_sess_check_m13.ys

# Original
read_slang -DSYNTHESIS -I rtl/common rtl/common/lhs_pkg.sv rtl/core/lhs_dma_pkg.sv rtl/core/lhs_sess_arb.sv rtl/core/lhs_sess_rules.sv rtl/core/lhs_sess_check.sv --top lhs_sess_check
prep -flatten -top lhs_sess_check
async2sync
rename lhs_sess_check gold
design -stash gold

# Mutant
exec -expect-return 0 -- python3 dv/mutants/proofs/mutant_copy.py --out build/mutants/m13_copy dv/mutants/mutants.csv m13 rtl/core/lhs_sess_check.sv rtl/core/lhs_sess_arb.sv rtl/core/lhs_sess_rules.sv
read_slang -DSYNTHESIS -I rtl/common rtl/common/lhs_pkg.sv rtl/core/lhs_dma_pkg.sv build/mutants/m13_copy/mutant_lhs_sess_arb.sv build/mutants/m13_copy/mutant_lhs_sess_rules.sv build/mutants/m13_copy/mutant_lhs_sess_check.sv --top mutant_lhs_sess_check
prep -flatten -top mutant_lhs_sess_check
async2sync
rename mutant_lhs_sess_check gate
design -stash gate

# Equivalence of every matched signal, then induction over the registers
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct
equiv_status -assert
