rtl/crn_pkg.sv
rtl/crn_ram_1r1w.sv
rtl/crn_fifo.sv
rtl/crn_mem_br_ctx.sv
rtl/crn_mem_br.sv
dv/unit/crn_mem_br/tb_crn_mem_br.sv
