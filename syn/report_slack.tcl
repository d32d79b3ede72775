foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYN_NETLIST) {
  read_verilog $netlist
}
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_DIR)/constraint.sdc

report_checks -path_delay max -format full_clock_expanded -digits 1
source $::env(SYN_DIR)/report_resets.tcl
report_worst_slack -max -digits 1
report_tns -digits 1
puts "cells: [llength [get_cells *]]"
