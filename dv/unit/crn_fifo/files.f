rtl/crn_ram_1r1w.sv
rtl/crn_fifo.sv
-v rtl/macro/fakeregfile_128x64.sv
-v rtl/macro/fakeregfile_64x64.sv
-v rtl/macro/fakeregfile_32x46.sv
dv/unit/crn_fifo/tb_crn_fifo.sv
