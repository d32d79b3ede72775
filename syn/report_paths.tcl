foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYN_NETLIST) {
  read_verilog $netlist
}
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_DIR)/constraint.sdc

# A path between two ports carries both port budgets of the constraints,
# so the worst path of each kind is given apart.
set registers [all_registers]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
foreach {kind from to} [list \
    "register to register" $registers $registers \
    "input to register" $inputs $registers \
    "register to output" $registers $outputs \
    "input to output" $inputs $outputs] {
  set paths [find_timing_paths -path_delay max -from $from -to $to -sort_by_slack]
  if {[llength $paths] == 0} {
    puts "$kind: no path"
    continue
  }
  set path [lindex $paths 0]
  puts [format "%s: %.1f ps from %s to %s" $kind [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# paths that end or start in the registers of one instance, if one is named
if {[info exists ::env(SYN_FOCUS)]} {
  set focus {}
  foreach cell $registers {
    if {[string match $::env(SYN_FOCUS)/* [get_full_name $cell]]} {
      lappend focus $cell
    }
  }
  foreach {kind ends} [list "into $::env(SYN_FOCUS)" [list -to $focus] \
      "out of $::env(SYN_FOCUS)" [list -from $focus]] {
    set path [lindex [find_timing_paths -path_delay max {*}$ends -sort_by_slack] 0]
    puts [format "%s: %.1f ps from %s to %s" $kind [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}

report_checks -path_delay max -from $registers -to $registers -format full_clock_expanded -digits 1
source $::env(SYN_DIR)/report_resets.tcl
report_worst_slack -max -digits 1
report_tns -digits 1
