rtl/crn_pkg.sv
rtl/crn_ram_1r1w.sv
rtl/crn_fifo.sv
-v rtl/macro/fakeregfile_128x64.sv
-v rtl/macro/fakeregfile_64x64.sv
-v rtl/macro/fakeregfile_32x46.sv
rtl/crn_contain_log.sv
rtl/crn_contain_acq.sv
rtl/crn_contain_pe.sv
rtl/crn_contain_axi.sv
rtl/crn_contain_mem.sv
rtl/crn_contain_seq.sv
rtl/crn_contain.sv
dv/unit/crn_contain/tb_crn_contain.sv
