# the clock uncertainty applies to hold as well, so nearly every endpoint needs hold buffers and the
# repair is given a larger share of new buffers than the flow's own call allows
# The platform keeps its hold cells out of use. Here they are released, because HB4xp67 gives about three
# times the delay of the smallest buffer for 1.4 times its area, so a unit's hold repair needs a third as
# many cells and stays within its buffer count.
set hold_cells [get_lib_cells */HB4xp67_ASAP7_75t_R]
unset_dont_use $hold_cells

# An output is held against the ideal edge of the virtual clock, but the unit's own clock tree and cells
# come out 10 to 15% faster with routed parasitics than with the estimates of this step, so an output
# repaired to the bare margin loses 30 to 45 ps by sign-off. Outputs are therefore repaired against 50 ps
# more hold uncertainty of the virtual clock, which then goes back to the constraint file's 50 ps.
set vclk_hold_uncertainty 50
set_clock_uncertainty -hold [expr {$vclk_hold_uncertainty + 50}] [get_clocks vclk]
repair_timing -setup_margin 0 -hold_margin $::env(HOLD_SLACK_MARGIN) -repair_tns 100 \
  -max_buffer_percent $::env(PHC_HOLD_BUFFER_PERCENT) -verbose
set_clock_uncertainty -hold $vclk_hold_uncertainty [get_clocks vclk]

set_dont_use $hold_cells
detailed_placement
check_placement -verbose
