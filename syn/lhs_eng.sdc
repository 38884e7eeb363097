# =============================================================================
# lhs_eng.sdc
# Constraints for one partition engine alone
# =============================================================================

# Times are in picoseconds, the unit of the ASAP7 libraries

# ==============================================================================
# Budgets
# ==============================================================================

set clk_period    1667
set tck_period    20000
set in_max_share  0.40
set in_min_share  0.10
set out_max_share 0.40
set out_min_share 0.00

# ==============================================================================
# Clocks
# ==============================================================================

# clk_i of the engine is its partition clock part_clk_i[p]
create_clock -name clk -period $clk_period [get_ports clk_i]
create_clock -name tck -period $tck_period [get_ports tck_i]

# The only crossing inside the engine is the debug snapshot, which passes
# lhs_hs_sync: its data is held from request until the acknowledge returns,
# and its request and acknowledge pass lhs_sync.
set_clock_groups -asynchronous -name eng_async -group {clk} -group {tck}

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

# Every port is timed against the engine clock by default: the link, the
# partition sequencing, scan and chain ports, and the memory and repair ports.
# The debug segment ports follow against TCK.
set in_ports  [all_inputs -no_clocks]
set out_ports [all_outputs]

set_input_delay  -clock clk -max [expr {$in_max_share  * $clk_period}] $in_ports
set_input_delay  -clock clk -min [expr {$in_min_share  * $clk_period}] $in_ports
set_output_delay -clock clk -max [expr {$out_max_share * $clk_period}] $out_ports
set_output_delay -clock clk -min [expr {$out_min_share * $clk_period}] $out_ports

# mem_rdata_i ends at the input register of the memory BIST compare, behind
# only its load enable, so it keeps the default budget above.

# Debug segment
set tck_in  [get_ports {dbg_req_i[*] trst_ni}]
set tck_out [get_ports dbg_tdo_o]

set_input_delay  -clock tck -max [expr {$in_max_share  * $tck_period}] $tck_in
set_input_delay  -clock tck -min [expr {$in_min_share  * $tck_period}] $tck_in
set_output_delay -clock tck -max [expr {$out_max_share * $tck_period}] $tck_out
set_output_delay -clock tck -min [expr {$out_min_share * $tck_period}] $tck_out

# ==============================================================================
# Link crossings
# ==============================================================================

# down_fwd_i and up_fwd_o are link_fwd_t bundles, with the storage in bits
# 300 to 13, the Gray pointer in 12 to 10, the requests in 9 to 2 and the
# reset hold flags in 1 and 0. down_bwd_o and up_bwd_i are link_bwd_t bundles
# with the same low 13 bits. Every field but the storage enters lhs_sync on
# the far side.
#
# The link inputs come from the central clock but are timed against the
# engine clock with the input delay above. The engine's share of each
# crossing is therefore the 60% of one engine period left after the 40% that
# the writer and the wiring take, and lhs_top.sdc bounds the whole crossing.
# The link outputs are register outputs and are timed the same way against
# the engine clock, which is the faster of the two.

# ==============================================================================
# Resets
# ==============================================================================

# Reset inputs enter lhs_reset_sync, which takes assertion asynchronously
# and releases on its own clock.
set_false_path -from [get_ports {rst_ni por_ni trst_ni}]

# Reset trees are built in layout. Before placement the reset nets have no
# buffers, so recovery and removal are left to the timing after placement.
if {[info exists lhs_pre_placement] && $lhs_pre_placement} {
  set_false_path -to [all_registers -async_pins]
}
