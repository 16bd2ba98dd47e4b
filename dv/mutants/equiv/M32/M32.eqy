[gold]
read_slang -D SYNTHESIS ../../../../rtl/crn_pkg.sv ../../../../rtl/crn_ram_1r1w.sv ../../../../rtl/crn_fifo.sv gold.sv --top m32_msg_fifo
prep -top m32_msg_fifo

[gate]
read_slang -D SYNTHESIS ../../../../rtl/crn_pkg.sv ../../../../rtl/crn_ram_1r1w.sv ../../../../rtl/crn_fifo.sv gate.sv --top m32_msg_fifo
prep -top m32_msg_fifo

[collect *]
group *

[strategy sby]
use sby
engine abc pdr
xprop off
