# Event FIFO tiles of mly_host in one row across the middle of the core
#
# The flow's macro placer puts the tiles in the corners of the die, where their clock net and the
# write bus get long. At the centre they sit next to the event merge. Every tile faces the same way,
# so each channel between tiles carries the pins of one tile only.
set gap 8.0

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set tiles {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getType] == "BLOCK" } {
    lappend tiles $inst
  }
}
set tiles [lsort -command { apply { { a b } { string compare [$a getName] [$b getName] } } } $tiles]

set row_width [expr { -$gap }]
set row_height 0.0
foreach inst $tiles {
  set master [$inst getMaster]
  set row_width [expr { $row_width + double([$master getWidth]) / $dbu + $gap }]
  set row_height [expr { max($row_height, double([$master getHeight]) / $dbu) }]
}

set x [expr { (double([$core xMin] + [$core xMax]) / $dbu - $row_width) / 2 }]
set y [expr { (double([$core yMin] + [$core yMax]) / $dbu - $row_height) / 2 }]
foreach inst $tiles {
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  set x [expr { $x + double([[$inst getMaster] getWidth]) / $dbu + $gap }]
}
