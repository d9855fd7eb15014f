# laypnr: pins over their slew, capacitance and fanout limits, counted per corner
set ::limit_kinds {max_slew max_capacitance max_fanout}

# Each kind and corner is written to a report of its own and every row is
# counted. A line that is neither a heading nor a failing pin stops the run,
# so that a change of the report's layout cannot read as zero.
proc limit_count {stage kind corner} {
  set path [file join $::env(REPORTS_DIR) limits_${stage}_${kind}_${corner}.rpt]
  report_check_types -$kind -violators -corner $corner > $path
  set heading [string map {_ " "} $kind]
  set count 0
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || $line eq $heading || [regexp {^-+$} $line]
        || [regexp {^Pin\s+Limit\s} $line] || [string match {\[WARNING *} $line]} {
      continue
    }
    if {[regexp {\(VIOLATED\)$} $line]} {
      incr count
      continue
    }
    close $handle
    error "limit report $path: line not understood: $line"
  }
  close $handle
  return $count
}

# counts as a dict of kind_corner, checked against the timer's own totals
proc limit_counts {stage} {
  set counts [dict create]
  foreach kind $::limit_kinds {
    set sum 0
    foreach corner $::env(CORNERS) {
      set count [limit_count $stage $kind $corner]
      dict set counts ${kind}_$corner $count
      incr sum $count
    }
    set total [sta::${kind}_violation_count]
    if {($total == 0) != ($sum == 0)} {
      error "$kind at $stage: $total pins over the limit in all, $sum at the corners"
    }
  }
  return $counts
}

proc limit_total {counts} {
  set sum 0
  foreach count [dict values $counts] {
    incr sum $count
  }
  return $sum
}
