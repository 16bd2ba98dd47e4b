[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL --top crn_req_br_wcmd_prop crn_pkg.sv crn_fifo.sv crn_req_br_wcmd.sv crn_req_br_wcmd_prop.sv
prep -top crn_req_br_wcmd_prop

[files]
../../rtl/crn_pkg.sv
../../rtl/crn_fifo.sv
../../rtl/crn_req_br_wcmd.sv
crn_req_br_wcmd_prop.sv
