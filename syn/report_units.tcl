foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYN_NETLIST) {
  read_verilog $netlist
}
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_DIR)/constraint.sdc

# the reset nets span the whole cluster, so their delay before placement
# says little and only data pins are timed
set_false_path -from [get_ports rst]
# the exception is given on the hierarchical driver pins, because OpenSTA
# does not carry a net name of the top level down to the leaf pins
set_false_path -through [get_pins {u_aon/u_reset_sync/rst_out u_aon/u_pmr/compute_rst u_aon/u_pmr/retained_rst}]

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
report_worst_slack -max -digits 1
report_tns -digits 1
puts "cells: $total"
