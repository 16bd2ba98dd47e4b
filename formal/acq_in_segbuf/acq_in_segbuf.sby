[tasks]
beats8
beats16

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
beats8: read_slang -D SYNTHESIS -D FORMAL -G Beats=8 --top crn_acq_in_segbuf_prop crn_pkg.sv crn_fifo.sv crn_ram_1r1w.sv crn_acq_in_segbuf.sv crn_acq_in_segbuf_prop.sv
beats16: read_slang -D SYNTHESIS -D FORMAL -G Beats=16 --top crn_acq_in_segbuf_prop crn_pkg.sv crn_fifo.sv crn_ram_1r1w.sv crn_acq_in_segbuf.sv crn_acq_in_segbuf_prop.sv
prep -top crn_acq_in_segbuf_prop

[files]
../../rtl/crn_pkg.sv
../../rtl/crn_fifo.sv
../../rtl/crn_ram_1r1w.sv
../../rtl/crn_acq_in_segbuf.sv
crn_acq_in_segbuf_prop.sv
