# Fumitory-MCC block constraints, one 400 MHz clock, times in ps

set clock_period 2500
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# Port budgets
# Every unit port faces a register in the neighbouring unit, so we give the
# neighbour a fifth of the cycle on each side.
set io_max [expr {0.2 * $clock_period}]
set output_min 0

# The driving register sits on the same balanced clock tree as ours, so its
# output cannot change before the tree insertion delay plus a clock-to-q. We
# take 300 ps for that, because a 20 ps minimum left the router with about
# 200 ps of hold to repair on every input after clock tree synthesis.
set input_min 300

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock core_clock -max $io_max $data_inputs
set_input_delay -clock core_clock -min $input_min $data_inputs
set_output_delay -clock core_clock -max $io_max [all_outputs]
set_output_delay -clock core_clock -min $output_min [all_outputs]
