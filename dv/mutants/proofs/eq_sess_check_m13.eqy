# =============================================================================
# eq_sess_check_m13.eqy
# Session checker with mutant m13 equal to the original
# =============================================================================

# Run from the repository root:
#   eqy -f dv/mutants/proofs/eq_sess_check_m13.eqy -d build/mutants/eq_m13

[gold]
read_slang -DSYNTHESIS -I rtl/common rtl/common/lhs_pkg.sv rtl/core/lhs_sess_arb.sv rtl/core/lhs_sess_check.sv --top lhs_sess_check
prep -top lhs_sess_check
async2sync

[gate]
exec -expect-return 0 -- python3 dv/mutants/proofs/mutant_copy.py --out build/mutants/m13_copy dv/mutants/mutants.csv m13 rtl/core/lhs_sess_check.sv rtl/core/lhs_sess_arb.sv
read_slang -DSYNTHESIS -I rtl/common rtl/common/lhs_pkg.sv build/mutants/m13_copy/mutant_lhs_sess_arb.sv build/mutants/m13_copy/mutant_lhs_sess_check.sv --top mutant_lhs_sess_check
prep -top mutant_lhs_sess_check
rename mutant_lhs_sess_check lhs_sess_check
async2sync

[strategy sat]
use sat
depth 5
