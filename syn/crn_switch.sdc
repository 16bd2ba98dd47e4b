# 450 MHz, in ps
set clock_period 2222
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# The ports are timed against a virtual clock of the same period. Each neighbour of a unit is
# clocked from the same tree, so layout gives this clock the arrival of the tree at the unit's
# registers, and the port budgets below count from the neighbours' clock edge, not the root's.
create_clock -name clk_port -period $clock_period

# neighbouring logic takes 30% of the cycle on each side of a port
set io_max [expr {0.3 * $clock_period}]
set input_min 40
set output_min -20

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_port -max $io_max $data_inputs
set_input_delay -clock clk_port -min $input_min $data_inputs
set_output_delay -clock clk_port -max $io_max [all_outputs]
set_output_delay -clock clk_port -min $output_min [all_outputs]
