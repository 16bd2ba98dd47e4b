-f rtl/crn_switch.f
dv/unit/crn_switch/tb_crn_switch.sv
