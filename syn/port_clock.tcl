# earliest and latest clock pin of the block's own registers, by the early
# arrival that hold uses
proc drn_clock_pin_span {} {
  set early ""
  set late ""
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin arrival_min_rise]
    if {![string is double -strict $arrival]} {
      continue
    }
    if {$early eq "" || $arrival < $early_arrival} {
      set early $pin
      set early_arrival $arrival
    }
    if {$late eq "" || $arrival > $late_arrival} {
      set late $pin
      set late_arrival $arrival
    }
  }
  if {$early eq ""} {
    error "no register clock pin to time the ports against"
  }
  return [list $early $late]
}

proc drn_port_constraints {} {
  set clk_period [get_property [get_clocks clk] period]
  set io_max [expr {$clk_period * 0.3}]
  set io_min 20

  # drn_cgen gets the 15% budget its ports have inside the correlator engine,
  # where each faces a register across a gate or a 14-bit compare
  if {[current_design] eq "drn_cgen"} {
    set io_max [expr {$clk_period * 0.15}]
  }

  # one reference pin per delay, so take the end of the tree that is worse for
  # hold and let setup be credited with up to the skew
  lassign [drn_clock_pin_span] early late
  set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
  set outputs [all_outputs]

  if {[llength $inputs]} {
    set_input_delay -min $io_min -clock clk -reference_pin $early $inputs
    set_input_delay -max $io_max -clock clk -reference_pin $early $inputs
  }
  if {[llength $outputs]} {
    set_output_delay -min $io_min -clock clk -reference_pin $late $outputs
    set_output_delay -max $io_max -clock clk -reference_pin $late $outputs
  }
  puts "port clock: inputs from [get_full_name $early], outputs to [get_full_name $late]"
}
