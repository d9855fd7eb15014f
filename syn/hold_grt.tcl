# second hold repair on global routes, as in cts_repair.tcl
global_route -start_incremental
estimate_parasitics -global_routing
repair_timing -hold -hold_margin $::env(HOLD_REPAIR_MARGIN) -hold_missed_only -max_buffer_percent 60 -verbose
source [file join [file dirname [info script]] reset_removal.tcl]
repair_removal 20 -global_routing
# The hold buffers come after the flow's limit repair of this step, so the
# nets they drive or load are repaired here for slew and capacitance.
repair_design -slew_margin $::env(SLEW_MARGIN) -cap_margin $::env(CAP_MARGIN) -verbose
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing
