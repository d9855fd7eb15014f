# laypnr: hold on the extracted parasitics of the detailed routes, POST_DETAIL_ROUTE_TCL of the flow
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

# same rules and model as the extraction of the final report
define_process_corner -ext_model_index 0 X
extract_parasitics -for_timing -ext_model_file $::env(RCX_RULES)
set route_hold [route_hold_slacks]
puts "route hold: before repair $route_hold"

# A layout that meets hold on its routes is left as it is. Where an end
# misses, the routed repair adds hold buffers on the extracted parasitics,
# routes the changed nets again, and undoes a round that leaves timing,
# limits or design rules worse.
if {[route_hold_missed $route_hold]} {
  repair_routed_timing -hold_margin 0 -skip_layers \
    -extract_args [list -ext_model_file $::env(RCX_RULES)] \
    -hold_args {-hold_missed_only -max_buffer_percent 60} \
    -route_args $::all_args
  extract_parasitics -for_timing -ext_model_file $::env(RCX_RULES)
  puts "route hold: after repair [route_hold_slacks]"
} else {
  puts "route hold: met, no repair"
}
