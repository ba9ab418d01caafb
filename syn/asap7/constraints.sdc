set clk_period 3000
set clk_uncertainty 50
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty $clk_uncertainty [get_clocks clk]

# Port delays are taken from a virtual clock that stands for the flops beyond the port. In the block, and
# in the system around it, those flops sit at the leaves of the same balanced clock tree as this unit's,
# so their clock arrives after the tree's insertion delay and not at the ideal edge. The tree that a
# layout of the block builds is balanced to its deepest leaves, and the front end's own tree already
# reaches its RAM macros 213 ps after the clock port at the fast corner, so 150 ps of source latency on
# the virtual clock is less than any leaf of the block sees at either corner. It moves input hold and
# output setup in favour of the unit, and input setup and output hold against it, by the same 150 ps.
set vclk_latency 150
create_clock -name vclk -period $clk_period
set_clock_latency -source $vclk_latency [get_clocks vclk]
set_clock_uncertainty $clk_uncertainty [get_clocks vclk]

# port selection by name and direction
proc phc_ports {direction patterns} {
  set ports {}
  set candidates [expr {$direction eq "in" ? [all_inputs] : [all_outputs]}]
  foreach port $candidates {
    set name [get_full_name $port]
    if {$name eq "clk"} {
      continue
    }
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        lappend ports $port
        break
      }
    }
  }
  return $ports
}

proc phc_budget {direction patterns max min} {
  set ports [phc_ports $direction $patterns]
  if {[llength $ports] == 0} {
    return
  }
  if {$direction eq "in"} {
    set_input_delay -max $max -clock vclk $ports
    set_input_delay -min $min -clock vclk $ports
  } else {
    set_output_delay -max $max -clock vclk $ports
    set_output_delay -min $min -clock vclk $ports
  }
}

# A connection between two units that are laid out apart is budgeted in both runs. The receiver's
# maximum input delay is the driver's maximum output delay subtracted from the period, plus 150 ps for
# the route between the units and the skew between their trees, so every split below adds up to 3,150 ps.
# The minimum delays add up to -150 ps, so the driver holds its output 150 ps longer than the receiver
# assumes. That allowance is split evenly because both sides are flops at the same tree depth, so each
# side needs about 125 ps of clock-to-output delay, logic or hold buffers, its 75 ps share and its own
# 50 ps of hold uncertainty. Either side alone would need about 200 ps on every path.
set unit_min -75

# unit ports, with the default split
phc_budget in * 900 $unit_min
phc_budget out * 2250 $unit_min

# ports of the block
# In a unit run rst_n and phc_temp_hot come from the flops of the reset synchronizer and the temperature
# synchronizer, so they keep the unit budget, and recovery and removal are timed at the unit's flops.
set block_ports {phc_axi_* phc_apb_* phc_phy_* phc_dev_* phc_clk_*}
if {[current_design] eq "phc_top"} {
  lappend block_ports rst_n phc_temp_hot
}
phc_budget in $block_ports 900 100
phc_budget out $block_ports 900 100

# every input is driven by a typical buffer, and every output drives a buffer input (0.6 fF) and about
# 50 um of route between units at the platform's 0.17 fF/um
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [phc_ports in *]
set_load 10 [all_outputs]

if {[current_design] ne "phc_top"} {
  # The scheduler's bus registers drive the PHY and the tracker. In a unit run they are budgeted as a
  # unit connection, which is the stricter of the two at the scheduler.
  set bus_ports {phc_phy_row_* phc_phy_col_*}
  phc_budget in $bus_ports 900 $unit_min
  phc_budget out $bus_ports 2250 $unit_min

  # The tracker's outputs leave flops at its edge and reach the scheduler's pick, which is the longest
  # path of the block, so the tracker keeps only 350 ps of the cycle.
  # An output flop with so short a window cannot also hold its output 275 ps past the edge at the fast
  # corner, because a hold buffer takes about 2.3 times as long at the slow corner and would break its
  # setup. The hold allowance of this split and the next is therefore taken by the receivers, whose short
  # paths from these inputs can be delayed apart from their long ones. The minimum delays still add up
  # to -150 ps.
  set edge_min_out 75
  set edge_min_in [expr {-150 - $edge_min_out}]
  phc_budget in phc_btt_* 400 $edge_min_in
  phc_budget out phc_btt_* 2750 $edge_min_out

  # The refresh engine's request, claim and force also leave flops and enter the pick, where the request
  # type decides the row-hit flag of an entry inserted in the same cycle. Its outputs keep 450 ps.
  phc_budget in phc_ref_* 500 $edge_min_in
  phc_budget out phc_ref_* 2650 $edge_min_out
}

# The queues are laid out as blocks inside the scheduler, whose run times every path through them from their
# timing models, so their budgets are the scheduler's logic around them and not a split between units.
# queue_budgets.tcl, which make synth-units writes from the scheduler's own synthesis, gives each queue pin a
# setup and a hold time in the scheduler's frame, after the pin's share of the slack of every path through
# it. A queue's flops are taken to be clocked with the scheduler's, at the virtual clock's latency, which its
# ideal clock is given until clock tree synthesis. An input's delays are therefore its times, and an output's
# maximum delay is the period less the uncertainty and its time. The hold time of an input is moved 75 ps
# earlier, because the queue's own tree reaches its flops 42 to 54 ps before the virtual clock at the fast
# corner, and for the skew between the scheduler's leaves and the queue's clock pin. At an output that
# difference already works against the queue. A pin that the scheduler's synthesis does not time is not in
# the table and keeps the default unit budget.
if {[string match phc_sch_?q [current_design]]} {
  set_clock_latency $vclk_latency [get_clocks clk]
  source $::env(PHC_ROOT)/syn/asap7/queue_budgets.tcl
  set queue_skew 75
  set queue_ports {}
  foreach port [concat [all_inputs] [all_outputs]] {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} name
    dict lappend queue_ports $name $port
  }
  dict for {name times} [dict get $phc_queue_times [current_design]] {
    if {![dict exists $queue_ports $name]} {
      error "queue_budgets.tcl names $name, which [current_design] does not have, so it is older than the RTL"
    }
    lassign $times direction setup hold
    set ports [dict get $queue_ports $name]
    if {$direction eq "input"} {
      if {$setup ne "-"} {
        set_input_delay -max $setup -clock vclk $ports
      }
      if {$hold ne "-"} {
        set_input_delay -min [expr {$hold - $queue_skew}] -clock vclk $ports
      }
    } else {
      if {$setup ne "-"} {
        set_output_delay -max [expr {$clk_period - $clk_uncertainty - $setup}] -clock vclk $ports
      }
      if {$hold ne "-"} {
        set_output_delay -min [expr {$clk_uncertainty - $hold}] -clock vclk $ports
      }
    }
  }
  # A path from a queue input to a queue output starts and ends at flops of the scheduler, so its hold
  # follows the scheduler's clock tree alone, and the scheduler's run times it from the queue's fast-corner
  # model. The minimum delays of the table stand for paths to and from the queue's flops, and on such a
  # path they would count the skew allowance and the uncertainty twice.
  set queue_inputs {}
  foreach port [phc_ports in *] {
    if {[get_full_name $port] ne "rst_n"} {
      lappend queue_inputs $port
    }
  }
  set_false_path -hold -from $queue_inputs -to [all_outputs]
  # the read queue's search outputs are unused, since only the write queue is searched for links
  if {[current_design] eq "phc_sch_rq"} {
    set_false_path -to [get_ports -quiet {phc_sch_q_search_hit phc_sch_q_search_slot*}]
  }
}

# a unit run has only some of these ports
proc phc_false_from {pattern} {
  set ports [get_ports -quiet $pattern]
  if {[llength $ports] > 0} {
    set_false_path -from $ports
  }
}

if {[current_design] eq "phc_top"} {
  # reset is asserted asynchronously and released through the reset synchronizer
  phc_false_from rst_n
  # these inputs are asynchronous and enter through the two-flop synchronizer
  phc_false_from {phc_temp_hot phc_clk_ack}
}
# the granted point is held stable while the acknowledge is high and is sampled after it is synchronized
phc_false_from phc_clk_ack_point*
