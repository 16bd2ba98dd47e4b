[tasks]
streams1
streams2
rings2
changes2

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
streams1: read_slang -D SYNTHESIS -D FORMAL -G Streams=1 --top crn_order_flush_prop crn_pkg.sv crn_order.sv crn_order_flush_prop.sv
streams2: read_slang -D SYNTHESIS -D FORMAL -G Streams=2 --top crn_order_flush_prop crn_pkg.sv crn_order.sv crn_order_flush_prop.sv
rings2: read_slang -D SYNTHESIS -D FORMAL -G Changes=0 --top crn_order_rings_prop crn_pkg.sv crn_order.sv crn_order_rings_prop.sv
changes2: read_slang -D SYNTHESIS -D FORMAL -G Contexts=2 --top crn_order_rings_prop crn_pkg.sv crn_order.sv crn_order_rings_prop.sv
streams1: prep -top crn_order_flush_prop
streams2: prep -top crn_order_flush_prop
rings2: prep -top crn_order_rings_prop
changes2: prep -top crn_order_rings_prop

[files]
../../rtl/crn_pkg.sv
../../rtl/crn_order.sv
crn_order_flush_prop.sv
crn_order_rings_prop.sv
