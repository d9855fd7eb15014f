# laypnr: hold repair may add buffers up to 60% of the cells, read through PRE_CTS_TCL
# and PRE_GLOBAL_ROUTE_TCL
# Units with thousands of input bits behind a deep clock tree (hal_dma) need more
# hold buffers than the default cap of repair_timing, which then stops with ends
# that miss hold. A given cap is an error once reached (RSZ-0060), so it only
# warns here, and the run goes on to the report, which fails on the hold slack.
if {[info commands pnr_flow_repair_timing] eq ""} {
  rename repair_timing pnr_flow_repair_timing
  proc repair_timing {args} {
    if {[lsearch -exact $args -max_buffer_percent] < 0} {
      lappend args -max_buffer_percent 60 -warn_on_max_buffer_count
    }
    uplevel 1 [list pnr_flow_repair_timing {*}$args]
  }
}
