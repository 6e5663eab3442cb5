# ---------------------------------------------------------------------------
# macro_pins.tcl  M5 blockage over the pin edges of macros
# ---------------------------------------------------------------------------

# The RAM macros have 24 nm signal pins in M4 at one edge, with their own
# supply stripes ending 48 nm inside it. A via dropped onto such a pin puts M4
# metal within spacing of those stripe ends and of the macro's obstruction,
# and the router only finds these faults in its last check. M5 is therefore
# blocked over every pin edge, so that pins are reached in M4 from outside.
set block      [ord::get_db_block]
set layer      [[ord::get_db_tech] findLayer M5]
set dbu        [[ord::get_db_tech] getDbUnitsPerMicron]
set margin_x   [expr {round(0.04 * $dbu)}]
set margin_y   [expr {round(0.10 * $dbu)}]
set edge_count 0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Extent of the signal pins
  set x_low  ""
  set x_high ""
  set y_low  ""
  set y_high ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    if {$x_low eq "" || [$box xMin] < $x_low} { set x_low [$box xMin] }
    if {$x_high eq "" || [$box xMax] > $x_high} { set x_high [$box xMax] }
    if {$y_low eq "" || [$box yMin] < $y_low} { set y_low [$box yMin] }
    if {$y_high eq "" || [$box yMax] > $y_high} { set y_high [$box yMax] }
  }
  if {$x_low eq ""} {
    continue
  }

  odb::dbObstruction_create $block $layer \
    [expr {$x_low - $margin_x}] [expr {$y_low - $margin_y}] \
    [expr {$x_high + $margin_x}] [expr {$y_high + $margin_y}]
  incr edge_count
}

puts "macro_pins: M5 blocked over the pin edges of $edge_count macros"
