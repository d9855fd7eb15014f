# gatesyn script: gatesyn tools/synth.tcl TOP OUT_DIR SDC THREADS CELL_LIBS MACRO_LIBS DONT_USE SOURCE_LISTS
# Each of the last four words is a Tcl list.

lassign $argv top out_dir sdc threads cell_libs macro_libs dont_use source_lists

# file lists
proc read_source_list {path} {
  global includes sources
  set handle [open $path]
  set text [read $handle]
  close $handle
  foreach line [split $text "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "+incdir+*" $line]} {
      foreach folder [split [string range $line 8 end] "+"] {
        if {$folder ne ""} {
          lappend includes $folder
        }
      }
    } elseif {[llength $line] == 2 && [lindex $line 0] eq "-f"} {
      read_source_list [lindex $line 1]
    } elseif {[string match "-*" $line] || [string match "+*" $line] || [llength $line] != 1} {
      error "synth: $path: line not understood: $line"
    } else {
      lappend sources $line
    }
  }
}

set includes {}
set sources {}
foreach path $source_lists {
  if {[string match "*.f" $path]} {
    read_source_list $path
  } else {
    lappend sources $path
  }
}

# libraries, macros last
set_thread_count $threads
foreach lib $cell_libs {
  read_liberty $lib
}
set_dont_use $dont_use
foreach lib $macro_libs {
  read_liberty $lib
}

# design
set read_options [list -top $top -define SYNTHESIS]
foreach folder [lsort -unique $includes] {
  lappend read_options -include $folder
}
foreach lib $macro_libs {
  lappend read_options -blackbox [file rootname [file tail $lib]]
}
read_rtl {*}$read_options {*}$sources
set_reset_inputs rst_ni
set_design_rules -same_polarity

# Buffer trees for signals read by four or more register or macro pins are
# built here rather than left to layout, so that the netlist timing below holds
# their delay.
set_layout_estimate -figures {pin_trees 4}
set ::env(DESIGN_NAME) $top
read_sdc $sdc

synthesize

# results
write_netlist $out_dir/$top.v

# Reports go to standard output, between section lines that synth.py splits on.
puts "synth-section timing"
report_checks -path_count 3 -as_given
puts "synth-section failing"
report_checks -path_count 100000 -slack_max 0 -format end -as_given
puts "synth-section reset"
report_checks -from [get_ports rst_ni] -path_count 1 -format end -as_given
puts "synth-section area"
report_cell_usage
puts "synth-section end"

set handle [open $out_dir/results.txt w]
puts $handle "top $top"
puts $handle "cells [llength [get_cells *]]"
puts $handle "worst_slack [worst_slack -max -as_given]"
puts $handle "total_negative_slack [total_negative_slack -max -as_given]"
close $handle
