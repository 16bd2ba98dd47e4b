rtl/crn_pkg.sv
rtl/crn_ram_1r1w.sv
rtl/crn_fifo.sv
-v rtl/macro/fakeregfile_128x64.sv
-v rtl/macro/fakeregfile_64x64.sv
-v rtl/macro/fakeregfile_32x46.sv
rtl/crn_xbar_queue_bank.sv
rtl/crn_xbar_queue.sv
rtl/crn_xbar_sched.sv
rtl/crn_xbar_ledger.sv
rtl/crn_ctl_net_arb.sv
rtl/crn_xbar_pe.sv
rtl/crn_xbar.sv
dv/unit/crn_xbar_sched/tb_crn_xbar_sched.sv
