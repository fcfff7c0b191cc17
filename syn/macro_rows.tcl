# Macros in rows from the core's lower left corner, each with its halo (MACRO_PLACEMENT_TCL)

set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set halo [expr {4.0}]
set left [expr {[$core xMin] / double($units) + $halo}]
set right [expr {[$core xMax] / double($units)}]
set top [expr {[$core yMax] / double($units)}]
set x $left
set y [expr {[$core yMin] / double($units) + $halo}]
set row_height 0.0

# In name order, so the RAM tiles of one unit sit side by side when the whole block is placed
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}

foreach pair [lsort -dictionary -index 0 $macros] {
  set inst [lindex $pair 1]
  set master [$inst getMaster]
  set width [expr {[$master getWidth] / double($units)}]
  set height [expr {[$master getHeight] / double($units)}]
  if {$x + $width + $halo > $right} {
    set x $left
    set y [expr {$y + $row_height + $halo}]
    set row_height 0.0
  }
  if {$y + $height > $top} {
    error "macro rows: [$inst getName] does not fit in the core"
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  set x [expr {$x + $width + $halo}]
  set row_height [expr {max($row_height, $height)}]
}
