# Clock pin at the middle of the bottom edge
#
# Left to the pin placer, the clock pin can land at a corner of the die, several hundred microns of
# wire from the root of the tree, which adds that wire's delay to every clock path.
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set middle [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
set_io_pin_constraint -pin_names clk -region bottom:[expr {$middle - 5.0}]-[expr {$middle + 5.0}]
