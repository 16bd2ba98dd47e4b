[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top crn_ctl_net_contain_prop crn_pkg.sv crn_fifo.sv crn_ctl_net_arb.sv crn_ctl_net_bucket.sv crn_ctl_net.sv crn_containment_driver.sv crn_credit_receiver.sv crn_ctl_net_contain_prop.sv
prep -top crn_ctl_net_contain_prop

[files]
../../rtl/crn_pkg.sv
../../rtl/crn_fifo.sv
../../rtl/crn_ctl_net_arb.sv
../../rtl/crn_ctl_net_bucket.sv
../../rtl/crn_ctl_net.sv
../common/crn_containment_driver.sv
../common/crn_credit_receiver.sv
crn_ctl_net_contain_prop.sv
