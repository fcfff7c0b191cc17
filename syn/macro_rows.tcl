# Macros in rows from the core's lower left corner, each with its halo, for units whose
# macros are a plain array of equal RAM tiles (MACRO_PLACEMENT_TCL)

set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set halo [expr {4.0}]
set left [expr {[$core xMin] / double($units) + $halo}]
set right [expr {[$core xMax] / double($units)}]
set x $left
set y [expr {[$core yMin] / double($units) + $halo}]
set row_height 0.0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set width [expr {[$master getWidth] / double($units)}]
  set height [expr {[$master getHeight] / double($units)}]
  if {$x + $width + $halo > $right} {
    set x $left
    set y [expr {$y + $row_height + $halo}]
    set row_height 0.0
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  set x [expr {$x + $width + $halo}]
  set row_height [expr {max($row_height, $height)}]
}
