rtl/crn_pkg.sv
rtl/crn_ram_1r1w.sv
rtl/crn_fifo.sv
-v rtl/macro/fakeregfile_128x64.sv
-v rtl/macro/fakeregfile_64x64.sv
-v rtl/macro/fakeregfile_32x46.sv
rtl/crn_req_br_split.sv
rtl/crn_req_br_rob.sv
rtl/crn_req_br_wdata.sv
rtl/crn_req_br_wcmd.sv
rtl/crn_req_br.sv
dv/unit/crn_req_br/tb_crn_req_br.sv
