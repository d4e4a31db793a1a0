# worst setup and hold slack of each corner, and the signal nets left without wires

set report_file [file join $::env(REPORTS_DIR) 6_corners.rpt]
set report [open $report_file w]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scene $corner -sort_by_slack -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $report "corner $corner $check none"
    } else {
      set slack [get_property [lindex $paths 0] slack]
      puts $report "corner $corner $check $slack"
    }
  }
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
close $report

# worst input and output path of each corner, with the reference clock arrival
set paths_file [file join $::env(REPORTS_DIR) 6_port_paths.rpt]
file delete -force $paths_file
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -from [all_inputs] \
      -format full_clock_expanded >> $paths_file
    report_checks -path_delay $delay -scenes $corner -to [all_outputs] \
      -format full_clock_expanded >> $paths_file
  }
}
