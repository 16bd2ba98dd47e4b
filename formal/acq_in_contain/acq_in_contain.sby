[tasks]
bulk
barrier
events

[options]
mode prove

[engines]
abc pdr

[script]
bulk: read_slang -D SYNTHESIS -D FORMAL -G First=0 -G Last=0 --top crn_acq_in_contain_prop crn_pkg.sv crn_fifo.sv crn_acq_in_link.sv crn_containment_driver.sv crn_acq_in_contain_prop.sv
barrier: read_slang -D SYNTHESIS -D FORMAL -G First=1 -G Last=1 --top crn_acq_in_contain_prop crn_pkg.sv crn_fifo.sv crn_acq_in_link.sv crn_containment_driver.sv crn_acq_in_contain_prop.sv
events: read_slang -D SYNTHESIS -D FORMAL -G First=2 -G Last=4 --top crn_acq_in_contain_prop crn_pkg.sv crn_fifo.sv crn_acq_in_link.sv crn_containment_driver.sv crn_acq_in_contain_prop.sv
prep -top crn_acq_in_contain_prop

[files]
../../rtl/crn_pkg.sv
../../rtl/crn_fifo.sv
../../rtl/crn_acq_in_link.sv
../common/crn_containment_driver.sv
crn_acq_in_contain_prop.sv
