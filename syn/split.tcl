yosys -import

set top $::env(DRN_TOP)
set out $::env(DRN_SPLIT_DIR)
read_rtlil $::env(DRN_CANONICAL)
hierarchy -top $top

proc design_modules {} {
  return [tee -q -s result.string select -list-mod =* =A:blackbox %d =A:whitebox %d]
}

set modules [design_modules]
set is_design [dict create]
foreach module $modules {
  dict set is_design $module 1
}

# children of each module, from its cell lines
set text_of [dict create]
set children_of [dict create]
foreach module $modules {
  set text [tee -q -s result.string dump $module]
  dict set text_of $module $text
  set children {}
  foreach {line type} [regexp -all -inline -line {^\s*cell (\S+) } $text] {
    set type [string range $type 1 end]
    if {[dict exists $is_design $type] && [lsearch -exact $children $type] < 0} {
      lappend children $type
    }
  }
  dict set children_of $module $children
}

# leaves first
set order {}
set visited [dict create]
proc visit {module} {
  global order visited children_of
  if {[dict exists $visited $module]} {
    return
  }
  dict set visited $module 1
  foreach child [dict get $children_of $module] {
    visit $child
  }
  lappend order $module
}
visit $top

# Modules are compared with source locations dropped, children replaced by
# their representatives and internal names renumbered in order of first use,
# because slang gives every instance its own module even where the
# parameters and the elaborated logic are the same.
set rep_of [dict create]
set rep_by_key [dict create]
foreach module $order {
  set text [dict get $text_of $module]
  regsub -line {^module .*$} $text {} text
  regsub -all -line {^\s*attribute \\src .*\n} $text {} text
  set child_map {}
  foreach child [dict get $children_of $module] {
    lappend child_map "cell \\$child " "cell \\[dict get $rep_of $child] "
  }
  set text [string map $child_map $text]
  set numbering [dict create]
  set slots {}
  foreach {match token} [regexp -all -inline {\s(\$\S*\d\S*)} $text] {
    if {![dict exists $numbering $token]} {
      dict set numbering $token [dict size $numbering]
    }
    lappend slots "[regsub -all {\d+} $token {}]:[dict get $numbering $token]"
  }
  regsub -all {(\s)\$\S*\d\S*} $text {\1$} text
  set key "$text\n$slots"
  if {![dict exists $rep_by_key $key]} {
    dict set rep_by_key $key $module
  }
  dict set rep_of $module [dict get $rep_by_key $key]
}
unset text_of rep_by_key

# representatives get plain names, with a variant number where one source
# module has more than one distinct form
set reps {}
set variants [dict create]
foreach module $order {
  if {[dict get $rep_of $module] eq $module} {
    lappend reps $module
    dict lappend variants [lindex [split $module {$}] 0] $module
  }
}
set name_of [dict create]
dict for {base list} $variants {
  if {[llength $list] == 1} {
    dict set name_of [lindex $list 0] $base
  } else {
    set index 0
    foreach module $list {
      dict set name_of $module "${base}_v$index"
      incr index
    }
  }
}

# keep the representatives and point every instance at one
foreach module $reps {
  if {[dict get $name_of $module] ne $module} {
    yosys rename $module [dict get $name_of $module]
  }
}
foreach module $order {
  set name [dict get $name_of [dict get $rep_of $module]]
  if {$name ne $module} {
    chtype -map $module $name
  }
  if {[dict get $rep_of $module] ne $module} {
    delete =$module
  }
}
hierarchy -check -top $top
design -save dedup

set list_file [open "$out/modules.txt" w]
foreach module $order {
  puts $list_file "[dict get $name_of [dict get $rep_of $module]] $module"
}
close $list_file

# one file per distinct module, with its children as black boxes
blackbox {*}[design_modules]
design -save boxes
set jobs [open "$out/jobs.txt" w]
foreach module $reps {
  set name [dict get $name_of $module]
  design -load boxes
  delete =$name
  design -copy-from dedup =$name
  hierarchy -top $name
  write_rtlil "$out/$name.rtlil"
  puts $jobs $name
}
close $jobs
yosys log "split: [llength $order] modules, [llength $reps] distinct"
