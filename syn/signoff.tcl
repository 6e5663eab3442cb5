# ---------------------------------------------------------------------------
# signoff.tcl  Routed timing, area and macros at one corner
# ---------------------------------------------------------------------------

set corner      $::env(SIGNOFF_CORNER)
set results_dir $::env(RESULTS_DIR)

# Design at one corner
# Only the libraries of this corner are read, so that every figure below
# belongs to it alone.
foreach lib_file $::env(SIGNOFF_LIB_FILES) {
  read_liberty $lib_file
}
read_db $results_dir/6_final.odb
read_sdc $results_dir/6_final.sdc
set_propagated_clock [get_clocks i_clk]
source $::env(PLATFORM_DIR)/setRC.tcl
read_spef $results_dir/6_final.spef

# Section marks
proc section {title} {
  puts ""
  puts "=== $title"
}

# Timing
section "corner"
puts $corner

section "setup tns"
report_tns -max -digits 2
section "setup wns"
report_wns -max -digits 2
section "hold tns"
report_tns -min -digits 2
section "hold wns"
report_wns -min -digits 2

section "setup worst slack"
report_worst_slack -max -digits 2
section "hold worst slack"
report_worst_slack -min -digits 2

section "clock latency"
report_clock_latency -clock i_clk
set sdc_handle [open $results_dir/6_final.sdc]
foreach line [split [read $sdc_handle] "\n"] {
  if {[string match "set_clock_latency*i_clk_ports*" $line]} {
    puts $line
  }
}
close $sdc_handle

section "setup path"
report_checks -path_delay max -group_path_count 1 -format full_clock_expanded
section "hold path"
report_checks -path_delay min -group_path_count 1 -format full_clock_expanded

# Area and macros
section "design area"
report_design_area

section "macros"
set macro_count 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macro_count
    puts "macro [$inst getName] [[$inst getMaster] getName]"
  }
}
puts "macro count $macro_count"

section "end"
