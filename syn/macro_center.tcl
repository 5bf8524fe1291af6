# the one macro of the run in the middle of the core, with a channel of equal width on every side
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
if {[llength $macros] != 1} {
  error "expected one macro, found [llength $macros]"
}
set inst [lindex $macros 0]
set master [$inst getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]

# 1.08 um is a whole number of sites and of rows
set grid 1.08
set x [expr {$grid * round(($core_x + ($core_width - $width) / 2) / $grid)}]
set y [expr {$grid * round(($core_y + ($core_height - $height) / 2) / $grid)}]
place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
