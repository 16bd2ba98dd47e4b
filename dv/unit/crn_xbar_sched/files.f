rtl/crn_pkg.sv
rtl/crn_xbar_sched.sv
rtl/crn_xbar_ledger.sv
dv/unit/crn_xbar_sched/tb_crn_xbar_sched.sv
