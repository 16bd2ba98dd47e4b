rtl/crn_pkg.sv
rtl/crn_tracker_grant.sv
rtl/crn_tracker_mod.sv
rtl/crn_tracker.sv
dv/unit/crn_tracker/tb_crn_tracker.sv
