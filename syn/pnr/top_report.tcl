# Sign-off figures of the routed block, and the worst paths between its units

source [file join [file dirname [info script]] unit_report.tcl]

# Registers and macros by unit, the unit being the first part of the instance name
set unit_cells [dict create]
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  set dot [string first . $name]
  if { $dot > 0 } {
    dict lappend unit_cells [string range $name 0 [expr {$dot - 1}]] $cell
  }
}
foreach name $macros {
  set dot [string first . $name]
  if { $dot > 0 } {
    dict lappend unit_cells [string range $name 0 [expr {$dot - 1}]] [get_cells $name]
  }
}

# The worst paths into each unit from the block's inputs and the other units, and from the units
# to the block's outputs, one path per end point
set path_count 20
proc write_paths {channel corner check path_ends} {
  foreach path_end $path_ends {
    puts $channel [format "%s %s %.2f %s %s" $corner $check [get_property $path_end slack] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}

set channel [open $out_dir/unit_paths.txt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    foreach unit [dict keys $unit_cells] {
      set others [all_inputs]
      dict for {other cells} $unit_cells {
        if { $other ne $unit } {
          lappend others {*}$cells
        }
      }
      write_paths $channel $corner $check [find_timing_paths -from $others \
        -to [dict get $unit_cells $unit] -path_delay $delay -corner $corner \
        -group_path_count $path_count -endpoint_path_count 1]
    }
    write_paths $channel $corner $check [find_timing_paths -to [all_outputs] \
      -path_delay $delay -corner $corner -group_path_count $path_count -endpoint_path_count 1]
  }
}
close $channel
