# 450 MHz, in ps
set clock_period 2222
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# The ports are timed against a virtual clock of the same period. Each neighbour of a unit is
# clocked from the same tree, so layout gives this clock the arrival of the tree at the unit's
# registers, and the port budgets below count from the neighbours' clock edge, not the root's.
create_clock -name clk_port -period $clock_period

# neighbouring logic takes 30% of the cycle on each side of a port
set io_max [expr {0.3 * $clock_period}]

# Two neighbours split the hold of a path between them. A unit's outputs change no sooner than
# 40 ps after the edge, and its inputs are taken to change no sooner than that, so the minimum
# output delay is minus the minimum input delay.
set io_min 40

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_port -max $io_max $data_inputs
set_input_delay -clock clk_port -min $io_min $data_inputs
set_output_delay -clock clk_port -max $io_max [all_outputs]
set_output_delay -clock clk_port -min [expr {-$io_min}] [all_outputs]

# Every input is driven by a neighbour's port buffer, the cell that layout puts on each port.
# Every output drives such a buffer over a wire of unknown length, taken as the inputs of four
# of them at the fast library's pin capacitance, the larger of the two corners, in fF.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load [expr {4 * 0.577}] [all_outputs]
