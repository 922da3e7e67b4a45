set clock_port i_clk
set clock_period 3125
set input_delay_max 625
set input_delay_min 50
set output_delay_max 625
set output_delay_min 0

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# every port but the clock, reset included, is timed as data
set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]

set_input_delay -clock core_clock -max $input_delay_max $data_inputs
set_input_delay -clock core_clock -min $input_delay_min $data_inputs
set_output_delay -clock core_clock -max $output_delay_max [all_outputs]
set_output_delay -clock core_clock -min $output_delay_min [all_outputs]
