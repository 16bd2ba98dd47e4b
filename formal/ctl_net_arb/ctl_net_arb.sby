[tasks]
count3
count4
count5
count8
count11

[options]
mode prove

[engines]
abc pdr

[script]
count3: read_slang -D SYNTHESIS -D FORMAL -G Count=3 --top crn_ctl_net_arb_prop crn_ctl_net_arb.sv crn_ctl_net_arb_prop.sv
count4: read_slang -D SYNTHESIS -D FORMAL -G Count=4 --top crn_ctl_net_arb_prop crn_ctl_net_arb.sv crn_ctl_net_arb_prop.sv
count5: read_slang -D SYNTHESIS -D FORMAL -G Count=5 --top crn_ctl_net_arb_prop crn_ctl_net_arb.sv crn_ctl_net_arb_prop.sv
count8: read_slang -D SYNTHESIS -D FORMAL -G Count=8 --top crn_ctl_net_arb_prop crn_ctl_net_arb.sv crn_ctl_net_arb_prop.sv
count11: read_slang -D SYNTHESIS -D FORMAL -G Count=11 --top crn_ctl_net_arb_prop crn_ctl_net_arb.sv crn_ctl_net_arb_prop.sv
prep -top crn_ctl_net_arb_prop

[files]
../../rtl/crn_ctl_net_arb.sv
crn_ctl_net_arb_prop.sv
