set clock_port i_clk
set clock_period 3125
set input_delay_max 625
set output_delay_max 625

# An input of a layout changes no earlier than a flop of the neighbouring layout can change
# its output after the same edge. The fastest clock-to-output of the library's flops at BC
# is 32 ps (DFFHQNx1 at its smallest slew and load), so inputs are given 30 ps, and outputs
# are checked against the edge itself.
set input_delay_min 30
set output_delay_min 0

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# The ports are timed from and to the clock pin of one flop of the design, because the flops
# that drive and capture them in the neighbouring unit sit at the leaves of the same clock
# tree. Against the bare clock edge, an input that goes straight to a flop or macro pin
# misses hold by the whole insertion delay of the tree once it is built. Before CTS the
# clock is ideal and the ports see the edge. A shell with no flop of its own has paths only
# from port to port, so its ports are timed from the edge, and the insertion delay of the
# neighbouring units adds to launch and capture alike.
set reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference [list -reference_pin $pin]
    break
  }
}

# every port but the clock, reset included, is timed as data
set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]

set_input_delay -clock core_clock {*}$reference -max $input_delay_max $data_inputs
set_input_delay -clock core_clock {*}$reference -min $input_delay_min $data_inputs
set_output_delay -clock core_clock {*}$reference -max $output_delay_max [all_outputs]
set_output_delay -clock core_clock {*}$reference -min $output_delay_min [all_outputs]
