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

# other ports, rst_n of a block too, refer to the block's own clock tree
source [file join $::env(DRN_ROOT) syn port_clock.tcl]
drn_port_constraints
