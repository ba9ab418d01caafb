# the hold uncertainty of the virtual clock in constraints.sdc
set_clock_uncertainty -hold 50 [get_clocks vclk]
