set module $::env(SYN_MODULE)
set out $::env(SYN_OUT)

foreach lib [concat $::env(SYN_LIBS) $::env(SYN_MODELS)] {
  read_liberty $lib
}
read_verilog $::env(SYN_DIR)/dbf_clock_gate.v
read_verilog $::env(SYN_NETLIST)
link_design $module

# the top level gets the port constraints, and a block is timed from its
# own registers only, because its port paths are timed in its parent
if {$module eq "dbf_cluster"} {
  read_sdc $::env(SYN_DIR)/constraint.sdc
  set_false_path -from [get_ports rst]
} elseif {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name core_clock -period 2500 [get_ports clk]
}

# resets are not buffered before placement, so only data pins are timed
set reset_pins [get_pins -quiet {*/rst */compute_rst */retained_rst */rst_out}]
if {[llength $reset_pins] > 0} {
  set_false_path -through $reset_pins
}

set paths [open $out.paths w]
foreach path [find_timing_paths -path_delay max -group_path_count 10 \
                -endpoint_path_count 1 -sort_by_slack] {
  puts $paths [format "%.1f %s %s %s" [get_property $path slack] $module \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}
close $paths

report_checks -path_delay max -format full_clock_expanded -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
write_timing_model -library_name $module -cell_name $module $out.lib.tmp
file rename -force $out.lib.tmp $out.lib
