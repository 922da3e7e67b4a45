source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# no input may reach an output in the same cycle, reset included
set io_paths [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] \
  -path_delay max -group_path_count 100 -endpoint_path_count 1]
if {[llength $io_paths] > 0} {
  puts "combinational paths from an input to an output"
  report_checks -from [all_inputs -no_clocks] -to [all_outputs] -path_delay max \
    -group_path_count 100 -endpoint_path_count 1 -format end -digits 1
  report_checks -from [all_inputs -no_clocks] -to [all_outputs] -path_delay max -digits 1
  puts "SYNTH TIMING FAIL: [llength $io_paths] outputs reached combinationally from an input"
  exit 1
}
puts "no combinational path from an input to an output"

# reset has no buffer tree before placement, so its paths are left out of this report only
set_false_path -from [get_ports i_rst_n]

puts "worst setup paths before placement"
report_checks -path_delay max -group_path_count 30 -fields {slew capacitance fanout} -digits 1
report_checks -path_delay max -group_path_count 100 -sort_by_slack -format end -digits 1
report_worst_slack -max -digits 1
report_tns -max -digits 1
