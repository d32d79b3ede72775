set split $::env(SYN_SPLIT)

proc read_text {file} {
  set channel [open $file r]
  set text [read $channel]
  close $channel
  return $text
}

# module tree from the split
array set children {}
foreach line [split [string trim [read_text $split/modules.txt]] "\n"] {
  set children([lindex $line 0]) [lrange $line 1 end]
}

proc local_cells {module} {
  global split
  # a module of child instances only has no area column
  if {![regexp -line {^[ \t]+(\d+)[ \t]+(?:\S+[ \t]+)?cells$} [read_text $split/net/$module.stat] -> count]} {
    error "no cell count in $split/net/$module.stat"
  }
  return $count
}

# leaf cells of a module with everything below it
array set total_cells {}
proc leaf_cells {module} {
  global children total_cells
  if {[info exists total_cells($module)]} {
    return $total_cells($module)
  }
  set count [local_cells $module]
  foreach {child instances} $children($module) {
    set count [expr {$count - $instances + $instances * [leaf_cells $child]}]
  }
  set total_cells($module) $count
  return $count
}

# instances of every module in the whole design
array set instance_count {}
proc count_instances {module multiplier} {
  global children instance_count
  if {![info exists instance_count($module)]} {
    set instance_count($module) 0
  }
  incr instance_count($module) $multiplier
  foreach {child instances} $children($module) {
    count_instances $child [expr {$multiplier * $instances}]
  }
}
set top dbf_cluster
if {[info exists ::env(SYN_TOP)]} {
  set top $::env(SYN_TOP)
}
count_instances $top 1

# cells per unit, by instance of the top level, and for the cluster by
# instance of its two power domains
proc list_units {module prefix} {
  global split children
  set own [local_cells $module]
  set netlist [read_text $split/net/$module.v]
  foreach {match type instance} [regexp -all -inline -line {^\s+(\S+)\s+(\S+)\s+\($} $netlist] {
    if {![info exists children($type)]} {
      continue
    }
    incr own -1
    if {[regexp {^dbf_cluster_(aon|core)} $type]} {
      list_units $type $prefix$instance/
    } else {
      puts [format "unit %-32s %12d cells" $prefix$instance [leaf_cells $type]]
    }
  }
  set label [expr {$prefix eq "" ? "(top level)" : "$prefix (own cells)"}]
  puts [format "unit %-32s %12d cells" $label $own]
}
list_units $top ""
puts [format "cells: %d" [leaf_cells $top]]
if {[info exists ::env(SYN_SUMMARY)] && $::env(SYN_SUMMARY) eq "cells"} {
  exit
}

# worst register-to-register paths, each timed once in the module that
# holds both its ends, with the number of instances of that module
set paths {}
foreach module [array names instance_count] {
  foreach line [split [string trim [read_text $split/model/$module.paths]] "\n"] {
    if {$line ne ""} {
      lappend paths $line
    }
  }
}
puts [format "%9s %10s  %-28s %s" slack instances module "startpoint -> endpoint"]
foreach path [lrange [lsort -real -index 0 $paths] 0 9] {
  lassign $path slack module startpoint endpoint
  puts [format "%9.1f %10d  %-28s %s -> %s" $slack $instance_count($module) $module \
    $startpoint $endpoint]
}
set worst [lindex [lsort -real -index 0 $paths] 0]
puts [format "worst slack %.1f ps in %s" [lindex $worst 0] [lindex $worst 1]]

# worst slack per level of the bottom-up order, leaves at level 0
array set level {}
proc module_level {module} {
  global children level
  if {![info exists level($module)]} {
    set height 0
    foreach {child instances} $children($module) {
      set height [expr {max($height, [module_level $child] + 1)}]
    }
    set level($module) $height
  }
  return $level($module)
}
array set level_worst {}
foreach path $paths {
  set module [lindex $path 1]
  set height [module_level $module]
  if {![info exists level_worst($height)]
      || [lindex $path 0] < [lindex $level_worst($height) 0]} {
    set level_worst($height) $path
  }
}
foreach height [lsort -integer [array names level_worst]] {
  lassign $level_worst($height) slack module
  puts [format "level %d worst slack %.1f ps in %s" $height $slack $module]
}
