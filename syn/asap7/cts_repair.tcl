# the clock uncertainty applies to hold as well, so nearly every endpoint needs hold buffers and the
# repair is given a larger share of new buffers than the flow's own call allows
# The platform keeps its hold cells out of use. Here they are released, because HB4xp67 gives about three
# times the delay of the smallest buffer for 1.4 times its area, so a unit's hold repair needs a third as
# many cells and stays within its buffer count.
set hold_cells [get_lib_cells */HB4xp67_ASAP7_75t_R]
unset_dont_use $hold_cells
repair_timing -setup -setup_margin 0 -repair_tns 100 -verbose

# The delay cells are slow at the slow corner, and an input path padded at this step's estimates with 30 ps
# of setup to spare had -29 ps after routing, so the hold repair places a delay cell only where 80 ps of
# setup slack remain.
source $::env(PHC_ROOT)/syn/asap7/output_hold_raise.tcl
repair_timing -hold -setup_margin 80 -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(PHC_HOLD_BUFFER_PERCENT) -verbose
source $::env(PHC_ROOT)/syn/asap7/output_hold_restore.tcl

set_dont_use $hold_cells
detailed_placement
check_placement -verbose
