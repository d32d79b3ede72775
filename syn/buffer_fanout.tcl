set module $::env(SYN_MODULE)
set out $::env(SYN_OUT)
set fanout_limit $::env(SYN_MAX_FANOUT)
set capacitance_limit 16.0
if {[info exists ::env(SYN_MAX_LOAD_CAP)]} {
  set capacitance_limit $::env(SYN_MAX_LOAD_CAP)
}
set buffer_name BUFx4_ASAP7_75t_R
set clock_pins {clk clk_in CLK rclk wclk}

proc read_text {file} {
  set channel [open $file r]
  set text [read $channel]
  close $channel
  return $text
}

# a child input is taken as one gate input, because its own netlist gets
# its own trees
proc load_capacitance {pin} {
  if {[$pin is_leaf]} {
    return [get_property [$pin liberty_port] capacitance]
  }
  return 1.0
}

proc verilog_name {name} {
  if {[regexp {^[A-Za-z_][A-Za-z0-9_$]*$} $name]} {
    return $name
  }
  return "\\$name "
}

# children as empty modules with the ports of their split stubs
set stub_file $out.stubs
set stubs [open $stub_file w]
foreach stub $::env(SYN_STUBS) {
  set text [read_text $stub]
  regexp -line {^module \\(\S+)} $text -> name
  set names {}
  set declarations {}
  foreach {line width direction port} [regexp -all -inline -line \
      {^\s*wire (?:width (\d+) )?(input|output|inout) \d+ \\(\S+)$} $text] {
    set port [verilog_name $port]
    lappend names $port
    if {$width eq "" || $width == 1} {
      lappend declarations "  $direction $port;"
    } else {
      lappend declarations "  $direction \[[expr {$width - 1}]:0\] $port;"
    }
  }
  puts $stubs "module [verilog_name $name] ([join $names {, }]);"
  puts $stubs [join $declarations "\n"]
  puts $stubs "endmodule"
}
close $stubs

foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $stub_file
read_verilog $::env(SYN_NETLIST)
link_design $module
set buffer_cell [lindex [get_lib_cells */$buffer_name] 0]
set buffer_input [[$buffer_cell cell] find_port A]
set buffer_output [[$buffer_cell cell] find_port Y]
set buffer_capacitance [get_property [$buffer_cell find_liberty_port A] capacitance]
set top [sta::top_instance]

# register fan-out before the trees, for the summary of the split
source [file join [file dirname [info script]] register_loads.tcl]
set fanout_file [file rootname $out].fanout
set channel [open $fanout_file.tmp w]
puts $channel [register_fanout_line $module]
close $channel
file rename -force $fanout_file.tmp $fanout_file

# a net past either limit becomes a tree of buffers, each driving at most
# fanout_limit loads and capacitance_limit femtofarads of pin load, grouped
# in name order because there is no placement.
# clock and tie nets are left alone, because the clock is ideal and layout
# splits the tie cells
set serial 0
set buffer_count 0
set net_count 0
set deepest 0
foreach net [get_nets *] {
  set pins [get_pins -of_objects $net]
  if {[llength $pins] <= 3} {
    continue
  }
  set loads {}
  set skip 0
  foreach pin $pins {
    if {[get_property $pin direction] ne "input"} {
      if {[$pin is_leaf] && [string match TIE* [get_property [$pin instance] ref_name]]} {
        set skip 1
        break
      }
      continue
    }
    if {[lsearch -exact $clock_pins [$pin port_name]] >= 0} {
      set skip 1
      break
    }
    lappend loads [list [get_full_name $pin] $pin [load_capacitance $pin]]
  }
  set port_loads [llength [get_ports -quiet -of_objects $net]]
  set total 0.0
  foreach load $loads {
    set total [expr {$total + [lindex $load 2]}]
  }
  if {$skip || ([llength $loads] + $port_loads <= $fanout_limit
                && $total <= $capacitance_limit)} {
    continue
  }

  set level [lsort -dictionary -index 0 $loads]
  set depth 0
  while {[llength $level] + $port_loads > $fanout_limit || $total > $capacitance_limit} {

    # groups of loads within both limits
    set groups {}
    set group {}
    set group_capacitance 0.0
    foreach load $level {
      set capacitance [lindex $load 2]
      if {[llength $group] > 0 && ([llength $group] == $fanout_limit
          || $group_capacitance + $capacitance > $capacitance_limit)} {
        lappend groups $group
        set group {}
        set group_capacitance 0.0
      }
      lappend group $load
      set group_capacitance [expr {$group_capacitance + $capacitance}]
    }
    lappend groups $group
    if {[llength $groups] == [llength $level]} {
      break
    }

    # one buffer per group
    set next {}
    set total 0.0
    foreach group $groups {
      if {[llength $group] == 1} {
        lappend next [lindex $group 0]
        set total [expr {$total + [lindex $group 0 2]}]
        continue
      }
      while {[llength [get_cells -quiet fanout_buffer_$serial]] > 0
             || [llength [get_nets -quiet fanout_net_$serial]] > 0} {
        incr serial
      }
      set branch [sta::make_net_cmd fanout_net_$serial $top]
      set buffer [sta::make_instance_cmd fanout_buffer_$serial $buffer_cell $top]
      incr serial
      incr buffer_count
      foreach load $group {
        set pin [lindex $load 1]
        set instance [$pin instance]
        set port [$pin port]
        sta::disconnect_pin_cmd $pin
        sta::connect_pin_cmd $instance $port $branch
      }
      sta::connect_pin_cmd $buffer $buffer_output $branch
      sta::connect_pin_cmd $buffer $buffer_input $net
      set input [$buffer find_pin A]
      lappend next [list [get_full_name $input] $input $buffer_capacitance]
      set total [expr {$total + $buffer_capacitance}]
    }
    set level $next
    incr depth
  }
  incr net_count
  set deepest [expr {max($deepest, $depth)}]
}

# only the module itself is kept, without the stubs of its children
write_verilog $out.all
set text [read_text $out.all]
set start [string first "module [verilog_name $module] (" $text]
if {$start < 0} {
  puts "error: $module missing from the written netlist"
  exit 1
}
set end [string first "endmodule" $text $start]
set netlist [open $out.tmp w]
puts $netlist [string range $text $start [expr {$end + [string length endmodule] - 1}]]
close $netlist
file delete $out.all $stub_file
file rename -force $out.tmp $out
puts [format "buffers %d nets %d depth %d" $buffer_count $net_count $deepest]
