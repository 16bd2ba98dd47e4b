[gold]
read_slang -D SYNTHESIS ../../../../rtl/crn_pkg.sv gold.sv --top m47_select
prep -top m47_select

[gate]
read_slang -D SYNTHESIS ../../../../rtl/crn_pkg.sv gate.sv --top m47_select
prep -top m47_select

[collect *]
group *

[strategy sby]
use sby
engine abc pdr
xprop off
