rtl/crn_pkg.sv
rtl/crn_ram_1r1w.sv
rtl/crn_fifo.sv
rtl/crn_acq_in_link.sv
rtl/crn_acq_in_desc.sv
rtl/crn_acq_in_segbuf.sv
rtl/crn_acq_in_pe.sv
rtl/crn_acq_in_lost.sv
rtl/crn_acq_in_stream.sv
rtl/crn_acq_in.sv
-v rtl/macro/fakeregfile_128x64.sv
-v rtl/macro/fakeregfile_64x64.sv
-v rtl/macro/fakeregfile_32x46.sv
dv/unit/crn_acq_in/tb_crn_acq_in.sv
