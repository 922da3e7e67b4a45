set top $::env(ELAB_TOP)
set file_list $::env(ELAB_FILE_LIST)
set memory_max_bits 4096

# read the design as synthesis sees it, with the macros as black boxes
set macro_files [lsort [glob dv/macros/*.v]]
set macro_args {}
foreach file $macro_files {
  lappend macro_args --blackboxed-module [file rootname [file tail $file]]
}
yosys read_slang --ignore-assertions -f $file_list --top $top {*}$macro_args {*}$macro_files
yosys hierarchy -check -top $top
yosys proc

set latches [yosys tee -q -s result.string select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*]
if {[string trim $latches] ne ""} {
  puts "ELAB FAIL: latches inferred"
  puts $latches
  exit 1
}

yosys flatten
yosys memory_collect

# arrays larger than this must sit behind the RAM wrappers, which map them onto macros
set memories [yosys tee -q -s result.string select -list t:\$mem_v2]
set oversized 0
foreach path [split [string trim $memories] "\n"] {
  if {$path eq ""} {
    continue
  }
  set index [string first "/" $path]
  set module [string range $path 0 [expr {$index - 1}]]
  set instance [string range $path [expr {$index + 1}] end]
  set width [rtlil::get_param -uint $module $instance WIDTH]
  set size [rtlil::get_param -uint $module $instance SIZE]
  if {$width * $size > $memory_max_bits} {
    puts "ELAB FAIL: array $instance is $size x $width bits outside a RAM wrapper"
    set oversized 1
  }
}
if {$oversized} {
  exit 1
}

# the slang frontend ties a variable that nothing assigns to x through a buffer
yosys write_rtlil $::env(ELAB_DIR)/elab.il
set handle [open $::env(ELAB_DIR)/elab.il r]
set netlist [read $handle]
close $handle
set undriven [regexp -all -inline -line {^\s*connect \\A \d+'x+\n\s*connect \\Y (.*)$} $netlist]
if {[llength $undriven] > 0} {
  foreach {match net} $undriven {
    puts "ELAB FAIL: undriven $net"
  }
  exit 1
}

# loops, undriven and multiply driven nets, initial values
if {[catch {yosys check -assert -noinit} message]} {
  puts "ELAB FAIL: $message"
  exit 1
}

yosys tee -o $::env(ELAB_DIR)/stat.txt stat
puts "ELAB PASS: $top"
