# Once the clock tree is built, the unit's port delays count from the clock
# at one of its own registers, the reference, at each corner. In hal_top the
# units' trees are balanced so that their reference registers see the clock
# together, and a unit-to-unit connection then has one period between two
# references, which its split shares. The reference is the register clock pin
# whose WC arrival is the median of the unit's registers.
set arrivals {}
foreach pin [all_registers -clock_pins] {
  lappend arrivals [list [get_property $pin arrival_max_rise] [get_full_name $pin]]
}
if {[llength $arrivals] == 0} {
  error "port reference: the unit has no register clock pin"
}
set arrivals [lsort -real -index 0 $arrivals]
set middle [lindex $arrivals [expr {[llength $arrivals] / 2}]]
set ::hal_port_reference [get_pins [lindex $middle 1]]

unset_input_delay -clock clk_i [all_inputs -no_clocks]
unset_output_delay -clock clk_i [all_outputs]
read_sdc [file join [file dirname [info script]] constraints.sdc]

set first [lindex $arrivals 0 0]
set last [lindex $arrivals end 0]
puts [format "port reference: %s at %.1f ps WC, %.1f ps BC; registers %.1f to %.1f ps WC" \
  [get_full_name $::hal_port_reference] [get_property $::hal_port_reference arrival_max_rise] \
  [get_property $::hal_port_reference arrival_min_rise] $first $last]
