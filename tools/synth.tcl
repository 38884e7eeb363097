# =============================================================================
# synth.tcl
# gatesyn script: one block to ASAP7 gates
# =============================================================================

# gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS LIB..
# The cell libraries come first and the macro libraries last, because the
# first library read sets the units.
lassign $argv top file_list sdc_file out_dir threads
set libraries [lrange $argv 5 end]

# ==============================================================================
# File lists
# ==============================================================================

# Expands a file list with -F (relative to the list), -f (relative to the
# working folder) and +incdir+ lines into the lists of sources and folders.
proc expand_list {path sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set base [file dirname $path]
  set channel [open $path r]
  set text [read $channel]
  close $channel

  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-F\s+(\S+)$} $line -> child]} {
      expand_list [file join $base $child] sources includes
    } elseif {[regexp {^-f\s+(\S+)$} $line -> child]} {
      expand_list $child sources includes
    } elseif {[regexp {^\+incdir\+(.+)$} $line -> folders]} {
      foreach folder [split [string trimright $folders +] +] {
        lappend includes [file normalize [file join $base $folder]]
      }
    } else {
      lappend sources [file normalize [file join $base $line]]
    }
  }
}

set sources  {}
set includes {}
expand_list $file_list sources includes

# ==============================================================================
# Libraries and design
# ==============================================================================

set_thread_count $threads

foreach library $libraries {
  read_liberty $library
}

# The platform's own list of cells that layout does not take
set_dont_use [get_lib_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}]

# A reporting run keeps the named units apart, so cells and registers can be
# counted per unit. Its netlist is not the one laid out.
if {[info exists ::env(SYNTH_KEEP_UNITS)] && $::env(SYNTH_KEEP_UNITS) ne ""} {
  set_keep_hierarchy {*}$::env(SYNTH_KEEP_UNITS)
}

# The units named here keep the ports of their text and no logic crosses
# their borders, so the equivalence check can take them one at a time. This
# netlist is the one laid out.
if {[info exists ::env(SYNTH_UNIT_BORDERS)] && $::env(SYNTH_UNIT_BORDERS) ne ""} {
  set_keep_hierarchy -in_place {*}$::env(SYNTH_UNIT_BORDERS)
}

set read_options [list -top $top]
foreach folder [lsort -unique $includes] {
  lappend read_options -include $folder
}
read_rtl {*}$read_options {*}$sources

# A register keeps the polarity of its RTL, so the equivalence check can
# pair registers by name.
set_design_rules -same_polarity

# ==============================================================================
# Constraints and synthesis
# ==============================================================================

# The constraints leave recovery and removal to layout when this is set
set lhs_pre_placement 1
read_sdc $sdc_file

synthesize -stages [file join $out_dir stages]

write_netlist [file join $out_dir ${top}.v]

# ==============================================================================
# Reports
# ==============================================================================

puts "=== Results $top"
report_results
report_design_area

puts "=== Worst setup slack per clock"
foreach clock [all_clocks] {
  set name [get_name $clock]
  set worst 1e30
  foreach pin [all_registers -clock $clock -data_pins] {
    set slack [get_property $pin slack_max]
    if {$slack < $worst} {
      set worst $slack
    }
  }
  if {$worst >= 1e29} {
    puts [format "%-8s untimed" $name]
  } else {
    puts [format "%-8s %9.1f ps" $name $worst]
  }
}

puts "=== Cell usage"
report_cell_usage

# Every endpoint within 100 ps of failing, then the worst paths in full
puts "=== Endpoints under 100 ps of slack"
report_checks -path_count 5000 -slack_max 100 -format end

puts "=== Worst paths"
report_checks -group_path_count 1 -path_count 3
