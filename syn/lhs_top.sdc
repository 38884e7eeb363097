# =============================================================================
# lhs_top.sdc
# Constraints for the full subsystem
# =============================================================================

# Times are in picoseconds, the unit of the ASAP7 libraries

# ==============================================================================
# Budgets
# ==============================================================================

set clk_period    3333
set part_period   1667
set tck_period    20000
set in_max_share  0.40
set in_min_share  0.10
set out_max_share 0.40
set out_min_share 0.00
set num_part      24
set num_groups    16
set num_chains    256
set mem_id_w      4
set mem_addr_w    16
set mem_data_w    64
set repair_w      48

# Names of bits lo..hi of a packed port
proc bit_names {name lo hi} {
  set names {}
  for {set i $lo} {$i <= $hi} {incr i} {
    lappend names "${name}\[$i\]"
  }
  return $names
}

# Names of the slice of partition p of a packed port of width bits a partition
proc slice_names {name p width} {
  set first [expr {$p * $width}]
  return [bit_names $name $first [expr {$first + $width - 1}]]
}

# Inputs and outputs of partition p: one bit of each single-bit port, and
# slices of the shift enables, chains and memory ports
proc part_inputs {p} {
  global num_chains mem_data_w
  return [get_ports [concat [bit_names quiesce_ack_i $p $p] \
                            [slice_names chain_out_i $p $num_chains] \
                            [slice_names mem_rdata_i $p $mem_data_w]]]
}

proc part_outputs {p} {
  global num_groups num_chains mem_id_w mem_addr_w mem_data_w repair_w
  set names {}
  foreach name {quiesce_req_o clamp_o part_reset_o scan_en_o capture_full_o capture_half_o
                mem_en_o mem_we_o mem_re_o rep_we_o} {
    lappend names {*}[bit_names $name $p $p]
  }
  lappend names {*}[slice_names shift_en_o  $p $num_groups]
  lappend names {*}[slice_names chain_in_o  $p $num_chains]
  lappend names {*}[slice_names mem_id_o    $p $mem_id_w]
  lappend names {*}[slice_names mem_addr_o  $p $mem_addr_w]
  lappend names {*}[slice_names mem_wdata_o $p $mem_data_w]
  lappend names {*}[slice_names rep_id_o    $p $mem_id_w]
  lappend names {*}[slice_names rep_data_o  $p $repair_w]
  return [get_ports $names]
}

# ==============================================================================
# Clocks
# ==============================================================================

create_clock -name clk -period $clk_period [get_ports clk_i]
create_clock -name tck -period $tck_period [get_ports tck_i]

set part_clocks {}
for {set p 0} {$p < $num_part} {incr p} {
  create_clock -name part_clk_$p -period $part_period [get_ports [bit_names part_clk_i $p $p]]
  lappend part_clocks part_clk_$p
}

# TCK reaches the other clocks only through lhs_hs_sync, whose data is held
# from request until the acknowledge returns, and through lhs_sync. The
# partition clocks reach each other nowhere.
set_clock_groups -asynchronous -name top_tck -group {tck} -group [concat clk $part_clocks]

set part_groups {}
foreach clock $part_clocks {
  lappend part_groups -group $clock
}
set_clock_groups -asynchronous -name top_part {*}$part_groups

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

# Central ports by default, then TAP and partition ports
set in_ports  [all_inputs -no_clocks]
set out_ports [all_outputs]

set_input_delay  -clock clk -max [expr {$in_max_share  * $clk_period}] $in_ports
set_input_delay  -clock clk -min [expr {$in_min_share  * $clk_period}] $in_ports
set_output_delay -clock clk -max [expr {$out_max_share * $clk_period}] $out_ports
set_output_delay -clock clk -min [expr {$out_min_share * $clk_period}] $out_ports

set tck_in  [get_ports {tms_i tdi_i trst_ni}]
set tck_out [get_ports {tdo_o tdo_en_o}]

set_input_delay  -clock tck -max [expr {$in_max_share  * $tck_period}] $tck_in
set_input_delay  -clock tck -min [expr {$in_min_share  * $tck_period}] $tck_in
set_output_delay -clock tck -max [expr {$out_max_share * $tck_period}] $tck_out
set_output_delay -clock tck -min [expr {$out_min_share * $tck_period}] $tck_out

for {set p 0} {$p < $num_part} {incr p} {
  set inputs  [part_inputs $p]
  set outputs [part_outputs $p]
  set_input_delay  -clock part_clk_$p -max [expr {$in_max_share  * $part_period}] $inputs
  set_input_delay  -clock part_clk_$p -min [expr {$in_min_share  * $part_period}] $inputs
  set_output_delay -clock part_clk_$p -max [expr {$out_max_share * $part_period}] $outputs
  set_output_delay -clock part_clk_$p -min [expr {$out_min_share * $part_period}] $outputs
}

# ==============================================================================
# Link crossings
# ==============================================================================

# The central clock and the partition clocks are asynchronous, but they are
# kept out of set_clock_groups, because a clock group outranks set_max_delay
# and would leave the link crossings untimed. Only the links cross between
# them: the FIFO storage read by the far side, the Gray pointers, the
# Gray-coded requests and the reset hold flags into lhs_sync. Every such
# path is held to one engine period without clock latency, which is one
# destination period towards the engine and keeps the skew of every Gray bus
# under one engine period in both directions.
for {set p 0} {$p < $num_part} {incr p} {
  set_max_delay -ignore_clock_latency $part_period \
    -from [get_clocks clk] -to [get_clocks part_clk_$p]
  set_max_delay -ignore_clock_latency $part_period \
    -from [get_clocks part_clk_$p] -to [get_clocks clk]
}

# ==============================================================================
# Resets
# ==============================================================================

# Reset inputs enter lhs_reset_sync, which takes assertion asynchronously
# and releases on its own clock.
set_false_path -from [get_ports {rst_ni trst_ni part_rst_ni[*] part_por_ni[*]}]

# Reset trees are built in layout. Before placement the reset nets have no
# buffers, so recovery and removal are left to the timing after placement.
if {[info exists lhs_pre_placement] && $lhs_pre_placement} {
  set_false_path -to [all_registers -async_pins]
}
