# ---------------------------------------------------------------------------
# post_cts.tcl  Hold repair with room for more delay cells
# ---------------------------------------------------------------------------

# The repair of the step stops at a fifth of the design in new buffers,
# which is too few where nearly every register misses hold after the clock
# tree. A second pass with a higher cap finishes the job before global
# routing.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
detailed_placement
check_placement -verbose
