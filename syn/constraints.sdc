set clk_period 1629
set io_max [expr {$clk_period * 0.3}]
set io_min 20

# Ports are timed against a virtual clock that reaches the neighbouring
# registers with the insertion delay of this block's own tree
# (DRN_IO_LATENCY, set per block in syn/config.mk). With the ports on the
# ideal edge, 2,473 input-fed registers of drn_msg missed hold by up to 312 ps
# after clock tree synthesis, which the hold repair had to fill with buffers.
set io_latency 0
if {[info exists ::env(DRN_IO_LATENCY)] && $::env(DRN_IO_LATENCY) ne ""} {
  set io_latency $::env(DRN_IO_LATENCY)
}
create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name clk_io -period $clk_period
set_clock_latency $io_latency [get_clocks clk]
set_clock_latency -source $io_latency [get_clocks clk_io]
set_clock_uncertainty 40 [all_clocks]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $io_max -clock clk_io $data_inputs
set_input_delay -min $io_min -clock clk_io $data_inputs
set_output_delay -max $io_max -clock clk_io [all_outputs]
set_output_delay -min $io_min -clock clk_io [all_outputs]

# drn_cgen alone is given the budget it sees inside the correlator engine, where
# every port faces a pipeline register across a gate or a 14-bit compare. In
# drn_corr_engine synthesized alone, slot arrives 154.7 ps after the clock and
# index, the latest output, needs 167 ps before the capturing register, both under
# 15% of the period. Under the usual 30% the slot to chip path fails as a
# port-to-port path, although it meets with +748.1 ps inside the engine.
if {[current_design] eq "drn_cgen"} {
  set cgen_io [expr {$clk_period * 0.15}]
  set_input_delay -max $cgen_io -clock clk_io $data_inputs
  set_output_delay -max $cgen_io -clock clk_io [all_outputs]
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
