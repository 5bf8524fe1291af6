# the lane stores in one row across the middle of the core, lane 0 on the left, with equal channels
# between them and at both ends
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

set stores {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend stores [$inst getName]
  }
}
set stores [lsort $stores]
if {[llength $stores] != 4} {
  error "expected four lane stores, found [llength $stores]"
}

set master [[$block findInst [lindex $stores 0]] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]

set channel [expr {($core_width - 4 * $width) / 5}]
if {$channel < 10.0} {
  error "channels of [format %.1f $channel] um between the lane stores are too narrow"
}

# 1.08 um is a whole number of sites and of rows
set grid 1.08
set y [expr {$grid * round(($core_y + ($core_height - $height) / 2) / $grid)}]
set lane 0
foreach name $stores {
  set x [expr {$grid * round(($core_x + $channel + $lane * ($width + $channel)) / $grid)}]
  place_macro -macro_name $name -location [list $x $y] -orientation R0

  # keep cells 2 um off the pin edges, so the router reaches every M4 pin
  set left [expr {round(($x - 2.0) * $dbu)}]
  set right [expr {round(($x + $width) * $dbu)}]
  set bottom [expr {round($y * $dbu)}]
  set top [expr {round(($y + $height) * $dbu)}]
  odb::dbBlockage_create $block $left $bottom [expr {$left + 2 * $dbu}] $top
  odb::dbBlockage_create $block $right $bottom [expr {$right + 2 * $dbu}] $top
  incr lane
}
