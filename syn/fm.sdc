# Fumitory-MCC block constraints, one 400 MHz clock, times in ps

set clock_period 2500
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# Port budgets
# Every unit port faces a register in the neighbouring unit, so we give the
# neighbour a fifth of the cycle on each side.
set io_max [expr {0.2 * $clock_period}]
set output_min 0

# A data input can change as early as its driving register's clock-to-q at
# the fast corner. Yosys maps every flop to DFFHQx4, the library's only
# rising-edge flop with a true output, and the resizer keeps that function.
# Its fastest clock-to-q in the FF library is 46 ps, at 5 ps clock slew and
# 0.72 fF load, so no register can change its output earlier.
#
# Up to clock tree synthesis every clock is ideal with no latency, on our
# side and the neighbour's alike, so the 46 ps stand as they are. From CTS on
# our own registers see the propagated tree, while these delays stay on the
# latency-free edge at the port. A neighbour in the same balanced tree
# launches about one insertion delay later than that, so the flow's hold
# repair pads every input by roughly the insertion delay more than needed.
# We accept that pessimism until a unit has been through CTS and its insertion
# delay is known.
set input_min 46

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock core_clock -max $io_max $data_inputs
set_input_delay -clock core_clock -min $input_min $data_inputs
set_output_delay -clock core_clock -max $io_max [all_outputs]
set_output_delay -clock core_clock -min $output_min [all_outputs]
