# =============================================================================
# lhs_core.sdc
# Constraints for the central controller alone
# =============================================================================

# Times are in picoseconds, the unit of the ASAP7 libraries

# ==============================================================================
# Budgets
# ==============================================================================

set clk_period    3333
set tck_period    20000
set in_max_share  0.40
set in_min_share  0.10
set out_max_share 0.40
set out_min_share 0.00

# ==============================================================================
# Clocks
# ==============================================================================

create_clock -name clk -period $clk_period [get_ports clk_i]
create_clock -name tck -period $tck_period [get_ports tck_i]

# The TAP reaches the registers through lhs_hs_sync, whose data is held from
# request until the acknowledge returns, and the lock and busy flags pass
# lhs_sync. No other signal crosses between the two clocks.
set_clock_groups -asynchronous -name core_async -group {clk} -group {tck}

# Mission mode is timed. Scan shift runs at a slow test clock and is timed
# by the test flow, not here.
set_case_analysis 0 [get_ports test_en_i]

# ==============================================================================
# Port environment
# ==============================================================================

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# ==============================================================================
# Port delays
# ==============================================================================

set in_ports  [all_inputs -no_clocks]
set out_ports [all_outputs]

set_input_delay  -clock clk -max [expr {$in_max_share  * $clk_period}] $in_ports
set_input_delay  -clock clk -min [expr {$in_min_share  * $clk_period}] $in_ports
set_output_delay -clock clk -max [expr {$out_max_share * $clk_period}] $out_ports
set_output_delay -clock clk -min [expr {$out_min_share * $clk_period}] $out_ports

# TAP and debug segments. TDO leaves on the falling edge of TCK, so it has
# half a period less to meet its output delay.
set tck_in  [get_ports {tms_i tdi_i trst_ni dbg_tdo_i[*]}]
set tck_out [get_ports {tdo_o tdo_en_o dbg_req_o[*]}]

set_input_delay  -clock tck -max [expr {$in_max_share  * $tck_period}] $tck_in
set_input_delay  -clock tck -min [expr {$in_min_share  * $tck_period}] $tck_in
set_output_delay -clock tck -max [expr {$out_max_share * $tck_period}] $tck_out
set_output_delay -clock tck -min [expr {$out_min_share * $tck_period}] $tck_out

# ==============================================================================
# Link crossings
# ==============================================================================

# Each port holds one bundle per link, with bundle p in bits p * width to
# p * width + width - 1. down_fwd_o and up_fwd_i are link_fwd_t bundles of
# 301 bits, with the storage in bits 300 to 13, the Gray pointer in 12 to 10,
# the requests in 9 to 2 and the reset hold flags in 1 and 0. down_bwd_i and
# up_bwd_o are link_bwd_t bundles of 13 bits with the same low 13 bits. Every
# field but the storage enters lhs_sync on the far side.
#
# The bundles are timed against the central clock with the port delays
# above. The engine reads the outputs against its own clock, which
# lhs_eng.sdc and lhs_top.sdc cover.

# ==============================================================================
# Resets
# ==============================================================================

# Reset inputs enter lhs_reset_sync, which takes assertion asynchronously
# and releases on its own clock.
set_false_path -from [get_ports {rst_ni trst_ni}]

# Reset trees are built in layout. Before placement the reset nets have no
# buffers, so recovery and removal are left to the timing after placement.
if {[info exists lhs_pre_placement] && $lhs_pre_placement} {
  set_false_path -to [all_registers -async_pins]
}
