# The repairs of hold leave the removal checks at the asynchronous clear and
# set pins alone. Where the reset release comes too early for removal at a
# corner, buffers are added in series at the rst_ni port, which delays the
# whole reset tree. Recovery has most of the period to spare, so the delay
# costs nothing there.
proc worst_removal {} {
  set worst 1e30
  foreach corner $::env(CORNERS) {
    set paths [find_timing_paths -path_group asynchronous -path_delay min -corner $corner]
    if {[llength $paths] > 0} {
      set worst [expr {min($worst, [[lindex $paths 0] slack] * 1e12)}]
    }
  }
  return $worst
}

proc repair_removal {margin parasitics} {
  set ::sta_recovery_removal_checks_enabled 1
  set net [get_nets -of_objects [get_ports rst_ni]]
  set added 0
  set slack [worst_removal]
  while {$slack < $margin && $added < 40} {
    insert_buffer -buffer_cell BUFx2_ASAP7_75t_R -net $net -buffer_name reset_delay
    incr added
    estimate_parasitics $parasitics
    set slack [worst_removal]
  }
  puts "reset removal: $added buffers at rst_ni, worst removal slack [format %.1f $slack] ps"
}
