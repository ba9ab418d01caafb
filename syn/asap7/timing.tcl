# slow-corner timing of the synthesized netlist before placement, after fanout buffering
set platform $::env(FLOW_HOME)/platforms/asap7
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $platform/lef/fakeregfile_64x64.lef
foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] {
  read_liberty $lib
}
read_liberty $platform/lib/NLDM/fakeregfile_64x64.lib
read_verilog $::env(PHC_NETLIST)
link_design phc_top
read_sdc $::env(PHC_SDC)
source $platform/setRC.tcl
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_max_fanout 24 [current_design]
repair_design -pre_placement -buffer_gain 4.0

# resets are unbuffered before placement, so only the data paths are reported
puts "worst slack"
report_worst_slack -max -digits 1
report_tns -digits 1
report_checks -path_group clk -path_delay max -group_path_count 5 -digits 1

set summary [open $::env(PHC_OUT)/timing_summary.txt w]
foreach unit {u_fe u_rrp u_fpu u_regs g_pc[0].u_sch g_pc[0].u_btt g_pc[0].u_ref} {
  set pins [get_pins -quiet -hierarchical "$unit/*"]
  if {[llength $pins] == 0} {
    puts $summary "$unit: no pins found"
    continue
  }
  set path [find_timing_paths -through $pins -path_delay max -group_path_count 1 -path_group clk]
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

# paths named by the design review
set named [open $::env(PHC_OUT)/timing_named.txt w]
set phc_named_missing 0
proc phc_named {out label through to} {
  if {[llength $through] == 0 || [llength $to] == 0} {
    puts $out "$label: pins not found"
    set ::phc_named_missing 1
    return
  }
  set path [find_timing_paths -through $through -to $to -path_delay max -group_path_count 1]
  if {[llength $path] == 0} {
    puts $out "$label: no constrained path"
    return
  }
  set p [lindex $path 0]
  puts $out [format "%-40s worst slack %8.1f ps  %s -> %s" $label [get_property $p slack] \
    [get_full_name [get_property $p startpoint]] [get_full_name [get_property $p endpoint]]]
}
set pick [get_pins -quiet -hierarchical {g_pc?0?.u_sch/*}]
set btt_d [get_pins -quiet -hierarchical {g_pc?0?.u_btt/*/D}]
phc_named $named "pick to tracker counter load" $pick $btt_d
# the row bus registers take the name of the port they drive when synthesis keeps the hierarchy
set act [get_pins -quiet -hierarchical {g_pc?0?.u_sch/phc_sch_phy_row_*_q*/QN g_pc?0?.u_sch/phc_sch_phy_row_*_q*/Q
  g_pc?0?.u_sch/phc_phy_row_*/QN g_pc?0?.u_sch/phc_phy_row_*/Q}]
set flags [get_pins -quiet -hierarchical {g_pc?0?.u_sch/u_rq.u_queue/phc_sch_q_flag_q*/D}]
phc_named $named "ACT row-hit broadcast" $act $flags
close $named
# a named path whose pins are gone is a failed check, not a skipped one
if {$phc_named_missing} {
  puts "a named path has no pins in the netlist"
  exit 1
}
