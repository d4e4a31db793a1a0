# result fifo macros of the 8-layer dispatcher, one row of ten per lane and
# macro row, every macro with its pins to the left. Each pin edge faces the
# back of its neighbour across a channel of about 12 um, and sits 18 nm right of
# an M5 track, so that every pin is reached by a via just outside the macro.
set pitch_x 20.3
set pitch_y 45.0
set columns 10
set track_offset_x 30

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set track [expr {round(0.048 * $dbu)}]
set site [expr {round(0.054 * $dbu)}]

# pitches on both the site and the track grid
set grid_x [expr {$site * $track / 6}]
set step_x [expr {round($pitch_x * $dbu / $grid_x) * $grid_x}]
set step_y [expr {round($pitch_y * $dbu / $track) * $track}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
set master [[lindex $macros 0] getMaster]
set rows [expr {[llength $macros] / $columns}]
set span_x [expr {($columns - 1) * $step_x + [$master getWidth]}]
set span_y [expr {($rows - 1) * $step_y + [$master getHeight]}]

# centred, on a site and at the track offset
set origin_x [expr {[$core xMin] + (([$core dx] - $span_x) / 2 / $site) * $site}]
while {$origin_x % $track != $track_offset_x} {
  incr origin_x $site
}
set origin_y [expr {(([$core yMin] + ([$core dy] - $span_y) / 2) / $track) * $track}]

foreach inst $macros {
  if {![regexp {g_lane\\?\[(\d+)\\?\].*g_row\\?\[(\d+)\\?\].*g_column\\?\[(\d+)\\?\]} \
          [$inst getName] -> lane row column]} {
    error "macro [$inst getName] has no lane, row and column"
  }
  set band [expr {2 * $lane + $row}]
  set x [expr {double($origin_x + $column * $step_x) / $dbu}]
  set y [expr {double($origin_y + $band * $step_y) / $dbu}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
}
