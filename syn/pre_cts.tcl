# Hold repair after CTS may insert buffers up to half the instance count of a layout,
# instead of the flow's 20 %. A layout whose area is mostly macros has few instances, and
# the write-data pins of its macros, which hold for 50 ps, need several buffers each.
rename repair_timing bic_stock_repair_timing
proc repair_timing {args} {
  bic_stock_repair_timing -max_buffer_percent 50 {*}$args
}
