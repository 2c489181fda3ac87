# Fumitory-MCC block constraints, one 400 MHz clock, times in ps

set clock_period 2500
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# Port budgets
# Every unit port faces a register in the neighbouring unit, so we give the
# neighbour a fifth of the cycle on each side.
set io_max [expr {0.2 * $clock_period}]
set output_min 0

# A data input can change as early as its driving register's clock-to-q at
# the fast corner. The fastest flop the flow maps to is DFFHQNx1 at 32 ps
# (minimum slew and load, ASAP7 FF library). The flow gives the neighbour's
# clock no latency, so we add none, and hold on inputs is left to the flow's
# hold repair after clock tree synthesis.
set input_min 32

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock core_clock -max $io_max $data_inputs
set_input_delay -clock core_clock -min $input_min $data_inputs
set_output_delay -clock core_clock -max $io_max [all_outputs]
set_output_delay -clock core_clock -min $output_min [all_outputs]
