# Timing by corner and by unit

# Name the unit that holds a pin, from the first level of its path
proc timing_unit_of {pin_name} {
  set parts [split $pin_name /]
  if {[llength $parts] > 2} {
    return [lindex $parts 0]
  }
  return top
}

# Write one summary line per corner and check, the worst path, and the
# count of failing ends in each unit
proc report_corner_timing {stage} {
  set summary [open $::env(REPORTS_DIR)/${stage}_corners.rpt w]
  puts $summary "stage $stage"

  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      # Find the worst path, which may have positive slack
      set worst [find_timing_paths -path_delay $delay -corner $corner \
                   -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
      if {[llength $worst] == 0} {
        puts $summary "corner $corner $check none"
        continue
      }
      set worst_end [lindex $worst 0]
      set worst_slack [get_property $worst_end slack]
      set start_pin [get_full_name [get_property $worst_end startpoint]]
      set end_pin [get_full_name [get_property $worst_end endpoint]]

      # Sum the failing ends and count them by unit
      set failing [find_timing_paths -path_delay $delay -corner $corner \
                     -group_path_count 10000000 -endpoint_path_count 1 -slack_max 0]
      set total 0.0
      array unset by_unit
      foreach path_end $failing {
        set total [expr {$total + [get_property $path_end slack]}]
        set unit [timing_unit_of [get_full_name [get_property $path_end endpoint]]]
        if {![info exists by_unit($unit)]} {
          set by_unit($unit) 0
        }
        incr by_unit($unit)
      }

      puts $summary [format "corner %s %s wns %.1f tns %.1f failing %d" \
                       $corner $check $worst_slack $total [llength $failing]]
      puts $summary [format "worst %s %s %.1f %s %s -> %s %s" $corner $check \
                       $worst_slack [timing_unit_of $start_pin] $start_pin \
                       [timing_unit_of $end_pin] $end_pin]
      foreach unit [lsort [array names by_unit]] {
        puts $summary "unit $corner $check $unit $by_unit($unit)"
      }

      # Keep the worst paths in full for reading
      report_checks -path_delay $delay -corner $corner -group_path_count 10 \
        -endpoint_path_count 1 -format full_clock_expanded -fields {slew cap fanout} \
        > $::env(REPORTS_DIR)/${stage}_${corner}_${check}_paths.rpt
    }
  }
  close $summary
}

# Count the signal nets that connect two or more pins and carry no wire
proc report_unrouted {stage} {
  set signal 0
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial]} {
      continue
    }
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins < 2} {
      continue
    }
    incr signal
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  set summary [open $::env(REPORTS_DIR)/${stage}_routing.rpt w]
  puts $summary "stage $stage"
  puts $summary "nets $signal unrouted $unrouted"
  close $summary
}
