# ---------------------------------------------------------------------------
# post_route.tcl  Hold repair on extracted routes
# ---------------------------------------------------------------------------

# Hold is repaired before routing on estimated wires, with HOLD_SLACK_MARGIN
# to spare. Short paths into the RAM macros, which have 50 ps of hold time,
# lost up to 29 ps in detailed routing, so the routed design is extracted and
# mended once more. The margin is set here because the route step does not
# keep HOLD_SLACK_MARGIN.
repair_routed_timing -hold_margin 5 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]

# Blockages of macro_pins.tcl
# They only steer the router, and a check of the final design counts each
# one that overlaps a supply stripe, so they go once routing is done.
set block [ord::get_db_block]
foreach obstruction [$block getObstructions] {
  if {[[[$obstruction getBBox] getTechLayer] getName] eq "M5"} {
    odb::dbObstruction_destroy $obstruction
  }
}
