# slow-corner timing of the synthesized netlist, before placement
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] {
  read_liberty $lib
}
read_liberty $lib_dir/fakeregfile_64x64.lib
read_verilog $::env(PHC_NETLIST)
link_design phc_top
read_sdc $::env(PHC_SDC)

puts "worst slack"
report_worst_slack -max
report_tns
report_checks -path_delay max -format full_clock_expanded -digits 1

set summary [open $::env(PHC_OUT)/timing_summary.txt w]
foreach unit {u_fe u_rrp u_fpu u_regs g_pc[0].u_sch g_pc[0].u_btt g_pc[0].u_ref} {
  set pins [get_pins -quiet -hierarchical "$unit/*"]
  if {[llength $pins] == 0} {
    puts $summary "$unit: no pins found"
    continue
  }
  set path [find_timing_paths -through $pins -path_delay max -group_path_count 1]
  if {[llength $path] == 0} {
    puts $summary "$unit: no constrained path"
    continue
  }
  set slack [get_property [lindex $path 0] slack]
  set end [get_full_name [get_property [lindex $path 0] endpoint]]
  set start [get_full_name [get_property [lindex $path 0] startpoint]]
  puts $summary [format "%-18s worst slack %8.1f ps  %s -> %s" $unit $slack $start $end]
}
close $summary
