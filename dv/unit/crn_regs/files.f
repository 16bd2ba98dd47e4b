rtl/crn_pkg.sv
rtl/crn_ram_1r1w.sv
rtl/crn_fifo.sv
rtl/crn_regs_stream.sv
rtl/crn_regs_ports.sv
rtl/crn_regs_order.sv
rtl/crn_regs_mod.sv
rtl/crn_regs.sv
rtl/crn_stats_counter.sv
rtl/crn_stats.sv
dv/unit/crn_regs/tb_crn_regs.sv
