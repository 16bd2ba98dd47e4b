[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top crn_req_br_rob_prop crn_pkg.sv crn_fifo.sv crn_ram_1r1w.sv crn_req_br_rob.sv crn_req_br_rob_prop.sv
proc
cutpoint c:*u_bank*rdata_q
prep -top crn_req_br_rob_prop

[files]
../../rtl/crn_pkg.sv
../../rtl/crn_fifo.sv
../../rtl/crn_ram_1r1w.sv
../../rtl/crn_req_br_rob.sv
crn_req_br_rob_prop.sv
