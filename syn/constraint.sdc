set clock_port i_clk
set clock_period 3125
set clock_insertion 100
set input_delay_max 625
set input_delay_min 50
set output_delay_max 625
set output_delay_min 0

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# The ports are timed against a virtual clock that arrives 100 ps after the edge at both
# corners, because the flops that drive and capture them in the neighbouring unit sit at the
# leaves of a clock tree too. Against the bare edge, an input that goes straight to a flop or
# macro pin misses hold by the whole insertion delay of the unit's own tree, which is 88 to
# 179 ps in the copy unit. 100 ps is about that tree's shortest insertion delay.
create_clock -name io_clock -period $clock_period
set_clock_latency -source $clock_insertion [get_clocks io_clock]

# the same delay stands in for the tree until it is built, and gives way to it after
set_clock_latency $clock_insertion [get_clocks core_clock]

# every port but the clock, reset included, is timed as data
set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]

set_input_delay -clock io_clock -max $input_delay_max $data_inputs
set_input_delay -clock io_clock -min $input_delay_min $data_inputs
set_output_delay -clock io_clock -max $output_delay_max [all_outputs]
set_output_delay -clock io_clock -min $output_delay_min [all_outputs]
