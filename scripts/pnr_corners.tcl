source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# the parasitics that the flow extracted for its final report
read_spef $::env(RESULTS_DIR)/6_final.spef

# The final report gives the worst slack over both corners together, so each corner is
# timed here on its own.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack] 0]
    if {$path eq ""} {
      error "no $check path at corner $corner"
    }
    puts "pnr: $corner $check [sta::format_time [$path slack] 1]"
    report_checks -path_delay $delay -corner $corner -fields {slew cap fanout}
  }
}

# signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "pnr: unrouted $unrouted"

# instances and their area, filler cells left out
set cells 0
set area 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "CORE_SPACER"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight]}]
}
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
puts "pnr: cells $cells"
puts [format "pnr: area %.1f" [expr {$area / $dbu / $dbu}]]
