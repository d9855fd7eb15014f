# After the clock tree: the port delays from the reference register
# (port_reference.tcl), the flow's timing repair on them, and a second hold
# repair. The flow's own repair in its clock tree step is skipped
# (SKIP_CTS_REPAIR_TIMING), because it would run on the delays from the ideal
# clock.
source [file join [file dirname [info script]] port_reference.tcl]
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose

# The flow's own repair stops at 20% hold buffers, which is too few where
# wide input ports feed registers and macros directly. The repair is run
# again with a higher cap, only at the ends that still miss hold.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_REPAIR_MARGIN) -hold_missed_only -max_buffer_percent 60 -verbose
source [file join [file dirname [info script]] reset_removal.tcl]
repair_removal 30 -placement
detailed_placement
check_placement -verbose
