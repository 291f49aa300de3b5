# Macro floorplan of the tracker

# The 59 register files stand in twelve columns. Every pin of a macro is on one long edge, so the
# columns go back to back in pairs (R0 with its pins to the left, then MY with its pins to the
# right) and every pin edge looks into a channel of standard cells.
#
# Each column is split into a lower and an upper stack around a corridor across the middle of the
# core. Wires cannot cross a macro below M5, and over full-height columns the global router found
# M6 alone short of tracks for the horizontal traffic.
#
# The macros are never flipped in y and their corners sit on the M4 grid, because only then are
# the pins on the M4 tracks.

set column_count 12
set pair_gap 0.864
set stack_gap 0.576
set edge_gap 4.32
set corridor 40.0

# Channel widths follow the pin edges that face them: one at the core edges, two inside
set channel_shares {1 2 2 2 2 2 1}

source [file join [file dirname $::env(MACRO_PLACEMENT_TCL)] macro_grid.tcl]
set snap_y $m4_pitch

proc macro_height {inst dbu} {
  return [expr {double([[$inst getMaster] getHeight]) / $dbu}]
}

# Macros by memory, tile column and tile row
set order {u_rsp_buf g_port.0 g_port.1 g_port.2 g_port.3 u_read_table_a u_read_table_b u_line_map}
set tiles [dict create]
set macro_count 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  set pattern {^(.*)\.g_macros\.g_row\\?\[(\d+)\\?\]\.g_column\\?\[(\d+)\\?\]}
  if { ![regexp $pattern $name -> memory row column] } {
    error "tl_tracker_macros: macro $name is no memory tile"
  }
  if { [regexp {^g_port\\?\[(\d+)\\?\]} $memory -> port] } {
    set memory g_port.$port
  }
  if { [lsearch -exact $order $memory] < 0 } {
    error "tl_tracker_macros: macro $name belongs to no known memory"
  }
  dict lappend tiles $memory [list $column $row $inst]
  incr macro_count
}

# One list, memory by memory, and within a memory column by column, so that the rows that share
# a data slice stand one above the other
set macros {}
set total_height 0.0
foreach memory $order {
  if { ![dict exists $tiles $memory] } {
    error "tl_tracker_macros: no macros of $memory"
  }
  foreach tile [lsort -integer -index 0 [lsort -integer -index 1 [dict get $tiles $memory]]] {
    set inst [lindex $tile 2]
    lappend macros $inst
    set total_height [expr {$total_height + [macro_height $inst $dbu] + $stack_gap}]
  }
}

# Columns filled in turn, each to the mean height of what is left
set columns {}
set current {}
set current_height 0.0
set left_height $total_height
set target [expr {$left_height / $column_count}]
foreach inst $macros {
  set height [expr {[macro_height $inst $dbu] + $stack_gap}]
  if { [llength $current] > 0 && [llength $columns] < $column_count - 1
       && $current_height + $height / 2 > $target } {
    lappend columns $current
    set left_height [expr {$left_height - $current_height}]
    set target [expr {$left_height / ($column_count - [llength $columns])}]
    set current {}
    set current_height 0.0
  }
  lappend current $inst
  set current_height [expr {$current_height + $height}]
}
lappend columns $current
if { [llength $columns] != $column_count } {
  error "tl_tracker_macros: the macros fill [llength $columns] columns, not $column_count"
}

set column_width 0.0
foreach inst $macros {
  set column_width [expr {max($column_width, double([[$inst getMaster] getWidth]) / $dbu)}]
}

set pair_count [expr {$column_count / 2}]
set macro_width [expr {$column_count * $column_width + $pair_count * $pair_gap}]
set free_width [expr {$core_ux - $core_lx - $macro_width}]
set channel_unit [expr {$free_width / [::tcl::mathop::+ {*}$channel_shares]}]
if { $channel_unit < 10.0 } {
  error "tl_tracker_macros: the core leaves channels of only $channel_unit um"
}

# Place pair by pair, the lower stack up from the core edge and the upper one down from the other
set x [expr {$core_lx + [lindex $channel_shares 0] * $channel_unit}]
set middle [expr {($core_ly + $core_uy) / 2.0}]
set placed 0
for {set index 0} {$index < $column_count} {incr index} {
  set insts [lindex $columns $index]
  if { $index % 2 == 0 } {
    set orientation R0
    set left [expr {[snap_down $x $snap_x] + $r0_shift}]
  } else {
    set orientation MY
    set left [snap_down $x $snap_x]
  }
  set half [expr {([llength $insts] + 1) / 2}]

  set y [expr {$core_ly + $edge_gap}]
  foreach inst [lrange $insts 0 [expr {$half - 1}]] {
    set bottom [snap_up $y $snap_y]
    place_macro -macro_name [$inst getName] -location [list $left $bottom] \
      -orientation $orientation -exact
    $inst setPlacementStatus FIRM
    incr placed
    set y [expr {$bottom + [macro_height $inst $dbu] + $stack_gap}]
  }
  if { $y > $middle - $corridor / 2.0 } {
    error "tl_tracker_macros: the lower stack of column $index reaches into the corridor"
  }

  set y [expr {$core_uy - $edge_gap}]
  foreach inst [lreverse [lrange $insts $half end]] {
    set bottom [snap_down [expr {$y - [macro_height $inst $dbu]}] $snap_y]
    place_macro -macro_name [$inst getName] -location [list $left $bottom] \
      -orientation $orientation -exact
    $inst setPlacementStatus FIRM
    incr placed
    set y [expr {$bottom - $stack_gap}]
  }
  if { $y < $middle + $corridor / 2.0 } {
    error "tl_tracker_macros: the upper stack of column $index reaches into the corridor"
  }

  set x [expr {$x + $column_width}]
  if { $index % 2 == 0 } {
    set x [expr {$x + $pair_gap}]
  } else {
    set x [expr {$x + [lindex $channel_shares [expr {$index / 2 + 1}]] * $channel_unit}]
  }
}

if { $placed != $macro_count } {
  error "tl_tracker_macros: placed $placed of $macro_count macros"
}
