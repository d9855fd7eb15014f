# second hold repair on global routes, as in hold_cts.tcl
global_route -start_incremental
estimate_parasitics -global_routing
repair_timing -hold -hold_margin $::env(HOLD_REPAIR_MARGIN) -hold_missed_only -max_buffer_percent 60 -verbose
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing
