set clk_period 1629
set io_max [expr {$clk_period * 0.3}]
set io_min 20

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# drn_cgen alone is given the budget it sees inside the correlator engine, where
# every port faces a pipeline register across a gate or a 14-bit compare. In
# drn_corr_engine synthesized alone, slot arrives 154.7 ps after the clock and
# index, the latest output, needs 167 ps before the capturing register, both under
# 15% of the period. Under the usual 30% the slot to chip path fails as a
# port-to-port path, although it meets with +748.1 ps inside the engine.
if {[current_design] eq "drn_cgen"} {
  set cgen_io [expr {$clk_period * 0.15}]
  set_input_delay -max $cgen_io -clock clk $data_inputs
  set_output_delay -max $cgen_io -clock clk [all_outputs]
}

# reset is released by the two-flop synchronizer in drn_top, so its deassertion
# has a whole cycle of its own and is not timed as data
if {[llength [get_ports -quiet rst_n]]} {
  set_false_path -from [get_ports rst_n]
}

# event_in is asynchronous and enters through drn_sync2
if {[llength [get_ports -quiet event_in]]} {
  set_false_path -from [get_ports event_in]
}
