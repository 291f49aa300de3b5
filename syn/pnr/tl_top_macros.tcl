# Macro floorplan of the whole block

# The register files and RAMs of every unit stand in columns, as in the tracker. Every macro has
# its pins on its left edge, so the columns go back to back in pairs (R0 with its pins to the
# left, then MY with its pins to the right) and every pin edge looks into a channel of standard
# cells. Each column is split into a lower and an upper stack around a corridor across the
# middle of the core, which carries the horizontal wiring below M5.
#
# The macros of one unit fill neighbouring columns, units in the order below, so that the logic
# of a unit is placed in the channels beside its own macros. A unit not named goes last. The
# congestion control sits between the request queue and the tracker, because it takes the
# tracker's responses and limits peers in the request queue.
#
# The macros are never flipped in y and their corners sit on the M4 grid, because only then are
# the pins on the M4 tracks.

set unit_order {u_req_queue u_cc u_tracker u_flit_pack u_retry u_flit_unpack u_target}

set pair_gap 0.864
set stack_gap 0.576
set edge_gap 4.32
set corridor 40.0
set min_channel 10.0

source [file join [file dirname $::env(MACRO_PLACEMENT_TCL)] macro_grid.tcl]
set snap_y $m4_pitch

proc macro_width {inst dbu} {
  return [expr {double([[$inst getMaster] getWidth]) / $dbu}]
}

proc macro_height {inst dbu} {
  return [expr {double([[$inst getMaster] getHeight]) / $dbu}]
}

# Macros by unit, named by the first part of the instance name
set units [dict create]
set macro_count 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set unit [lindex [split [$inst getName] .] 0]
  if { [lsearch -exact $unit_order $unit] < 0 } {
    lappend unit_order $unit
  }
  # The request queue's store and free lists sit in submodules of their own, which are left out of
  # the sort name, so that its macros keep the order in which the block met the clock.
  set sort_name [regsub -all {\.u_(store|free)\.} [$inst getName] {.}]
  dict lappend units $unit [list $sort_name $inst]
  incr macro_count
}

# One list, unit by unit, and within a unit by name, so that the tiles of a memory stay together
set macros {}
foreach unit $unit_order {
  if { ![dict exists $units $unit] } {
    continue
  }
  foreach entry [lsort -dictionary -index 0 [dict get $units $unit]] {
    lappend macros [lindex $entry 1]
  }
}

# Columns filled in turn, first the lower stack up to the corridor and then the upper one
set middle [expr {($core_ly + $core_uy) / 2.0}]
set stack_height [expr {$middle - $corridor / 2.0 - $core_ly - $edge_gap}]
set columns {}
set lower {}
set upper {}
set filling lower
set used 0.0
foreach inst $macros {
  set height [expr {[macro_height $inst $dbu] + $stack_gap + $snap_y}]
  if { $height > $stack_height } {
    error "tl_top_macros: [$inst getName] is taller than a stack"
  }
  if { $used + $height > $stack_height } {
    if { $filling eq "lower" } {
      set filling upper
    } else {
      lappend columns [list $lower $upper]
      set lower {}
      set upper {}
      set filling lower
    }
    set used 0.0
  }
  lappend $filling $inst
  set used [expr {$used + $height}]
}
if { [llength $lower] > 0 } {
  lappend columns [list $lower $upper]
}
set column_count [llength $columns]

# Channel widths follow the pin edges that face them: one at the core edges, two inside
set column_widths {}
set macro_width_total 0.0
foreach column $columns {
  set width 0.0
  foreach inst [concat {*}$column] {
    set width [expr {max($width, [macro_width $inst $dbu])}]
  }
  lappend column_widths $width
  set macro_width_total [expr {$macro_width_total + $width}]
}
set pair_count [expr {($column_count + 1) / 2}]
set channel_shares [expr {2 * $pair_count}]
set free_width [expr {$core_ux - $core_lx - $macro_width_total - ($column_count / 2) * $pair_gap}]
set channel_unit [expr {$free_width / $channel_shares}]
if { $channel_unit < $min_channel / 2.0 } {
  error "tl_top_macros: $column_count columns leave channels of only [expr {2 * $channel_unit}] um"
}

# Place column by column, the lower stack up from the core edge and the upper one down from the
# other. An R0 column lines up its left edges and an MY column its right edges, the pin edges.
set x [expr {$core_lx + $channel_unit}]
set placed 0
for {set index 0} {$index < $column_count} {incr index} {
  lassign [lindex $columns $index] lower upper
  set width [lindex $column_widths $index]
  set orientation [expr {$index % 2 == 0 ? "R0" : "MY"}]

  set y [expr {$core_ly + $edge_gap}]
  set stacks [list $lower up [lreverse $upper] down]
  foreach {insts direction} $stacks {
    if { $direction eq "down" } {
      set y [expr {$core_uy - $edge_gap}]
    }
    foreach inst $insts {
      set inst_width [macro_width $inst $dbu]
      if { $orientation eq "R0" } {
        set left [expr {[snap_down $x $snap_x] + $r0_shift}]
      } else {
        set left [snap_down [expr {$x + $width - $inst_width}] $snap_x]
      }
      if { $direction eq "up" } {
        set bottom [snap_up $y $snap_y]
        set y [expr {$bottom + [macro_height $inst $dbu] + $stack_gap}]
      } else {
        set bottom [snap_down [expr {$y - [macro_height $inst $dbu]}] $snap_y]
        set y [expr {$bottom - $stack_gap}]
      }
      place_macro -macro_name [$inst getName] -location [list $left $bottom] \
        -orientation $orientation -exact
      $inst setPlacementStatus FIRM
      incr placed
    }
    if { $direction eq "up" && $y > $middle - $corridor / 2.0 } {
      error "tl_top_macros: the lower stack of column $index reaches into the corridor"
    }
    if { $direction eq "down" && $y < $middle + $corridor / 2.0 } {
      error "tl_top_macros: the upper stack of column $index reaches into the corridor"
    }
  }

  set x [expr {$x + $width + ($index % 2 == 0 ? $pair_gap : 2 * $channel_unit)}]
}

if { $placed != $macro_count } {
  error "tl_top_macros: placed $placed of $macro_count macros"
}
puts "tl_top_macros: $macro_count macros in $column_count columns, channels of\
  [format %.1f [expr {2 * $channel_unit}]] um"
