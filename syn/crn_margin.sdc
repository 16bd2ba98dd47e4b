# the switch constraints, with 100 ps of the period held back for margin
source [file join [file dirname [info script]] crn_switch.sdc]
set_clock_uncertainty -setup 100 [all_clocks]
