[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top crn_acq_in_reassembly_prop crn_pkg.sv crn_fifo.sv crn_acq_in_link.sv crn_acq_in_reassembly_prop.sv
prep -top crn_acq_in_reassembly_prop

[files]
../../rtl/crn_pkg.sv
../../rtl/crn_fifo.sv
../../rtl/crn_acq_in_link.sv
crn_acq_in_reassembly_prop.sv
