# =============================================================================
# lhs_sched_gates.ys
# lhs_sched reduced to simple gates for fault grading
# =============================================================================

read_slang -D SYNTHESIS -I rtl/common --top lhs_sched \
  rtl/common/lhs_pkg.sv rtl/core/lhs_pwr_price.sv rtl/core/lhs_sched.sv
hierarchy -check -top lhs_sched

synth -flatten -top lhs_sched
dffunmap
abc -g simple
opt_clean -purge
stat
