# slack of the routed design at each corner, and nets left without wires
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set out [open $::env(REPORTS_DIR)/corners.txt w]
foreach corner $::env(CORNERS) {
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
