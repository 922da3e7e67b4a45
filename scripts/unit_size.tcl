set out $::env(SIZE_DIR)

# read the design as the flow does, with the macros as black boxes and the hierarchy kept
set macro_files [lsort [glob dv/macros/*.v]]
set macro_args {}
foreach file $macro_files {
  lappend macro_args --blackboxed-module [file rootname [file tail $file]]
}
yosys read_slang --ignore-assertions --keep-hierarchy -f rtl/bic.f --top bic_top \
  {*}$macro_args {*}$macro_files
yosys hierarchy -check -top bic_top
yosys proc
yosys opt -fast
yosys memory
yosys opt -fast
yosys techmap
yosys opt -fast

# flatten below each unit of bic_top and of its tiering wrapper, so that every unit is one
# module
set modules [yosys tee -q -s result.string ls]
foreach module [regexp -all -inline {\S+\$bic_top\.(?:u_tier\.)?u_[a-z_]+(?=\s)} $modules] {
  yosys setattr -mod -set keep_hierarchy 1 $module
}
yosys flatten
yosys tee -o $out/unit_size.txt stat
