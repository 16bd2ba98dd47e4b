+define+CRN_GATE
rtl/crn_pkg.sv
+incdir+dv/top
dv/top/crn_tb_pkg.sv
dv/top/crn_tb_acq.sv
dv/top/crn_tb_mem.sv
dv/top/crn_tb_axi.sv
dv/top/crn_tb_lite.sv
dv/top/crn_tb_trig.sv
dv/top/crn_tb_pe.sv
dv/top/crn_tb_cover.sv
dv/top/crn_tb_stats.sv
dv/top/crn_tb_load.sv
dv/top/tb_top.sv
dv/gate/crn_switch.sv
dv/gate/tb_gate.sv
dv/model/crn_model.c
dv/model/crn_model_regs.c
dv/model/crn_model_pe.c
dv/model/crn_model_contain.c
