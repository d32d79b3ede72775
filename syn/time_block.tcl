set module $::env(SYN_MODULE)
set out $::env(SYN_OUT)

proc read_text {file} {
  set channel [open $file r]
  set text [read $channel]
  close $channel
  return $text
}

# a linked child brings its netlists, and the models below them, in place
# of a model of its own
set libs $::env(SYN_LIBS)
set netlists [list $::env(SYN_DIR)/dbf_clock_gate.v $::env(SYN_NETLIST)]
foreach model $::env(SYN_MODELS) {
  set link [file rootname $model].link
  if {[file exists $link]} {
    foreach file [split [string trim [read_text $link]] "\n"] {
      if {[file extension $file] eq ".lib"} {
        lappend libs $file
      } else {
        lappend netlists $file
      }
    }
  } else {
    lappend libs $model
  }
}
foreach lib [lsort -unique $libs] {
  read_liberty $lib
}
foreach netlist [lsort -unique $netlists] {
  read_verilog $netlist
}
link_design $module

# the top level gets the port constraints, and a block is timed from its
# own registers only, because its port paths are timed in its parent
if {$module eq "dbf_cluster"} {
  read_sdc $::env(SYN_DIR)/constraint.sdc
} elseif {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name core_clock -period 2500 [get_ports clk]
} elseif {[llength [get_ports -quiet clk_compute]] > 0} {
  create_clock -name core_clock -period 2500 [get_ports clk_compute]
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
source $::env(SYN_DIR)/report_resets.tcl
report_worst_slack -max -digits 1
report_tns -digits 1
# The clock tree arcs of a model are dropped, because they hold the delay of
# unbuffered gated clock nets inside the module, while every register of the
# parent is clocked by the ideal clock until clock tree synthesis.
if {![info exists ::env(SYN_WRITE_MODEL)] || $::env(SYN_WRITE_MODEL)} {
  write_timing_model -library_name $module -cell_name $module $out.lib.tmp
  set model [read_text $out.lib.tmp]
  set tree_arc {timing\(\) \{\s*timing_sense : \w+;\s*timing_type : (?:min|max)_clock_tree_path;}
  append tree_arc {\s*cell_rise\(scalar\) \{\s*values\("[-0-9.e]+"\);\s*\}}
  append tree_arc {\s*cell_fall\(scalar\) \{\s*values\("[-0-9.e]+"\);\s*\}\s*\}}
  regsub -all $tree_arc $model {} model
  if {[string first clock_tree_path $model] >= 0} {
    error "clock tree arc left in the model of $module"
  }
  set channel [open $out.lib.tmp w]
  puts -nonewline $channel $model
  close $channel
  file rename -force $out.lib.tmp $out.lib
}
