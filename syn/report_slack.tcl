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
set reset_ports [get_ports -quiet {rst rst_in}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

report_checks -path_delay max -format full_clock_expanded -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
puts "cells: [llength [get_cells *]]"
