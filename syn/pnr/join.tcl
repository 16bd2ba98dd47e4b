# the routed units joined by the switch's own netlist, timed at the fast corner
foreach lib $::env(JOIN_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(JOIN_NETLISTS) {
  read_verilog $netlist
}

# a unit without a layout stays an empty box, which only a partial join may hold
if { $::env(JOIN_COMPLETE) } {
  if { ![link_design -no_black_boxes $::env(JOIN_TOP)] } {
    error "join: a cell of the netlists is in no library and no netlist"
  }
} else {
  link_design $::env(JOIN_TOP)
}
set units {}
foreach {unit parasitics} $::env(JOIN_PARASITICS) {
  read_spef -path $unit $parasitics
  lappend units $unit
}
read_sdc $::env(JOIN_SDC)

# Each unit's own tree starts at its clock pin. The top-level tree is taken to balance the units,
# as a tree built to the units' pins would: it reaches each pin late enough that the middle of the
# unit's window of register arrivals falls at the same time in every unit. The ports of the switch
# are timed against that time.
set root [get_clocks clk_i]
set period [get_property $root period]
set root_net [get_nets -of_objects [get_ports clk_i]]
delete_clock $root
set entry_pins {}
foreach pin [get_pins -of_objects $root_net] {
  foreach unit $units {
    if { [string first "$unit/" [get_full_name $pin]] == 0 } {
      dict lappend entry_pins $unit $pin
    }
  }
}
set unit_clocks {}
foreach unit $units {
  if { ![dict exists $entry_pins $unit] } {
    error "join: $unit has no pin on the clock net"
  }
  set name clk_[regsub -all {[^A-Za-z0-9]+} $unit _]
  create_clock -name $name -period $period [dict get $entry_pins $unit]
  set_propagated_clock [get_clocks $name]
  dict set unit_clocks $unit $name
}

set window {}
foreach unit $units {
  set early ""
  set late ""
  set count 0
  foreach pin [get_pins [all_registers -clock [dict get $unit_clocks $unit] -clock_pins]] {
    set arrival_early [get_property $pin arrival_min_rise]
    set arrival_late [get_property $pin arrival_max_rise]
    if { $early == "" || $arrival_early < $early } {
      set early $arrival_early
    }
    if { $late == "" || $arrival_late > $late } {
      set late $arrival_late
    }
    incr count
  }
  if { $count == 0 } {
    error "join: $unit has no register on its clock"
  }
  dict set window $unit [list $early $late $count]
}
set target 0
dict for {unit times} $window {
  lassign $times early late
  set target [expr { max($target, ($early + $late) / 2.0) }]
}
foreach unit $units {
  lassign [dict get $window $unit] early late
  set latency [expr { $target - ($early + $late) / 2.0 }]
  set_clock_latency -source $latency [get_clocks [dict get $unit_clocks $unit]]
  dict set window $unit [list $latency {*}[dict get $window $unit]]
}
set_clock_latency -source $target [get_clocks clk_port]

set out [open $::env(JOIN_REPORT) w]
foreach unit $::env(JOIN_MISSING) {
  puts $out "missing $unit"
}
foreach unit $units {
  lassign [dict get $window $unit] latency early late count
  puts $out [format "unit %s latency %.1f early %.1f late %.1f registers %d" \
    $unit $latency $early $late $count]
}

# worst path into each unit from the other units and from the switch's inputs, and from the units
# to the switch's outputs
set clocks [dict values $unit_clocks]
set places [dict keys $unit_clocks]
lappend clocks clk_port
lappend places ports
foreach capture $clocks place $places {
  foreach source {units ports} {
    if { $source == "ports" && $capture == "clk_port" } {
      continue
    }
    if { $source == "ports" } {
      set launch clk_port
    } else {
      set launch [lsearch -all -inline -exact -not [dict values $unit_clocks] $capture]
    }
    foreach {check delay} {hold min setup max} {
      set ends {}
      if { [llength $launch] > 0 } {
        set ends [find_timing_paths -path_delay $delay -from [get_clocks $launch] -to [get_clocks $capture] \
          -group_path_count 1 -sort_by_slack]
      }
      if { [llength $ends] == 0 } {
        puts $out "path $source $place $check none"
        continue
      }
      set end [lindex $ends 0]
      puts $out [format "path %s %s %s %.1f from %s to %s" $source $place $check [get_property $end slack] \
        [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]]
    }
  }
}

puts $out [format "all hold wns %.1f tns %.1f" [worst_slack -min] [total_negative_slack -min]]
puts $out [format "all setup wns %.1f tns %.1f" [worst_slack -max] [total_negative_slack -max]]
close $out
