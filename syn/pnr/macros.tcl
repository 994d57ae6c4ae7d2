# SRAM macros in a row along the top edge of the core, pins down

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDefUnits]
set gap [expr {40 * $dbu}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]

set x [expr {[$core xMin] + $gap}]
foreach inst $macros {
  set master [$inst getMaster]
  set y [expr {[$core yMax] - $gap - [$master getHeight]}]
  place_macro -macro_name [$inst getName] \
    -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
    -orientation R0
  set x [expr {$x + [$master getWidth] + $gap}]
}
