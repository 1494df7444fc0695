# Port delays of a block refer to clock pins of its own registers, so that the
# port clock has the latency of the block's tree at each corner. A port delay
# keeps a single reference pin, so each direction takes the pin that is worse
# for hold, which is the earliest for inputs and the latest for outputs, ranked
# by the early arrival that the hold checks use. Setup at the ports is
# therefore credited with up to the skew of the tree. Before clock tree
# synthesis every pin has the ideal arrival and the choice is moot, so the
# layout moves the delays to the built tree after clock tree synthesis and
# again to the final tree before the corner report.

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

  # drn_cgen alone is given the budget it sees inside the correlator engine,
  # where every port faces a pipeline register across a gate or a 14-bit
  # compare. In drn_corr_engine synthesized alone, slot arrives 154.7 ps after
  # the clock and index, the latest output, needs 167 ps before the capturing
  # register, both under 15% of the period. Under the usual 30% the slot to chip
  # path fails as a port-to-port path, although it meets with +748.1 ps inside
  # the engine.
  if {[current_design] eq "drn_cgen"} {
    set io_max [expr {$clk_period * 0.15}]
  }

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
