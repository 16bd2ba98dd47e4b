[tasks]
wrap
saturate

[options]
mode prove

[engines]
abc pdr

[script]
wrap: read_slang -D SYNTHESIS -D FORMAL -G Saturate=0 --top crn_stats_counter_prop crn_stats_counter.sv crn_stats_counter_prop.sv
saturate: read_slang -D SYNTHESIS -D FORMAL -G Saturate=1 --top crn_stats_counter_prop crn_stats_counter.sv crn_stats_counter_prop.sv
prep -top crn_stats_counter_prop

[files]
../../rtl/crn_stats_counter.sv
crn_stats_counter_prop.sv
