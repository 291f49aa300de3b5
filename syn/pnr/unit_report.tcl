# Sign-off figures of one routed unit, written to unit_report/ among the flow's reports

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
source_env_var_if_exists PRE_FINAL_REPORT_TCL
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set out_dir $::env(REPORTS_DIR)/unit_report
file delete -force $out_dir
file mkdir $out_dir

# Worst paths at each corner
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 1 -digits 2 \
    > $out_dir/setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 1 -digits 2 \
    > $out_dir/hold_$corner.rpt
}

# Constraint gaps in each corner's mode: a port without a min or max delay, an untimed endpoint,
# a loop or an unclocked register. The constraints as timed go beside them, for the port count.
foreach corner $::env(CORNERS) {
  set_mode $corner
  check_setup -verbose > $out_dir/check_setup_$corner.rpt
  write_sdc $out_dir/constraints_$corner.sdc
}
set_mode [lindex $::env(CORNERS) 0]

# Drivers that the extracted parasitics miss. An unused output (a carry or macro output with no
# net or no load) is harmless, so only drivers with loads, with part of their parasitics or
# that cannot be found are counted.
report_parasitic_annotation -report_unannotated > $out_dir/parasitics.rpt
set block [ord::get_db_block]
set unannotated_loads 0
set partial 0
set channel [open $out_dir/parasitics.rpt]
foreach line [split [read $channel] "\n"] {
  set pin [string map {\\ {}} [string trim $line]]
  if { $pin eq "" } {
    continue
  } elseif { [string match "Found * partially unannotated drivers." $pin] } {
    set partial 1
    continue
  } elseif { [string match "Found * unannotated drivers." $pin] } {
    continue
  }
  set slash [string last / $pin]
  set inst [$block findInst [string range $pin 0 [expr {$slash - 1}]]]
  set iterm [expr {$inst eq "NULL" ? "NULL" : [$inst findITerm [string range $pin [expr {$slash + 1}] end]]}]
  if { $partial || $iterm eq "NULL" } {
    incr unannotated_loads
    continue
  }
  set net [$iterm getNet]
  if { $net ne "NULL" && [llength [$net getITerms]] + [llength [$net getBTerms]] > 1 } {
    incr unannotated_loads
  }
}
close $channel

report_design_area > $out_dir/area.rpt

# Cells, with fillers, taps and decaps counted apart. The area of the standard cells leaves out
# those three and the macros, which have an area of their own.
set dbu [$block getDbUnitsPerMicron]
set logic_cells 0
set physical_cells 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if { [regexp {^(FILLER|TAPCELL|DECAP)} [$master getName]] } {
    incr physical_cells
  } elseif { [$master isBlock] } {
    incr logic_cells
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr logic_cells
    set cell_area [expr {$cell_area + $area}]
  }
}

# A signal net with two or more pins and no wire at all is unrouted
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}

# One path through a macro's outputs at each corner, after the list of libraries read. The list
# names every library of the run, so it shows that each corner's copies were read, not which copy
# a corner bound.
set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [$inst getName]
  }
}
if { [llength $macros] > 0 } {
  set macro_outputs [get_pins -of_objects [get_cells [lindex $macros 0]] -filter "direction == output"]
  foreach corner $::env(CORNERS) {
    set report [open $out_dir/macro_$corner.rpt w]
    foreach lib [get_libs *] {
      puts $report "library [get_full_name $lib]"
    }
    close $report
    report_checks -through $macro_outputs -path_delay max -corner $corner -digits 2 \
      >> $out_dir/macro_$corner.rpt
  }
}

# Signal ports by direction
set ports [open $out_dir/ports.txt w]
foreach bterm [$block getBTerms] {
  if { [$bterm getSigType] ni {POWER GROUND} } {
    puts $ports "[string tolower [$bterm getIoType]] [$bterm getName]"
  }
}
close $ports

set wiring_faults [check_wiring]

set summary [open $out_dir/summary.txt w]
puts $summary "cells $logic_cells"
puts $summary "physical_cells $physical_cells"
puts $summary "macros [llength $macros]"
puts $summary "unrouted_nets $unrouted"
puts $summary "wiring_faults $wiring_faults"
puts $summary "unannotated_loaded_drivers $unannotated_loads"
puts $summary [format "cell_area_um2 %.3f" $cell_area]
puts $summary [format "macro_area_um2 %.3f" $macro_area]
close $summary
