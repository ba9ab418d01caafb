# An output is held against the ideal edge of the virtual clock, but the unit's own clock tree and cells
# come out 10 to 15% faster with routed parasitics than with the estimates before routing, so an output
# repaired to the bare margin loses 30 to 45 ps by sign-off. A path between two flops loses the clock part
# on both sides and keeps its margin. Hold repair before routing therefore sees 50 ps more hold
# uncertainty on the virtual clock, and output_hold_restore.tcl puts back the constraint file's value
# before the step writes its constraints.
set_clock_uncertainty -hold 100 [get_clocks vclk]
