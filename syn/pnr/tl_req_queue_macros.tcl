# Macro floorplan of the request queue

# The deep RAMs are four tiles deep, so each of their tile columns becomes a group of four macros
# around one pin channel, two turned to face it (MY) and two as they are (R0). The RAMs of a
# single tile share a group in the same way. The data RAM fills a band at the top of the core and
# the other RAMs one at the bottom, with the channels open towards the logic between the bands.
# Tiles take the places of a group in row order, and rows 0 and 2 are next to the logic.
#
# The pins are on M4 and the macros block M1 to M4, so wires leave a channel on M5 or M7. We use
# R0 and MY only, because the pins sit on the M4 tracks only when the macro is not flipped in y.

# Band contents left to right, each group as RAM and tile column pairs
set top_band {
  {u_store.u_data_ram 0} {u_store.u_data_ram 1} {u_store.u_data_ram 2} {u_store.u_data_ram 3}
  {u_store.u_data_ram 4} {u_store.u_data_ram 5} {u_store.u_data_ram 6} {u_store.u_data_ram 7}
}
set bottom_band {
  {u_store.u_strb_ram 0} {u_store.u_header_ram 0} {u_store.u_header_ram 1}
  {u_store.u_header_ram 2} {u_free.u_hdr_free.u_ram 0} {u_store.u_summary_ram 0}
  {u_lists.u_link_ram 0}
  {u_defer.u_peer.u_head_ram 0 u_free.u_blk_free.u_ram 0 u_defer.u_peer.u_tail_ram 0
    u_free.u_block_owner 0}
  {u_ids.u_youngest 0}
}

# Space between the backs of two groups and between the two macros of a side
set group_gap 2.16
set stack_gap 0.96

# Corners snap to 2.16 um in y, a multiple of the site height and the M4 tracks
set snap_y 2.16

source [file join [file dirname $::env(MACRO_PLACEMENT_TCL)] macro_grid.tcl]

# Macros by RAM, tile row and tile column
set macros [dict create]
set macro_width 0
set macro_height 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }
  set name [$inst getName]
  if { ![regexp {^(.*)\.g_macros\.g_row\\?\[(\d+)\\?\]\.g_column\\?\[(\d+)\\?\]} $name -> ram row column] } {
    error "tl_req_queue_macros: macro $name is no RAM tile"
  }
  dict set macros $ram,$column,$row $name
  set macro_width [expr {max($macro_width, double([$master getWidth]) / $dbu)}]
  set macro_height [expr {max($macro_height, double([$master getHeight]) / $dbu)}]
}

set placed 0

proc place_group {name orientation x y} {
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation -exact
}

# One band of groups. The groups share the core width evenly, and what is left over after the
# macros and gaps widens the channels.
proc place_band {groups band_y_near band_y_far} {
  upvar macros macros placed placed
  upvar macro_width macro_width group_gap group_gap snap_x snap_x r0_shift r0_shift
  upvar core_lx core_lx core_ux core_ux
  set slot [expr {($core_ux - $core_lx) / [llength $groups]}]
  set index 0
  foreach group $groups {
    set slot_lx [expr {$core_lx + $index * $slot}]
    set slot_ux [expr {$slot_lx + $slot}]
    set left_x [snap_up [expr {$slot_lx + $group_gap / 2}] $snap_x]
    set right_x [expr {[snap_down [expr {$slot_ux - $group_gap / 2 - $macro_width - $r0_shift}] \
        $snap_x] + $r0_shift}]

    # Tiles of the group in row order
    set tiles {}
    foreach {ram column} $group {
      if { ![dict exists $macros $ram,$column,0] } {
        error "tl_req_queue_macros: no tile $ram row 0 column $column"
      }
      for {set row 0} {[dict exists $macros $ram,$column,$row]} {incr row} {
        lappend tiles [dict get $macros $ram,$column,$row]
      }
    }
    if { [llength $tiles] > 4 } {
      error "tl_req_queue_macros: [llength $tiles] tiles in a group of four places"
    }

    set places [list $left_x $band_y_near MY $left_x $band_y_far MY \
        $right_x $band_y_near R0 $right_x $band_y_far R0]
    foreach name $tiles {x y orientation} $places {
      if { $name eq "" } {
        break
      }
      place_group $name $orientation $x $y
      incr placed
    }
    incr index
  }
}

set top_far [snap_down [expr {$core_uy - $macro_height}] $snap_y]
set top_near [snap_down [expr {$top_far - $stack_gap - $macro_height}] $snap_y]
set bottom_far [snap_up $core_ly $snap_y]
set bottom_near [snap_up [expr {$bottom_far + $macro_height + $stack_gap}] $snap_y]

place_band $top_band $top_near $top_far
place_band $bottom_band $bottom_near $bottom_far

# Every macro must have a place here, the automatic placer is not meant to add any
if { $placed != [dict size $macros] } {
  error "tl_req_queue_macros: placed $placed of [dict size $macros] macros"
}
puts "tl_req_queue_macros: placed $placed macros, channels open towards the core centre"
