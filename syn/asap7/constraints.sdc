set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set clk_port [get_ports clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -max 900 -clock clk $data_inputs
set_input_delay -min 100 -clock clk $data_inputs
set_output_delay -max 900 -clock clk [all_outputs]
set_output_delay -min 100 -clock clk [all_outputs]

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
