foreach lef $::env(DRN_LEFS) {
  read_lef $lef
}
foreach lib $::env(DRN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(DRN_NETLIST)
link_design $::env(DRN_TOP)
read_sdc $::env(DRN_SDC)

# buffer the overloaded nets, the synchronized reset among them, as an
# unplaced netlist allows
repair_design -pre_placement

proc dict_or {dict_value key fallback} {
  if {[dict exists $dict_value $key]} {
    return [dict get $dict_value $key]
  }
  return $fallback
}

# units sit under u_top in the shipped builds and directly under a unit top
set unit_depth [expr {[string match drn_top_* $::env(DRN_TOP)] ? 1 : 0}]

# a pin is named after its cell, a port sits on the top
proc unit_of {pin} {
  set name [get_full_name $pin]
  set last [string last / $name]
  if {$last < 0} {
    return "(top)"
  }
  set parts [split [string range $name 0 [expr {$last - 1}]] {/.}]
  return [expr {[llength $parts] > $::unit_depth + 1 ? [lindex $parts $::unit_depth] : "(top)"}]
}

set unit_cells [dict create]
set unit_area [dict create]
set unit_macros [dict create]
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set name [get_full_name $cell]
  set parts [split $name {/.}]
  set unit [expr {[llength $parts] > $::unit_depth + 1 ? [lindex $parts $::unit_depth] : "(top)"}]
  set lib_cell [get_property $cell ref_name]
  set area [get_property [get_lib_cells */$lib_cell] area]
  dict incr unit_cells $unit
  dict set unit_area $unit [expr {[dict_or $unit_area $unit 0.0] + $area}]
  if {[string match fake* $lib_cell]} {
    dict incr unit_macros $unit
  }
}
puts "cells by unit"
puts [format "%-32s %10s %14s %7s" unit cells area_um2 macros]
foreach unit [lsort [dict keys $unit_cells]] {
  puts [format "%-32s %10d %14.1f %7d" $unit [dict get $unit_cells $unit] \
    [dict get $unit_area $unit] [dict_or $unit_macros $unit 0]]
}

# worst slack at every register, macro input and output, by the unit of the endpoint
set macro_inputs [get_pins -quiet -of_objects [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"] -filter "direction == input"]
set unit_slack [dict create]
foreach pin [concat [all_registers -data_pins] $macro_inputs [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {![string is double -strict $slack]} {
    continue
  }
  set unit [unit_of $pin]
  if {![dict exists $unit_slack $unit] || $slack < [dict get $unit_slack $unit]} {
    dict set unit_slack $unit $slack
  }
}
puts "worst slack by unit"
puts [format "%-32s %10s" unit slack_ps]
foreach unit [lsort [dict keys $unit_slack]] {
  puts [format "%-32s %10.1f" $unit [dict get $unit_slack $unit]]
}

puts "worst setup paths"
puts [format "%10s %6s  %s -> %s" slack_ps levels start end]
foreach path [find_timing_paths -path_delay max -group_path_count 20 -endpoint_path_count 1 -sort_by_slack] {
  # outputs along the path, less the launching register
  set levels -1
  foreach point [get_property $path points] {
    if {[get_property [get_property $point pin] direction] eq "output"} {
      incr levels
    }
  }
  puts [format "%10.1f %6d  %s -> %s" [get_property $path slack] $levels \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

puts "failing paths by unit"
set per_unit [dict create]
foreach path [find_timing_paths -path_delay max -group_path_count 5000 -endpoint_path_count 1 -slack_max 0 -sort_by_slack] {
  set unit [unit_of [get_property $path endpoint]]
  if {[dict_or $per_unit $unit 0] >= 25} {
    continue
  }
  dict incr per_unit $unit
  puts [format "%-12s %10.1f  %s -> %s" $unit [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
foreach unit [lsort [dict keys $per_unit]] {
  puts [format "failing endpoints shown for %s: %d" $unit [dict get $per_unit $unit]]
}
puts "worst path detail"
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -fields {fanout} -digits 1
report_tns -digits 1
report_wns -digits 1
