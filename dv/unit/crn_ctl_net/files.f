rtl/crn_pkg.sv
rtl/crn_ram_1r1w.sv
rtl/crn_fifo.sv
rtl/crn_ctl_net_arb.sv
rtl/crn_ctl_net_bucket.sv
rtl/crn_ctl_net.sv
dv/unit/crn_ctl_net/tb_crn_ctl_net.sv
