# Core and grid shared by the macro placement scripts

# The register files have their pins on M4 along one edge and block M1 to M4. The macros are
# never flipped in y, and a corner y on the M4 grid puts the pins on M4 tracks. Corners snap to
# 0.432 um in x, a common multiple of the site and the tracks, and the R0 macros then move right
# by 0.128 um, so that their pins fall between the M3 and M5 tracks as those of the MY macros do.
# A pin right on a track is entered by a via, whose M4 enclosure comes too close to the M4 power
# rails just behind the pins of fakeregfile_128x64.
set snap_x 0.432
set m4_pitch 0.048
set r0_shift 0.128

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

proc snap_up {value step} {
  return [expr {ceil($value / $step - 1e-6) * $step}]
}

proc snap_down {value step} {
  return [expr {floor($value / $step + 1e-6) * $step}]
}
