source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# reset has no buffer tree before placement, so its paths are left out of this report only
set_false_path -from [get_ports i_rst_n]

puts "worst setup paths before placement"
report_checks -path_delay max -group_path_count 30 -fields {slew capacitance fanout} -digits 1
report_checks -path_delay max -group_path_count 100 -sort_by_slack -format end -digits 1
report_worst_slack -max -digits 1
report_tns -max -digits 1
