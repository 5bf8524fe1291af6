# clock pin in the middle of the top edge
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set middle [expr {double([$die xMin] + [$die xMax]) / 2 / $dbu}]
set_io_pin_constraint -pin_names i_clk \
  -region [format "top:%.2f-%.2f" [expr {$middle - 5.0}] [expr {$middle + 5.0}]]
