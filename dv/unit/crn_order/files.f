rtl/crn_pkg.sv
rtl/crn_order.sv
dv/unit/crn_order/tb_crn_order.sv
