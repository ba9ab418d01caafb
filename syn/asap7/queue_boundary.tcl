# Arrival and required times at the pins of the scheduler's queues, from which the queues' port budgets
# are taken. The design is linked flat, so a queue pin is found by the net that the scheduler's netlist
# connects to it, and is timed at that net's pins inside the queue (an input) or outside it (an output).
# Only paths into flops count, because the scheduler's outputs are its own budget. The pins are found
# before fanout buffering, which splits the nets, and timed after it.

proc phc_netlist_text {netlist} {
  set file [open $netlist]
  set text [read $file]
  close $file
  return $text
}

proc phc_instance_nets {text instance} {
  set start [string first " $instance (\n" $text]
  set end [string first "\n  );" $text $start]
  set connections {}
  foreach line [split [string range $text $start $end] "\n"] {
    if {![regexp {^\s*\.(\w+)\((.*)\),?$} $line -> pin expression]} {
      continue
    }
    set expression [string trim $expression]
    if {[string index $expression 0] eq "\{"} {
      set expression [string range $expression 1 end-1]
    }
    set nets {}
    foreach part [split $expression ,] {
      set part [string trim [string trimleft [string trim $part] "\\"]]
      if {[regexp {^[0-9]+'} $part]} {
        continue
      }
      if {[regexp {^(.*)\[([0-9]+):([0-9]+)\]$} $part -> base high low]} {
        for {set bit $high} {$bit >= $low} {incr bit -1} {
          lappend nets "$base\[$bit\]"
        }
      } else {
        lappend nets $part
      }
    }
    dict set connections $pin $nets
  }
  return $connections
}

proc phc_module_outputs {text instance} {
  set start [string first "\$phc_sch.$instance (" $text]
  set end [string first "\nendmodule" $text $start]
  return [regexp -all -inline {\n\s*output\s+(?:\[[0-9]+:[0-9]+\]\s+)?(\w+);} [string range $text $start $end]]
}

proc phc_find_nets {names} {
  set nets {}
  foreach name $names {
    set found [get_nets -quiet $name]
    if {[llength $found] == 0} {
      set found [get_nets -quiet "$name\[*\]"]
    }
    lappend nets {*}$found
  }
  return $nets
}

proc phc_queue_pins {netlist} {
  set text [phc_netlist_text $netlist]
  set result {}
  foreach queue {u_rq u_wq} {
    set outputs {}
    foreach {match name} [phc_module_outputs $text $queue] {
      dict set outputs $name 1
    }
    dict for {pin names} [phc_instance_nets $text $queue] {
      if {$pin eq "clk" || $pin eq "rst_n"} {
        continue
      }
      set direction [expr {[dict exists $outputs $pin] ? "output" : "input"}]
      set through {}
      foreach net [phc_find_nets $names] {
        foreach net_pin [get_pins -quiet -of_objects $net] {
          set inside [string match "$queue/*" [get_full_name $net_pin]]
          set load [expr {[get_property $net_pin direction] eq "input"}]
          if {$load && $inside == ($direction eq "input")} {
            lappend through $net_pin
          }
        }
      }
      dict set result "$queue $pin" [list $direction $through]
    }
  }
  return $result
}

proc phc_queue_boundary {queue_pins file_name} {
  set registers [all_registers -data_pins]
  set boundary [open $file_name w]
  dict for {key value} $queue_pins {
    lassign $key queue pin
    lassign $value direction through
    if {[llength $through] == 0} {
      puts $boundary [format "%s %s %s unconnected" $queue $pin $direction]
      continue
    }
    set paths [find_timing_paths -through $through -to $registers -path_delay max -path_group {clk vclk} \
      -group_path_count 200 -endpoint_path_count 1]
    set latest {}
    set earliest {}
    set count 0
    foreach path $paths {
      if {$path eq "NULL"} {
        continue
      }
      set slack [get_property $path slack]
      foreach point [get_property $path points] {
        if {$point eq "NULL"} {
          continue
        }
        if {[lsearch -exact $through [get_property $point pin]] < 0} {
          continue
        }
        set arrival [get_property $point arrival]
        set required [expr {$arrival + $slack}]
        if {$latest eq "" || $arrival > $latest} {
          set latest $arrival
        }
        if {$earliest eq "" || $required < $earliest} {
          set earliest $required
        }
        incr count
        break
      }
    }
    if {$count == 0} {
      puts $boundary [format "%s %s %s unconstrained" $queue $pin $direction]
    } else {
      puts $boundary [format "%s %s %s %d %.1f %.1f" $queue $pin $direction $count $latest $earliest]
    }
  }
  close $boundary
}
