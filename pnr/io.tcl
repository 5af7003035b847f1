# PINS BEHIND MACROS
# The macros block Metal2 to Metal4, so a pin on the die edge behind a macro is reached only
# through the narrow strip between the macro and the edge. In lh_front the pin placer put 329
# pins on the edge behind the FIR history macro and global routing overflowed there. Every edge
# within 100 um of a macro is kept free of pins along the macro and 100 um beyond its ends.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set reach [expr {100 * $dbu}]

set exclude {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set x0 [expr {max([$box xMin] - $reach, [$die xMin])}]
  set x1 [expr {min([$box xMax] + $reach, [$die xMax])}]
  set y0 [expr {max([$box yMin] - $reach, [$die yMin])}]
  set y1 [expr {min([$box yMax] + $reach, [$die yMax])}]
  set x_span [format "%.2f-%.2f" [expr {double($x0) / $dbu}] [expr {double($x1) / $dbu}]]
  set y_span [format "%.2f-%.2f" [expr {double($y0) / $dbu}] [expr {double($y1) / $dbu}]]
  if {[$box yMin] - [$die yMin] < $reach} {
    lappend exclude -exclude bottom:$x_span
  }
  if {[$die yMax] - [$box yMax] < $reach} {
    lappend exclude -exclude top:$x_span
  }
  if {[$box xMin] - [$die xMin] < $reach} {
    lappend exclude -exclude left:$y_span
  }
  if {[$die xMax] - [$box xMax] < $reach} {
    lappend exclude -exclude right:$y_span
  }
}
puts "pins kept off the macro edges: $exclude"
set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] $exclude]
