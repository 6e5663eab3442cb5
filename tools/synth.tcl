# ---------------------------------------------------------------------------
# synth.tcl  Synthesis and setup timing in ASAP7
# ---------------------------------------------------------------------------

if {[llength $argv] != 4} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP SOURCE_LIST SDC OUT_DIR"
  exit 2
}
lassign $argv top source_list sdc_file out_dir

set platform_dir $env(FLOW_HOME)/platforms/asap7
set lib_dir      $platform_dir/lib/NLDM
set lef_dir      $platform_dir/lef
set threads      [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 4}]
set aim          [expr {[info exists env(SYNTH_AIM)] ? $env(SYNTH_AIM) : ($top eq "wgx_dsa" ? 0.90 : 0.97)}]
set worst_count  10
set group_count  10
set scan_count   4000

# ---------------------------------------------------------------------------
# Libraries
# ---------------------------------------------------------------------------
# The standard cells go first, so that picoseconds become the time unit. The
# macro libraries count in nanoseconds and are converted as they are read.
set cell_libs [list \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz]
set macro_libs [list \
  $lib_dir/fakeram7_256x256.lib \
  $lib_dir/fakeregfile_128x64.lib]

# Fractional drive strengths, scan flops and clock gates are barred, as in
# the platform's own flow set-up.
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs {*}$macro_libs

read_lef [list \
  $lef_dir/asap7_tech_1x_201209.lef \
  $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef \
  $lef_dir/fakeram7_256x256.lef \
  $lef_dir/fakeregfile_128x64.lef]
flow_source $platform_dir/setRC.tcl

# Synthesis aims 3% inside the period. Its layout estimate and the plain
# timing of the netlist below differ by up to about 60 ps on deep paths of a
# unit, and without the margin a path met by the one can miss by the other.
# The whole instance aims 10% inside, because there the two differed by up
# to about 300 ps, and at 0.97 its netlist missed by up to 187 ps on paths
# that every unit run meets.
set_layout_estimate -figures [list aim $aim]

# ---------------------------------------------------------------------------
# Design
# ---------------------------------------------------------------------------
set sources {}
set list_channel [open $source_list r]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim $line]
  if {$line ne ""} {
    lappend sources $line
  }
}
close $list_channel

set_thread_count $threads
read_rtl -top $top -ignore_assertions {*}$sources
set_reset_inputs i_rst_n

# Each register keeps the polarity of the RTL, so that an equivalence proof
# can pair the registers of the netlist with those of the source.
set_design_rules -same_polarity

read_sdc $sdc_file
synthesize

# ---------------------------------------------------------------------------
# Raw reports
# ---------------------------------------------------------------------------
write_netlist $out_dir/$top.v
report_results                         > $out_dir/results.txt
report_cell_usage                      > $out_dir/cells.txt
report_memories                        > $out_dir/memories.txt
report_estimate -path_count 4          > $out_dir/estimate.txt
report_checks -path_count $scan_count  > $out_dir/paths.txt

# ---------------------------------------------------------------------------
# Path digest
# ---------------------------------------------------------------------------
# Register names without the cell suffix and pin
proc plain_name {name} {
  set cut [string first {$_} $name]
  if {$cut >= 0} {
    set name [string range $name 0 [expr {$cut - 1}]]
  }
  regsub {/(CLK|QN?|D)$} $name {} name
  return $name
}

# Bit and generate indexes are folded, so that one line stands for every
# copy of the same register pair.
proc fold_name {name} {
  set name [plain_name $name]
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

# Cell families along a path, largest first
proc cell_mix {cells} {
  array set family {}
  foreach cell $cells {
    regsub {x[0-9p]+.*$} $cell {} base
    switch -regexp -- $base {
      {^(FA|HA|MAJ)} { set kind adder }
      {^X(N)?OR}     { set kind xor }
      {^(A|O)(O|A)I?[0-9]} { set kind and-or }
      {^(INV|BUF)}   { set kind inv-buf }
      {^(NAND|NOR|AND|OR)} { set kind gate }
      {^fake}        { set kind macro }
      default        { set kind other }
    }
    incr family($kind)
  }
  set pairs {}
  foreach kind [array names family] {
    lappend pairs [list $kind $family($kind)]
  }
  set words {}
  foreach pair [lsort -integer -decreasing -index 1 $pairs] {
    lappend words "[lindex $pair 0] [lindex $pair 1]"
  }
  return [join $words ", "]
}

set paths {}
set channel [open $out_dir/paths.txt r]
set current {}
foreach line [split [read $channel] "\n"] {
  if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> end slack]} {
    set current [dict create end $end slack $slack start "" input_delay 0.0 \
      arrival 0.0 cells {} fanout 0 from_register 0]
  } elseif {$current eq ""} {
    continue
  } elseif {[regexp {^Startpoint (\S+),} $line -> start]} {
    dict set current start $start
    dict set current from_register [string match */* $start]
  } elseif {[regexp {^\s*(\S+)\s+\S+\s+input delay} $line -> delay]} {
    dict set current input_delay $delay
  } elseif {[regexp {^\s*\S+\s+\S+\s+[\^v]\s+(\d+)\s+\S+\s+\S+\s+\S+ -> \S+ \((\S+)\)} $line -> fanout cell]} {
    dict lappend current cells $cell
    if {$fanout > [dict get $current fanout]} {
      dict set current fanout $fanout
    }
  } elseif {[regexp {^\s*(\S+)\s+arrival at} $line -> arrival]} {
    dict set current arrival $arrival
    lappend paths $current
    set current {}
  }
}
close $channel

proc path_row {path} {
  set cells [dict get $path cells]
  set logic $cells
  if {[dict get $path from_register]} {
    set logic [lrange $cells 1 end]
  }
  set delay [expr {[dict get $path arrival] - [dict get $path input_delay]}]
  return [list [format %.1f [dict get $path slack]] [format %.1f $delay] [llength $logic] \
    [dict get $path fanout] [plain_name [dict get $path start]] [plain_name [dict get $path end]] \
    [cell_mix $logic]]
}

set digest [open $out_dir/digest.txt w]

puts $digest "Delays count from the launching clock edge, or from the input delay of a"
puts $digest "port. Levels are the cells after the launching register, and fanout is the"
puts $digest "largest on the path."
puts $digest ""
puts $digest "Worst $worst_count endpoints"
puts $digest ""
puts $digest [format "%9s %9s %6s %6s  %s" slack delay levels fanout "start -> end"]
foreach path [lrange $paths 0 [expr {$worst_count - 1}]] {
  lassign [path_row $path] slack delay levels fanout start end
  puts $digest [format "%9s %9s %6s %6s  %s -> %s" $slack $delay $levels $fanout $start $end]
}

# Register pairs with folded names, worst first, counting endpoints that miss
set groups [dict create]
foreach path $paths {
  set key "[fold_name [dict get $path start]] -> [fold_name [dict get $path end]]"
  if {![dict exists $groups $key]} {
    dict set groups $key [dict create worst $path failing 0]
  }
  if {[dict get $path slack] < 0} {
    dict set groups $key failing [expr {[dict get $groups $key failing] + 1}]
  }
}

puts $digest ""
puts $digest "Worst $group_count register pairs, indexes folded, of the $scan_count worst endpoints"
puts $digest ""
puts $digest [format "%9s %9s %6s %6s %7s  %s" slack delay levels fanout missed "start -> end"]
set shown 0
dict for {key group} $groups {
  if {$shown == $group_count} {
    break
  }
  lassign [path_row [dict get $group worst]] slack delay levels fanout start end mix
  puts $digest [format "%9s %9s %6s %6s %7s  %s" $slack $delay $levels $fanout \
    [dict get $group failing] $key]
  puts $digest [format "%42s %s" "" $mix]
  incr shown
}
close $digest
