# OpenSTA alone keeps the hierarchy of the netlist, which OpenROAD flattens, so the unit pins exist
# here. The netlist is timed as synthesized, without the buffering of repair_design.
foreach lib $::env(DRN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(DRN_NETLIST)
link_design $::env(DRN_TOP)
read_sdc $::env(DRN_SDC)

# units sit under u_top in the shipped builds, and a unit top is its own unit with its ports as pins
set unit_pattern {^drn_(fe|snap|acq|corr|trk|fsync|ldpc|msg|time|host)(_v[0-9]+)?$}
set units {}
foreach cell [get_cells -quiet u_top/*] {
  if {[get_property $cell is_hierarchical] && [regexp $unit_pattern [get_property $cell ref_name]]} {
    lappend units $cell
  }
}
set shipped [string match drn_top_* $::env(DRN_TOP)]
if {$shipped && [llength $units] < 10} {
  puts "unit boundary paths not produced: [llength $units] units under u_top, at least 10 expected"
  exit 1
}

proc path_line {unit path inside} {
  set first [expr {[llength $inside] ? [lindex $inside 0] : "-"}]
  set last [expr {[llength $inside] ? [lindex $inside end] : "-"}]
  return [format "%-12s %10.1f  %s -> %s -> %s -> %s" $unit [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] $first $last \
    [get_full_name [get_property $path endpoint]]]
}

set lines {}
if {$shipped} {
  foreach unit $units {
    set name [get_full_name $unit]
    set label [lindex [split $name /] end]
    set unit_inputs [get_pins -quiet $name/* -filter "direction == input"]
    set unit_outputs [get_pins -quiet $name/* -filter "direction == output"]
    if {[llength $unit_inputs] == 0 || [llength $unit_outputs] == 0} {
      puts "unit boundary paths not produced: no pins on $name"
      exit 1
    }
    foreach path [find_timing_paths -path_delay max -through $unit_inputs -through $unit_outputs \
        -group_path_count 1000 -endpoint_path_count 1 -sort_by_slack] {
      # the first and last cell pins inside the unit stand for the unit pins it crosses
      set inside {}
      foreach point [get_property $path points] {
        set pin_name [get_full_name [get_property $point pin]]
        if {[string first "$name/" $pin_name] == 0} {
          lappend inside $pin_name
        }
      }
      lappend lines [path_line $label $path $inside]
    }
  }
} else {
  foreach path [find_timing_paths -path_delay max -from [all_inputs] -to [all_outputs] \
      -group_path_count 1000 -endpoint_path_count 1 -sort_by_slack] {
    lappend lines [path_line $::env(DRN_TOP) $path {}]
  }
}

puts "unit boundary paths"
puts [format "%-12s %10s  %s" unit slack_ps "start -> first pin in unit -> last pin in unit -> end"]
foreach line $lines {
  puts $line
}
puts "unit boundary paths found: [llength $lines]"
