# ==============================================================================
# pnr_macro_columns.tcl
# Places a unit's macros in columns with pin channels
# ==============================================================================

# The register-file macros carry all their signal pins on M4 along the left
# edge. Placed side by side they left no room to reach those pins, so every
# macro sits unmirrored (R0) with a routing channel on its left, stacked in
# columns from the left edge of the core.
set channel  9.0
set gap      1.2

set block [ord::get_db_block]
set dbu   [[ord::get_db_tech] getDbUnitsPerMicron]
set core  [$block getCoreArea]
set core_x0 [expr {[$core xMin] / double($dbu)}]
set core_y0 [expr {[$core yMin] / double($dbu)}]
set core_y1 [expr {[$core yMax] / double($dbu)}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [[$inst getMaster] getName] [$inst getName] $inst]
  }
}
set macros [lsort -index 1 $macros]

set x [expr {$core_x0 + $channel}]
set y [expr {$core_y0 + $gap}]
set column_width 0.0
foreach entry $macros {
  set inst [lindex $entry 2]
  set master [$inst getMaster]
  set width  [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  if {$y + $height > $core_y1 - $gap} {
    set x [expr {$x + $column_width + $channel}]
    set y [expr {$core_y0 + $gap}]
    set column_width 0.0
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  set y [expr {$y + $height + $gap}]
  set column_width [expr {max($column_width, $width)}]
}
