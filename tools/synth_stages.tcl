# ---------------------------------------------------------------------------
# synth_stages.tcl  Synthesis of synth.tcl with stages kept for eqcheck
# ---------------------------------------------------------------------------

if {[llength $argv] != 5} {
  puts stderr "usage: gatesyn tools/synth_stages.tcl TOP SOURCE_LIST SDC OUT_DIR STAGES_DIR"
  exit 2
}
set stages_dir [lindex $argv 4]
set argv [lrange $argv 0 3]

# The stages only guide the proof, and the netlist stays the one that
# synth.tcl writes without them.
rename synthesize synthesize_plain
proc synthesize {args} {
  synthesize_plain -stages $::stages_dir {*}$args
}

source [file join [file dirname [info script]] synth.tcl]
