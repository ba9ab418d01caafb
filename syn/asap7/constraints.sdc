set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays are taken from a virtual clock that stands for the flops beyond the port. In the block, and
# in the system around it, those flops sit at the leaves of the same balanced clock tree as this unit's,
# so their clock arrives after the tree's insertion delay and not at the ideal edge. The tree that a
# layout of the block builds is balanced to its deepest leaves, and the front end's own tree already
# reaches its RAM macros 213 ps after the clock port at the fast corner, so 150 ps of source latency on
# the virtual clock is less than any leaf of the block sees at either corner. It moves input hold and
# output setup in favour of the unit, and input setup and output hold against it, by the same 150 ps.
create_clock -name vclk -period $clk_period
set_clock_latency -source 150 [get_clocks vclk]
set_clock_uncertainty 50 [get_clocks vclk]

set clk_port [get_ports clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -max 900 -clock vclk $data_inputs
set_input_delay -min 100 -clock vclk $data_inputs
set_output_delay -max 900 -clock vclk [all_outputs]
set_output_delay -min 100 -clock vclk [all_outputs]

# a unit run has only some of these ports
proc phc_false_from {pattern} {
  set ports [get_ports -quiet $pattern]
  if {[llength $ports] > 0} {
    set_false_path -from $ports
  }
}

# reset is asserted asynchronously and released through the reset synchronizer
phc_false_from rst_n
# these inputs are asynchronous and enter through the two-flop synchronizer
phc_false_from {phc_temp_hot phc_clk_ack}
# the granted point is held stable while the acknowledge is high and is sampled after it is synchronized
phc_false_from phc_clk_ack_point*
