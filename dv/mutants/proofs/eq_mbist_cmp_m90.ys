# =============================================================================
# eq_mbist_cmp_m90.ys
# Compare pipeline with mutant m90 equal to the original
# =============================================================================

# Run from the repository root: yosys -q dv/mutants/proofs/eq_mbist_cmp_m90.ys

# Original
read_slang -DSYNTHESIS -I rtl/common rtl/common/lhs_pkg.sv rtl/eng/lhs_mbist_cmp.sv --top lhs_mbist_cmp
prep -flatten -top lhs_mbist_cmp
async2sync
rename lhs_mbist_cmp gold
design -stash gold

# Mutant
exec -expect-return 0 -- python3 dv/mutants/proofs/mutant_copy.py --out build/mutants/m90_copy dv/mutants/mutants.csv m90 rtl/eng/lhs_mbist_cmp.sv
read_slang -DSYNTHESIS -I rtl/common rtl/common/lhs_pkg.sv build/mutants/m90_copy/mutant_lhs_mbist_cmp.sv --top mutant_lhs_mbist_cmp
prep -flatten -top mutant_lhs_mbist_cmp
async2sync
rename mutant_lhs_mbist_cmp gate
design -stash gate

# Equivalence of every matched signal, then induction over the registers
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct
equiv_status -assert
