set split $::env(SYN_SPLIT)
set goal 64

proc read_text {file} {
  set channel [open $file r]
  set text [read $channel]
  close $channel
  return $text
}

# every module of the split must have its line, or the summary fails
set rows {}
foreach line [split [string trim [read_text $split/modules.txt]] "\n"] {
  set module [lindex $line 0]
  set file $split/buf/$module.fanout
  if {![file exists $file]} {
    puts "error: no register fan-out for $module ($file)"
    exit 1
  }
  set text [string trim [read_text $file]]
  if {![regexp {^register fanout (\d+) (\S+) (\S+) reset (\d+) (\S+)$} $text \
        -> loads name net reset_loads reset_net]} {
    puts "error: unreadable register fan-out for $module: $text"
    exit 1
  }
  if {$name ne $module} {
    puts "error: register fan-out of $module names $name"
    exit 1
  }
  lappend rows [list $loads $module $net $reset_loads $reset_net]
}
if {[llength $rows] == 0} {
  puts "error: no modules in $split/modules.txt"
  exit 1
}

set rows [lsort -integer -decreasing -index 0 $rows]
set report [open $split/fanout.rpt w]
set over 0
foreach row $rows {
  lassign $row loads module net reset_loads reset_net
  puts $report [format "%-36s %8d %-48s reset %d %s" $module $loads $net $reset_loads $reset_net]
  if {$loads > $goal} {
    incr over
  }
}
close $report

foreach row $rows {
  lassign $row loads module net
  puts [format "FIGURE register fan-out of %s before buffering (loads): measured %d (%s), target %d" \
    $module $loads $net $goal]
}
lassign [lindex $rows 0] loads module net
puts [format "modules over %d register loads: %d of %d" $goal $over [llength $rows]]
puts [format "FIGURE largest register fan-out before buffering (loads): measured %d (%s %s), target %d" \
  $loads $module $net $goal]
