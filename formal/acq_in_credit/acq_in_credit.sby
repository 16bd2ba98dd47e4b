[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL --top crn_acq_in_credit_prop crn_pkg.sv crn_fifo.sv crn_acq_in_link.sv crn_acq_in_credit_prop.sv
prep -top crn_acq_in_credit_prop

[files]
../../rtl/crn_pkg.sv
../../rtl/crn_fifo.sv
../../rtl/crn_acq_in_link.sv
crn_acq_in_credit_prop.sv
