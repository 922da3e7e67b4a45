set dir $::env(ELAB_DIR)
set top $::env(ELAB_TOP)

# port list of the elaborated top
set handle [open $dir/elab.il r]
set netlist [read $handle]
close $handle
set start [string first "\nmodule \\$top\n" $netlist]
if {$start < 0} {
  puts "IO PATHS FAIL: module $top not found in $dir/elab.il"
  exit 1
}
set header [string range $netlist $start [string first "\nend\n" $netlist $start]]
set inputs {}
set outputs {}
foreach {match width direction name} [regexp -all -inline -line \
    {^\s*wire (?:width (\d+) )?(input|output) \d+ \\(\S+)$} $header] {
  if {$width eq ""} {
    set width 1
  }
  if {$direction eq "input"} {
    lappend inputs $name $width
  } else {
    lappend outputs $name $width
  }
}
if {[llength $inputs] == 0 || [llength $outputs] == 0} {
  puts "IO PATHS FAIL: no ports found on $top"
  exit 1
}

# feed the OR of every output back into every input except the clock, so that any
# combinational path from an input to an output closes a loop that check reports
set text "module bic_io_loop (\n  input  logic i_clk,\n  input  logic i_hold,\n  output logic o_loop\n);\n"
set ports "    .i_clk(i_clk)"
set terms {}
set line_of {}
foreach {name width} $outputs {
  append text "  logic \[$width-1:0\] $name;\n"
  append ports ",\n    .$name\($name\)"
  lappend terms "(|$name)"
}
foreach {name width} $inputs {
  if {$name eq "i_clk"} {
    continue
  }
  append text "  logic \[$width-1:0\] in_$name;\n"
  dict set line_of [expr {[regexp -all "\n" $text] + 1}] $name
  append text "  assign in_$name = {$width{o_loop}} ^ {$width{i_hold}};\n"
  append ports ",\n    .$name\(in_$name\)"
}
append text "  assign o_loop = [join $terms { | }];\n"
append text "  $top u_top (\n$ports\n  );\nendmodule\n"
set handle [open $dir/io_loop.sv w]
puts -nonewline $handle $text
close $handle

yosys read_rtlil $dir/elab.il
yosys read_verilog -sv $dir/io_loop.sv
yosys hierarchy -top bic_io_loop
yosys flatten
yosys tee -q -o $dir/io_paths.log check

# each reported loop names the input it left and the output it reached
set handle [open $dir/io_paths.log r]
set report [read $handle]
close $handle
set paths {}
set loops [regexp -all -inline {found logic loop.*?(?=found logic loop|Found and reported)} $report]
foreach loop $loops {
  set from [regexp -inline {io_loop\.sv:(\d+)\$\d+ \(\$xor\)} $loop]
  set to [regexp -all -inline {wire \\u_top\.(o_[A-Za-z0-9_]+)\M} $loop]
  set from_name "?"
  foreach number [lrange $from 1 end] {
    if {[dict exists $line_of $number]} {
      set from_name [dict get $line_of $number]
    }
  }
  set to_name [expr {[llength $to] ? [lindex $to 1] : "?"}]
  dict set paths "$from_name -> $to_name" 1
}
if {[dict size $paths] > 0} {
  foreach path [lsort [dict keys $paths]] {
    puts "IO PATHS FAIL: combinational path $path"
  }
  puts "IO PATHS FAIL: [llength $loops] paths in all, listed in $dir/io_paths.log"
  exit 1
}
if {![regexp {Found and reported 0 problems} $report]} {
  puts "IO PATHS FAIL: check reported problems, see $dir/io_paths.log"
  exit 1
}
puts "IO PATHS PASS: $top"
