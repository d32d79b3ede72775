set module $::env(SYN_MODULE)
set out $::env(SYN_OUT)
set fanout_limit $::env(SYN_MAX_FANOUT)
set buffer_name BUFx4_ASAP7_75t_R
set clock_pins {clk clk_in CLK rclk wclk}
set reset_pins {rst compute_rst retained_rst rst_out}

proc read_text {file} {
  set channel [open $file r]
  set text [read $channel]
  close $channel
  return $text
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
set top [sta::top_instance]

# a net past the limit becomes a tree of buffers, each driving at most
# fanout_limit loads, grouped in name order because there is no placement.
# clock, reset and tie nets are left alone, because the clock is ideal,
# the reset is a false path and layout splits the tie cells
set serial 0
set buffer_count 0
set net_count 0
set deepest 0
foreach net [get_nets *] {
  set pins [get_pins -of_objects $net]
  if {[llength $pins] <= $fanout_limit} {
    continue
  }
  set loads {}
  set skip 0
  foreach pin $pins {
    set name [$pin port_name]
    if {[lsearch -exact $reset_pins $name] >= 0} {
      set skip 1
      break
    }
    if {[get_property $pin direction] ne "input"} {
      if {[$pin is_leaf] && [string match TIE* [get_property [$pin instance] ref_name]]} {
        set skip 1
        break
      }
      continue
    }
    if {[lsearch -exact $clock_pins $name] >= 0} {
      set skip 1
      break
    }
    lappend loads [list [get_full_name $pin] $pin]
  }
  set ports [get_ports -quiet -of_objects $net]
  foreach port $ports {
    if {[lsearch -exact $reset_pins [get_name $port]] >= 0} {
      set skip 1
    }
  }
  set port_loads [llength $ports]
  if {$skip || [llength $loads] + $port_loads <= $fanout_limit} {
    continue
  }

  set level {}
  foreach load [lsort -dictionary -index 0 $loads] {
    lappend level [lindex $load 1]
  }
  set depth 0
  while {[llength $level] + $port_loads > $fanout_limit} {
    set next {}
    for {set first 0} {$first < [llength $level]} {incr first $fanout_limit} {
      set group [lrange $level $first [expr {$first + $fanout_limit - 1}]]
      if {[llength $group] == 1} {
        lappend next [lindex $group 0]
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
      foreach pin $group {
        set instance [$pin instance]
        set port [$pin port]
        sta::disconnect_pin_cmd $pin
        sta::connect_pin_cmd $instance $port $branch
      }
      sta::connect_pin_cmd $buffer $buffer_output $branch
      sta::connect_pin_cmd $buffer $buffer_input $net
      lappend next [$buffer find_pin A]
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
