[tasks]
reqs2
reqs3

[options]
mode prove

[engines]
abc pdr

[script]
reqs2: read_slang -D SYNTHESIS -D FORMAL -G Reqs=2 --top crn_tracker_tags_prop crn_pkg.sv crn_tracker_grant.sv crn_tracker_mod.sv crn_tracker.sv crn_tracker_tags_prop.sv
reqs3: read_slang -D SYNTHESIS -D FORMAL -G Reqs=3 --top crn_tracker_tags_prop crn_pkg.sv crn_tracker_grant.sv crn_tracker_mod.sv crn_tracker.sv crn_tracker_tags_prop.sv
prep -top crn_tracker_tags_prop

[files]
../../rtl/crn_pkg.sv
../../rtl/crn_tracker_grant.sv
../../rtl/crn_tracker_mod.sv
../../rtl/crn_tracker.sv
crn_tracker_tags_prop.sv
