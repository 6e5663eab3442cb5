# ---------------------------------------------------------------------------
# post_cts.tcl  Port clock latency and timing repair after the clock tree
# ---------------------------------------------------------------------------

# Port clock latency
# The virtual clock of the port budgets takes the insertion delay of the new
# tree, the middle of its shortest and longest rising latency, so that the
# neighbouring registers are clocked as late as these registers are.
with_output_to_variable latency_report { report_clock_latency -clock i_clk }
if {![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $latency_report -> early late]} {
  error "post_cts: no latency of i_clk in the clock latency report"
}
set insertion [expr {($early + $late) / 2.0}]
set_clock_latency -source $insertion [get_clocks i_clk_ports]
puts "post_cts: i_clk latency $early to $late, port clock latency $insertion"

# Repair
# The step's own repair is skipped (SKIP_CTS_REPAIR_TIMING), because it ran
# before the port clock had its latency. Its cap of a fifth of the design in
# new buffers is too low where nearly every register misses hold after the
# clock tree, so the cap comes from HOLD_BUFFER_PERCENT.
estimate_parasitics -placement
repair_timing -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
detailed_placement
check_placement -verbose
