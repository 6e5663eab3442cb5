# ---------------------------------------------------------------------------
# macro_pin_tracks.tcl  Macro pins set between the tracks above them
# ---------------------------------------------------------------------------

# The register file has its pins in one column on M4 at one edge, 24 nm
# from its own supply rails on the same layer. The router takes a via from
# an M5 track that crosses a pin or runs just inside the macro, and the M4
# enclosure of that via comes too close to the rails, which it cannot mend.
# Each such macro is moved by less than one track pitch, so that its pin
# column lies halfway between two tracks, and M5 is kept off the macro's
# side of the column. Vias then land just outside the macro.

set block [ord::get_db_block]
set tech  [ord::get_db_tech]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Pin column
  set low  {}
  set high {}
  set pin_layer {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getNet] eq "NULL" || [[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        set pin_layer [$box getTechLayer]
      }
    }
    set bbox [$iterm getBBox]
    if {$low eq {} || [$bbox xMin] < $low} {
      set low [$bbox xMin]
    }
    if {$high eq {} || [$bbox xMax] > $high} {
      set high [$bbox xMax]
    }
  }
  if {$low eq {} || $pin_layer eq {} || [$pin_layer getDirection] ne "HORIZONTAL"} {
    continue
  }
  if {$high - $low > 2 * [$pin_layer getWidth]} {
    continue
  }

  # Tracks of the layer above
  set upper [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
  set grid [$block findTrackGrid $upper]
  lassign [$grid getGridPatternX 0] origin count step
  set center [expr {($low + $high) / 2}]
  set shift [expr {($origin + $step / 2 - $center) % $step}]
  if {$shift > $step / 2} {
    set shift [expr {$shift - $step}]
  }

  # Move
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts [format "macro_pin_tracks: %s moved %+d dbu in x" [$inst getName] $shift]

  # Keep-out of the layer above
  # It starts at the inner edge of the pins, one spacing from a wire on the
  # outer track, and covers the next four tracks.
  set bbox [$inst getBBox]
  set low  [expr {$low + $shift}]
  set high [expr {$high + $shift}]
  set depth [expr {4 * $step}]
  if {$low - [$bbox xMin] < [$bbox xMax] - $high} {
    set keep_low  $high
    set keep_high [expr {$high + $depth}]
  } else {
    set keep_low  [expr {$low - $depth}]
    set keep_high $low
  }
  odb::dbObstruction_create $block $upper $keep_low [$bbox yMin] $keep_high [$bbox yMax]
}
