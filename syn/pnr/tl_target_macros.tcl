# Register file columns of tl_target

source [file join [file dirname $::env(MACRO_PLACEMENT_TCL)] macro_grid.tcl]
set pair_gap 1.0

proc snap {value grid} {
  return [expr {round($value / $grid) * $grid}]
}

proc macro_x {x orientation} {
  global snap_x r0_shift
  if { $orientation eq "R0" } {
    return [expr {[snap [expr {$x - $r0_shift}] $snap_x] + $r0_shift}]
  }
  return [snap $x $snap_x]
}

proc macro_named {block name} {
  set inst [$block findInst $name]
  if { $inst eq "NULL" || ![[$inst getMaster] isBlock] } {
    error "tl_target macros: no macro $name"
  }
  return $inst
}

# Instance names keep the escaped brackets of the netlist
proc macro_path {memory row column size} {
  return "$memory.g_macros.g_row\\\[$row\\\].g_column\\\[$column\\\].g_$size.u_macro"
}

proc line_buffer {column row} {
  return [macro_path u_inbound.u_line_buffer $row $column 128x64]
}

proc header_fifo {column row} {
  return [macro_path u_inbound.u_hdr_fifo.u_ram $row $column 128x64]
}

proc atomic_data {column} {
  return [macro_path u_atomic_data 0 $column 64x64]
}

proc response_line {column} {
  return [macro_path u_rsp.u_line_fifo.u_ram 0 $column 32x46]
}

# Columns from left to right. Pins face left in R0 and right in MY, so the columns stand back
# to back in pairs and every pin looks into a channel of standard cells. The two rows of one
# line buffer column share their write data and are stacked.
set columns {}
lappend columns [list R0 [list [line_buffer 0 0] [line_buffer 0 1] [line_buffer 1 0] \
  [line_buffer 1 1] [header_fifo 0 0]]]
lappend columns [list MY [list [line_buffer 2 0] [line_buffer 2 1] [line_buffer 3 0] \
  [line_buffer 3 1] [header_fifo 0 1]]]
lappend columns [list R0 [list [line_buffer 4 0] [line_buffer 4 1] [line_buffer 5 0] \
  [line_buffer 5 1] [header_fifo 1 0]]]
lappend columns [list MY [list [line_buffer 6 0] [line_buffer 6 1] [line_buffer 7 0] \
  [line_buffer 7 1] [header_fifo 1 1]]]
lappend columns [list R0 [list [line_buffer 8 0] [line_buffer 8 1] [atomic_data 0] \
  [atomic_data 1] [response_line 0] [response_line 1]]]
set last_column {}
for {set column 2} {$column < 12} {incr column} {
  lappend last_column [response_line $column]
}
lappend columns [list MY $last_column]

# Channel widths follow the pin count on their edges: the left edge, the two channels between
# the pairs and the right edge, roughly 1:2:2:1.5
set channel_shares {0.16 0.30 0.32 0.22}

set column_widths {}
foreach column $columns {
  set width 0.0
  foreach name [lindex $column 1] {
    set master [[macro_named $block $name] getMaster]
    set width [expr {max($width, double([$master getWidth]) / $dbu)}]
  }
  lappend column_widths $width
}

set macro_width [expr {[::tcl::mathop::+ {*}$column_widths] + 3 * $pair_gap}]
set free_width [expr {$core_ux - $core_lx - $macro_width}]
if { $free_width < 80.0 } {
  error "tl_target macros: the core leaves only $free_width um for the channels"
}

# Place column by column
set x [expr {$core_lx + [lindex $channel_shares 0] * $free_width}]
set core_height [expr {$core_uy - $core_ly}]
foreach column $columns width $column_widths index {0 1 2 3 4 5} {
  lassign $column orientation names
  set insts {}
  set stack_height 0.0
  foreach name $names {
    set inst [macro_named $block $name]
    lappend insts $inst
    set stack_height [expr {$stack_height + double([[$inst getMaster] getHeight]) / $dbu}]
  }
  set gap [expr {($core_height - $stack_height) / ([llength $insts] + 1)}]
  if { $gap < 1.0 } {
    error "tl_target macros: column $index does not fit the core height"
  }

  set y [expr {$core_ly + $gap}]
  foreach inst $insts {
    set master [$inst getMaster]
    set height [expr {double([$master getHeight]) / $dbu}]
    place_macro -macro_name [$inst getName] \
      -location [list [format %.3f [macro_x $x $orientation]] [format %.3f [snap $y $m4_pitch]]] \
      -orientation $orientation -exact
    $inst setPlacementStatus FIRM
    set y [expr {$y + $height + $gap}]
  }

  # Back to back inside a pair, a channel after each pair
  set x [expr {$x + $width}]
  if { $index % 2 == 0 } {
    set x [expr {$x + $pair_gap}]
  } elseif { $index < 5 } {
    set x [expr {$x + [lindex $channel_shares [expr {($index + 1) / 2}]] * $free_width}]
  }
}
