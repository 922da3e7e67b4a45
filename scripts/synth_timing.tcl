source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# unit instance of a cell or pin name, below bic_top or its tiering wrapper, with its
# generate block if it has one, or the block itself for glue logic; cell names in the
# database escape the brackets of a generate block, pin names do not
proc unit_of {name} {
  set pattern {^\\?(?:u_tier[./])?((?:g_[A-Za-z0-9_]+\\?\[[0-9]+\\?\]\.)?u_[A-Za-z0-9_]+)}
  if {[regexp $pattern $name match unit]} {
    return [string map {\\ {}} $unit]
  }
  return $::env(DESIGN_NAME)
}

# cells, flops and macros per unit
set sizes [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set unit [unit_of [$inst getName]]
  set master [$inst getMaster]
  dict incr sizes "$unit cells"
  if {[$master isBlock]} {
    dict incr sizes "$unit macros"
  } elseif {[string match "DFF*" [$master getName]]} {
    dict incr sizes "$unit flops"
  }
}
set units [lsort -unique [lmap key [dict keys $sizes] {lindex $key 0}]]
puts "size by unit"
puts [format "%-16s %10s %8s %7s" unit cells flops macros]
set totals {0 0 0}
foreach unit $units {
  set row {}
  foreach kind {cells flops macros} {
    lappend row [expr {[dict exists $sizes "$unit $kind"] ? [dict get $sizes "$unit $kind"] : 0}]
  }
  puts [format "%-16s %10d %8d %7d" $unit {*}$row]
  set totals [lmap total $totals count $row {expr {$total + $count}}]
}
puts [format "%-16s %10d %8d %7d" total {*}$totals]

# no input may reach an output in the same cycle, reset included; inside the block a unit
# may have such paths, so they fail only the top
set io_paths [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] \
  -path_delay max -group_path_count 100 -endpoint_path_count 1]
if {[llength $io_paths] > 0} {
  puts "combinational paths from an input to an output"
  report_checks -from [all_inputs -no_clocks] -to [all_outputs] -path_delay max \
    -group_path_count 100 -endpoint_path_count 1 -format end -digits 1
  report_checks -from [all_inputs -no_clocks] -to [all_outputs] -path_delay max -digits 1
  if {$::env(DESIGN_NAME) eq "bic_top"} {
    puts "SYNTH TIMING FAIL: [llength $io_paths] outputs reached combinationally from an input"
    exit 1
  }
} else {
  puts "no combinational path from an input to an output"
}

# reset paths carry the estimated delay and leaf slew of the block's reset tree on the
# port's own net, which has no wire and an ideal driver before placement
foreach figure {RESET_TREE_DELAY RESET_TREE_SLEW} {
  if {![info exists ::env($figure)] || ![string is double -strict $::env($figure)]} {
    puts "SYNTH TIMING FAIL: $figure is not set to a number of picoseconds"
    exit 1
  }
}
set reset_loads [get_pins -of_objects [get_nets i_rst_n] -filter "direction==input"]
if {[llength $reset_loads] == 0} {
  puts "SYNTH TIMING FAIL: the reset port drives no pin"
  exit 1
}
set_assigned_delay -net -max -scene $::env(CORNER) -from [get_ports i_rst_n] -to $reset_loads \
  $::env(RESET_TREE_DELAY)
set_assigned_transition -max -scene $::env(CORNER) $::env(RESET_TREE_SLEW) $reset_loads

puts "worst setup paths before placement"
report_checks -path_delay max -group_path_count 30 -fields {slew capacitance fanout} -digits 1
report_checks -path_delay max -group_path_count 100 -sort_by_slack -format end -digits 1
report_worst_slack -max -digits 1
report_tns -max -digits 1

set reset_paths [find_timing_paths -from [get_ports i_rst_n] -path_delay max]
if {[llength $reset_paths] == 0} {
  puts "SYNTH TIMING FAIL: no timed path starts at the reset port"
  exit 1
}
puts "worst setup path from reset (tree estimate $::env(RESET_TREE_DELAY) ps,\
  leaf slew $::env(RESET_TREE_SLEW) ps)"
report_checks -from [get_ports i_rst_n] -path_delay max -fields {slew capacitance fanout} \
  -digits 1

# worst setup slack at the flops, macros and outputs of each unit
set worst [dict create]
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {$slack eq "INF" || $slack eq ""} {
    continue
  }
  set unit [unit_of [get_full_name $pin]]
  if {![dict exists $worst $unit] || $slack < [dict get $worst $unit]} {
    dict set worst $unit $slack
  }
}
puts "worst setup slack by unit (ps)"
foreach unit [lsort [dict keys $worst]] {
  puts [format "%-16s %8.1f" $unit [dict get $worst $unit]]
}
