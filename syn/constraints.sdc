set clk_period 1629

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 40 [all_clocks]

# the pin of drn_top that feeds its reset synchronizer is asynchronous
if {[string match drn_top* [current_design]]} {
  set_false_path -from [get_ports -quiet rst_n]
}

# event_in is asynchronous and enters through drn_sync2
if {[llength [get_ports -quiet event_in]]} {
  set_false_path -from [get_ports event_in]
}

# Every other port, rst_n of a block among them, is timed against the clock at
# the block's own registers, so its latency is the measured tree at each corner
# once the clock is propagated. The reset of a block is the synchronized reset,
# whose release must meet recovery and removal at every clear pin.
source [file join $::env(DRN_ROOT) syn port_clock.tcl]
drn_port_constraints
