# laypnr: hold and limits on the extracted parasitics of the detailed routes, POST_DETAIL_ROUTE_TCL of the flow
source [file join [file dirname [info script]] pnr_limits.tcl]

proc route_hold_slacks {} {
  set slacks {}
  foreach corner $::env(CORNERS) {
    lappend slacks $corner [worst_slack -min -corner $corner]
  }
  return $slacks
}

proc route_hold_missed {slacks} {
  foreach {corner slack} $slacks {
    if {$slack < 0} {
      return 1
    }
  }
  return 0
}

# margins of the flow's own limit repair, from the layout configuration
set route_design_args [list -slew_margin $::env(SLEW_MARGIN) -cap_margin $::env(CAP_MARGIN)]
set route_extract_args [list -ext_model_file $::env(RCX_RULES)]

# same rules and model as the extraction of the final report
define_process_corner -ext_model_index 0 X
extract_parasitics -for_timing -ext_model_file $::env(RCX_RULES)
set route_hold [route_hold_slacks]
puts "route hold: before repair $route_hold"
puts "route limits: before repair [limit_counts route_before]"

# A layout that meets hold on its routes is left as it is. Where an end
# misses, the routed repair adds hold buffers on the extracted parasitics,
# routes the changed nets again, and undoes a round that leaves timing,
# limits or design rules worse.
if {[route_hold_missed $route_hold]} {
  repair_routed_timing -hold_margin 0 -skip_layers \
    -extract_args $route_extract_args \
    -hold_args {-hold_missed_only -max_buffer_percent 60} \
    -design_args $route_design_args \
    -route_args $::all_args
  extract_parasitics -for_timing -ext_model_file $::env(RCX_RULES)
  puts "route hold: after repair [route_hold_slacks]"
} else {
  puts "route hold: met, no repair"
}

# The hold repair mends only the limits that a round of its own breaks, and a
# layout that met hold was not repaired at all. Pins still over a slew,
# capacitance or fanout limit get a repair of limits alone, without hold
# buffers, whose rounds are undone where they leave hold or setup worse.
set route_limits [limit_counts route_hold]
if {[limit_total $route_limits] > 0} {
  puts "route limits: before limit repair $route_limits"
  repair_routed_timing -hold_margin 0 -skip_hold -skip_layers \
    -extract_args $route_extract_args \
    -design_args $route_design_args \
    -route_args $::all_args
  extract_parasitics -for_timing -ext_model_file $::env(RCX_RULES)
  puts "route hold: after limit repair [route_hold_slacks]"
  puts "route limits: after limit repair [limit_counts route_limits]"
} else {
  puts "route limits: none over, no repair"
}
