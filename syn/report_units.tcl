foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYN_NETLIST) {
  read_verilog $netlist
}
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_DIR)/constraint.sdc

# leaf cells per unit, with the units of both power domains listed apart
set total 0
array set unit_cells {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set path [get_full_name $cell]
  set levels [split $path /]
  set unit [lindex $levels 0]
  if {$unit in {u_aon u_core} && [llength $levels] > 2} {
    set unit [join [lrange $levels 0 1] /]
  } elseif {[llength $levels] == 1} {
    set unit "(top level)"
  }
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
  }
  incr unit_cells($unit)
  incr total
}
foreach unit [lsort [array names unit_cells]] {
  puts [format "unit %-32s %9d cells" $unit $unit_cells($unit)]
}

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end -digits 1
report_checks -path_delay max -format full_clock_expanded -digits 1
source $::env(SYN_DIR)/report_resets.tcl
report_worst_slack -max -digits 1
report_tns -digits 1
puts "cells: $total"
