foreach lib [concat $::env(SYN_LIBS) $::env(SYN_MODELS)] {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $::env(SYN_TOP)

# a black-box child has pins of unknown direction, so its input ports come
# from the list that the flattening step wrote
array set leaf_inputs {}
if {[info exists ::env(SYN_LEAF_INPUTS)]} {
  set channel [open $::env(SYN_LEAF_INPUTS) r]
  foreach line [split [read $channel] "\n"] {
    if {[llength $line] == 2} {
      set leaf_inputs([lindex $line 0],[lindex $line 1]) 1
    }
  }
  close $channel
}

proc pin_is_load {pin} {
  global leaf_inputs
  set direction [get_property $pin direction]
  if {$direction eq "input"} {
    return 1
  }
  if {$direction ne "unknown"} {
    return 0
  }
  set module [get_property [get_cells -of_objects $pin] ref_name]
  regsub {\[[0-9]+\]$} [lindex [split [get_full_name $pin] /] end] "" port
  return [info exists leaf_inputs($module,$port)]
}

# loads are counted through the buffers that synthesis inserted, so a net
# shows the fan-out that the RTL gave it
array set net_loads {}
proc logical_loads {net} {
  global net_loads
  set name [get_full_name $net]
  if {[info exists net_loads($name)]} {
    return $net_loads($name)
  }
  set loads 0
  foreach pin [get_pins -quiet -of_objects $net] {
    if {![pin_is_load $pin]} {
      continue
    }
    set cell [get_cells -of_objects $pin]
    if {[string match BUF* [get_property $cell ref_name]]} {
      foreach out [get_pins -quiet -of_objects $cell -filter "direction == output"] {
        incr loads [logical_loads [get_nets -of_objects $out]]
      }
    } else {
      incr loads
    }
  }
  foreach port [get_ports -quiet -of_objects $net] {
    if {[get_property $port direction] eq "output"} {
      incr loads
    }
  }
  set net_loads($name) $loads
  return $loads
}

# clock, reset and tie nets are buffered or split in layout, so they are
# listed apart, with the buffered and inverted copies of the reset
set reset_nets [list rst]
set grown 1
while {$grown} {
  set grown 0
  foreach name $reset_nets {
    foreach pin [get_pins -quiet -of_objects [get_nets $name] -filter "direction == input"] {
      set cell [get_cells -of_objects $pin]
      if {[regexp {^(BUF|INV)} [get_property $cell ref_name]]} {
        foreach out [get_pins -quiet -of_objects $cell -filter "direction == output"] {
          set out_name [get_full_name [get_nets -of_objects $out]]
          if {[lsearch -exact $reset_nets $out_name] < 0} {
            lappend reset_nets $out_name
            set grown 1
          }
        }
      }
    }
  }
}

set rows {}
set direct_loads 0
set direct_net ""
foreach net [get_nets *] {
  set name [get_full_name $net]
  set driver ""
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] eq "output"} {
      set driver [get_property [get_cells -of_objects $pin] ref_name]
    }
  }
  if {[string match BUF* $driver]} {
    continue
  }
  set loads [logical_loads $net]
  if {$name eq "clk" || [lsearch -exact $reset_nets $name] >= 0 || [string match TIE* $driver]} {
    puts [format "excluded %-40s %8d loads" $name $loads]
    continue
  }
  lappend rows [list $loads $name $driver]
  set pins 0
  foreach pin [get_pins -quiet -of_objects $net] {
    incr pins [pin_is_load $pin]
  }
  if {$pins > $direct_loads} {
    set direct_loads $pins
    set direct_net $name
  }
}

# with SYN_LANE set, the inputs of the lane black boxes are counted apart
if {[info exists ::env(SYN_LANE)] && $::env(SYN_LANE) ne ""} {
  set lane_ref $::env(SYN_LANE)
  array set lane_net_loads {}
  proc lane_loads {net} {
    global lane_net_loads lane_ref
    set name [get_full_name $net]
    if {[info exists lane_net_loads($name)]} {
      return $lane_net_loads($name)
    }
    set loads 0
    foreach pin [get_pins -quiet -of_objects $net -filter "direction == input"] {
      set ref [get_property [get_cells -of_objects $pin] ref_name]
      if {[string match BUF* $ref]} {
        set cell [get_cells -of_objects $pin]
        foreach out [get_pins -quiet -of_objects $cell -filter "direction == output"] {
          incr loads [lane_loads [get_nets -of_objects $out]]
        }
      } elseif {$ref eq $lane_ref} {
        incr loads
      }
    }
    set lane_net_loads($name) $loads
    return $loads
  }
  set lane_best 0
  set lane_best_net ""
  set lane_flop_best 0
  set lane_flop_net ""
  foreach row $rows {
    lassign $row loads name driver
    if {$loads <= $lane_best && $loads <= $lane_flop_best} {
      continue
    }
    set lanes [lane_loads [get_nets $name]]
    if {$lanes > $lane_best} {
      set lane_best $lanes
      set lane_best_net $name
    }
    if {[string match DFF* $driver] && $lanes > $lane_flop_best} {
      set lane_flop_best $lanes
      set lane_flop_net $name
    }
  }
  puts [format "largest lane fanout %d on %s" $lane_best $lane_best_net]
  puts [format "largest flop lane fanout %d on %s" $lane_flop_best $lane_flop_net]
}

set rows [lsort -integer -decreasing -index 0 $rows]
foreach row [lrange $rows 0 19] {
  lassign $row loads name driver
  puts [format "fanout %6d %-20s %s" $loads $driver $name]
}

# the largest net driven straight from a flip-flop
foreach row $rows {
  lassign $row loads name driver
  if {[string match DFF* $driver]} {
    puts [format "largest flop fanout %d on %s" $loads $name]
    break
  }
}
puts [format "largest fanout %d on %s" [lindex $rows 0 0] [lindex $rows 0 1]]
puts [format "largest fanout without tracing buffers %d on %s" $direct_loads $direct_net]

# the register line and figure of the fan-out check, as in the split flow
source [file join [file dirname [info script]] register_loads.tcl]
set register_line [register_fanout_line $::env(SYN_TOP)]
puts $register_line
if {![regexp {^register fanout (\d+) (\S+) (\S+) } $register_line -> loads module net]} {
  puts "error: unreadable register fan-out: $register_line"
  exit 1
}
puts [format "FIGURE largest register fan-out before buffering (loads): measured %d (%s %s), target 64" \
  $loads $module $net]
