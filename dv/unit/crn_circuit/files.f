rtl/crn_pkg.sv
rtl/crn_circuit_cal.sv
rtl/crn_circuit.sv
dv/unit/crn_circuit/tb_crn_circuit.sv
