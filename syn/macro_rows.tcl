# =============================================================================
# macro_rows.tcl : register-file macros in rows across the core
# =============================================================================

# Every pin of the register-file macros sits on M4 along one short edge, about
# 200 of them in 28 um. Packed side by side, the macros leave each pin edge a
# channel of the halo width only, so global routing overflows there. Each
# macro is given a channel of its own instead, to the west of its pin edge.
set channel 15.0

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]
set count  [llength $macros]

set core_x [expr {[$core xMin] / double($dbu)}]
set core_y [expr {[$core yMin] / double($dbu)}]
set width  [expr {[$core dx] / double($dbu)}]
set height [expr {[$core dy] / double($dbu)}]

# Rows, as few as keep the channel, spread evenly over the height
set widest 0.0
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set widest [expr {max($widest, [$master getWidth] / double($dbu))}]
}
set per_row [expr {max(1, int($width / ($widest + $channel)))}]
set rows    [expr {($count + $per_row - 1) / $per_row}]
set per_row [expr {($count + $rows - 1) / $rows}]
set slot    [expr {$width / $per_row}]

# Each macro sits at the east end of its slot, pins west (R0). Origins are
# on the 0.048 um pitch of the M4 and M5 tracks, so that the pins land on
# tracks.
set pitch 0.048
set index 0
foreach entry $macros {
  set inst    [lindex $entry 1]
  set master  [$inst getMaster]
  set macro_w [expr {[$master getWidth] / double($dbu)}]
  set macro_h [expr {[$master getHeight] / double($dbu)}]
  set row     [expr {$index / $per_row}]
  set column  [expr {$index % $per_row}]
  set x [expr {$core_x + ($column + 1) * $slot - $macro_w - 2.0}]
  set y [expr {$core_y + ($row + 0.5) * $height / $rows - $macro_h / 2.0}]
  set x [expr {round($x / $pitch) * $pitch}]
  set y [expr {round($y / $pitch) * $pitch}]

  $inst setOrient R0
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus LOCKED
  incr index
}
