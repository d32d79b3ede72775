# worst path from the reset input or through a reset pin of a child, since
# the reset nets are timed as data
proc worst_reset_path {args} {
  set path [lindex [find_timing_paths -path_delay max {*}$args -sort_by_slack] 0]
  if {$path eq ""} {
    return {}
  }
  return [list [get_property $path slack] [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

set reset_paths {}
set reset_ports [get_ports -quiet {rst rst_in}]
if {[llength $reset_ports] > 0} {
  lappend reset_paths [worst_reset_path -from $reset_ports]
}
set reset_pins [get_pins -quiet -hierarchical {*/rst */rst_in */rst_out */compute_rst */retained_rst
  */rst_out[*] */compute_rst[*] */retained_rst[*]}]
if {[llength $reset_pins] > 0} {
  lappend reset_paths [worst_reset_path -through $reset_pins]
}

set reset_paths [lsort -real -index 0 [lsearch -all -inline -not -exact $reset_paths {}]]
if {[llength $reset_ports] + [llength $reset_pins] == 0} {
  puts "reset paths: no reset net"
} elseif {[llength $reset_paths] == 0} {
  puts "reset paths: no timed path"
} else {
  puts [format "reset paths: worst slack %.1f ps from %s to %s" {*}[lindex $reset_paths 0]]
}
