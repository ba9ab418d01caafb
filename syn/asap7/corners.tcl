# setup at the slow corner, hold at the fast corner, and both checks at the other corner for reference
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach {check delay corner} {setup max WC hold min BC setup max BC hold min WC} {
  set paths [find_timing_paths -scenes $corner -path_delay $delay -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    puts $report "$check $corner no constrained path"
    continue
  }
  set path [lindex $paths 0]
  puts $report [format "%s %s slack %.1f ps from %s to %s" $check $corner [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# flops, without the hard macros
set flops 0
foreach cell [all_registers -edge_triggered -cells] {
  if {[string match *_ASAP7_* [get_property $cell ref_name]]} {
    incr flops
  }
}
puts $report "flops $flops"

# signal nets with more than one pin and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"
close $report

report_checks -scenes WC -path_delay max -format full_clock_expanded -fields {slew cap fanout} \
  > $::env(REPORTS_DIR)/6_setup_WC.rpt
report_checks -scenes BC -path_delay min -format full_clock_expanded -fields {slew cap fanout} \
  > $::env(REPORTS_DIR)/6_hold_BC.rpt
