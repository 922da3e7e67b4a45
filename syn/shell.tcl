set top $::env(DESIGN_NAME)
set children {}
set anywhere {}
foreach module $::env(SYNTH_BLACKBOXES) {
  lappend children $top/t:$module
  lappend anywhere t:$module
}

proc shell_ports {top selection} {
  set patterns {}
  foreach path [split [string trim [tee -q -s result.string select -list {*}$selection]] "\n"] {
    if {$path ne ""} {
      set name [string range $path [string length $top/] end]
      lappend patterns $top/w:[string map {\\ \\\\ [ \\[ ] \\] * \\* ? \\?} $name]
    }
  }
  return $patterns
}

# pins of the children become ports of the shell, one port per bit
expose -evert -sep _ {*}$children
select -assert-none {*}$anywhere
splitnets -ports -format __ $top/i:* $top/o:*
opt_clean

# An output that no cell of the shell drives is a wire between two layouts, or a second port
# of a net that another output carries. Such outputs are found on a copy whose internal wires
# have private names, because a public internal wire would otherwise stand for its net ahead
# of the output ports.
design -save shell
yosys rename -hide $top/w:*
opt_clean
set outputs [shell_ports $top [list $top/o:* $top/c:* %co1 %d]]
design -load shell
if {[llength $outputs]} {
  delete -output {*}$outputs
}
opt_clean

# inputs that no cell of the shell reads, the clock kept for the constraints
set inputs [shell_ports $top [list $top/i:* $top/c:* %ci1 %d $top/w:i_clk %d]]
if {[llength $inputs]} {
  delete -input {*}$inputs
}
opt_clean
