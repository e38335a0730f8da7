# Register-file macro pin access

# Keep M5 off the pin column of every macro, so that the router reaches the M4 pins along M4 from
# outside the macro. A via dropped from M5 into a pin has an M4 pad wider than the pin, and that pad
# reaches the macro's own M4 supply straps 24 nm further in, and its obstruction.
set upper_layer_name M5
set outside_margin 0.06
set inside_margin 0.1

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set units [$block getDefUnits]
set upper_layer [$tech findLayer $upper_layer_name]
set blocked 0

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  set box [$inst getBBox]

  # Find the edge of the macro that holds its signal pins
  set pin_xs {}
  set pin_ys {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set rect [$iterm getBBox]
    lappend pin_xs [$rect xMin] [$rect xMax]
    lappend pin_ys [$rect yMin] [$rect yMax]
  }
  if {[llength $pin_xs] == 0} {
    continue
  }
  set pin_left [tcl::mathfunc::min {*}$pin_xs]
  set pin_right [tcl::mathfunc::max {*}$pin_xs]
  set pin_bottom [tcl::mathfunc::min {*}$pin_ys]
  set pin_top [tcl::mathfunc::max {*}$pin_ys]
  set outside [expr {round($outside_margin * $units)}]
  set inside [expr {round($inside_margin * $units)}]
  if {$pin_left - [$box xMin] <= [$box xMax] - $pin_right} {
    set x_low [expr {$pin_left - $outside}]
    set x_high [expr {$pin_left + $inside}]
  } else {
    set x_low [expr {$pin_right - $inside}]
    set x_high [expr {$pin_right + $outside}]
  }

  # Block M5 over the pin column
  odb::dbObstruction_create $block $upper_layer $x_low [expr {$pin_bottom - $inside}] $x_high [expr {$pin_top + $inside}]
  incr blocked
}
puts "macro pin access: M5 kept off the pin column of $blocked macros"
