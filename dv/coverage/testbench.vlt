`verilator_config
// line coverage of the testbenches only slows the build, since only rtl/ is measured
coverage_off -file "dv/*"
