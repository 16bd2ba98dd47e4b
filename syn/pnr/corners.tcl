# slack of the routed design at each corner, and nets left without wires
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
source [file join [file dirname [info script]] modes.tcl]
read_spef $::env(RESULTS_DIR)/6_final.spef

# the port clock follows one corner's tree only in a mode of that corner alone
foreach corner $::env(TIMING_CORNERS) {
  if { [llength [get_scenes -modes $corner]] != 1 } {
    error "corner $corner is not timed in a mode of its own"
  }
}

set out [open $::env(REPORTS_DIR)/corners.txt w]
foreach corner $::env(TIMING_CORNERS) {
  puts $out [format "setup %s wns %.1f tns %.1f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner]]
  puts $out [format "hold %s wns %.1f tns %.1f" $corner \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# a signal net with two or more pins needs a wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] != "SIGNAL" } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"
close $out
