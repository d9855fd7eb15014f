# laypnr: figures of a routed unit at each corner, run through the flow's run target
source [file join [file dirname [info script]] pnr_limits.tcl]
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set cells 0
set std_area 0.0
set macros 0
set macro_area 0.0
set dbu [$block getDefUnits]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [string match "ENDCAP*" [$master getType]]} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set std_area [expr {$std_area + $area}]
  }
}
set die [$block getDieArea]
set die_width [expr {double([$die dx]) / $dbu}]
set die_height [expr {double([$die dy]) / $dbu}]

drt::check_drc -output_file $::env(REPORTS_DIR)/final_drc.rpt
set drc 0
set handle [open $::env(REPORTS_DIR)/final_drc.rpt]
foreach line [split [read $handle] "\n"] {
  if {[string match "violation type*" $line]} {
    incr drc
  }
}
close $handle

puts "pnr-report signal_nets $signal_nets"
puts "pnr-report unrouted_nets $unrouted"
puts "pnr-report wiring_faults [check_wiring]"
puts "pnr-report drc_violations $drc"
puts "pnr-report cells $cells"
puts "pnr-report cell_area [format %.1f $std_area]"
puts "pnr-report macros $macros"
puts "pnr-report macro_area [format %.1f $macro_area]"
puts "pnr-report die [format %.2fx%.2f $die_width $die_height]"
foreach corner {WC BC} {
  puts "pnr-report setup_$corner [format %.1f [worst_slack -max -corner $corner]]"
  puts "pnr-report hold_$corner [format %.1f [worst_slack -min -corner $corner]]"
}

# Recovery and removal are the checks of the reset release at the
# asynchronous clear and set pins. A unit without such a check prints none,
# which the report check fails.
set ::sta_recovery_removal_checks_enabled 1
foreach corner {WC BC} {
  foreach {check delay} {recovery max removal min} {
    set slack none
    set paths [find_timing_paths -path_group asynchronous -path_delay $delay -corner $corner]
    if {[llength $paths] > 0} {
      set slack [format %.1f [expr {[[lindex $paths 0] slack] * 1e12}]]
    }
    puts "pnr-report ${check}_$corner $slack"
  }
}
dict for {name count} [limit_counts final] {
  puts "pnr-report $name $count"
}
puts "pnr-report end"
