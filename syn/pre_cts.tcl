# Hold repair after CTS may insert buffers up to half the instance count of a layout,
# instead of the flow's 20 %. A layout whose area is mostly macros has few instances, and
# the write-data pins of its macros, which hold for 50 ps, need several buffers each.
# The library's hold buffer HB4xp67 (about 34 ps at BC, against 13 ps for BUFx2 in about
# 1.4 times the area) is open to the repair, which picks the buffer of most delay per
# area, so such a pin takes one or two cells instead of four; it stays out of every other
# step, as the platform's list of cells not to use asks.
rename repair_timing bic_stock_repair_timing
proc repair_timing {args} {
  set hold_cells [get_lib_cells */HB4xp67_ASAP7_75t_R]
  unset_dont_use $hold_cells
  set status [catch {bic_stock_repair_timing -max_buffer_percent 50 {*}$args} result options]
  set_dont_use $hold_cells
  return -options $options $result
}
