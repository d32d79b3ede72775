# loads of the nets that flip-flops drive, counted through the buffers and
# inverters that synthesis placed after them, with a child or macro input
# as one load. Reset nets are listed apart, because layout builds their
# trees like those of the clock.
proc repeater_loads {net} {
  set loads 0
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[info procs pin_is_load] ne ""} {
      if {![pin_is_load $pin]} {
        continue
      }
    } elseif {[get_property $pin direction] ne "input"} {
      continue
    }
    set cell [get_cells -of_objects $pin]
    if {[get_property $cell is_hierarchical] == 0
        && [regexp {^(BUF|INV|HB)} [get_property $cell ref_name]]} {
      foreach out [get_pins -quiet -of_objects $cell -filter "direction == output"] {
        incr loads [repeater_loads [get_nets -of_objects $out]]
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
  return $loads
}

# one line for the module: the register net with the most loads, or none.
# An output of a child register copy counts as a register, because in the
# split each copy is a child of its own.
proc register_fanout_line {module} {
  set best_loads 0
  set best_net none
  set reset_loads 0
  set reset_net none
  foreach cell [get_cells -quiet *] {
    set ref [get_property $cell ref_name]
    if {[get_property $cell is_hierarchical] != 0} {
      if {![string match dbf_copy_reg* $ref]} {
        continue
      }
    } elseif {![string match DFF* $ref]} {
      continue
    }
    foreach pin [get_pins -quiet -of_objects $cell -filter "direction == output"] {
      set net [get_nets -quiet -of_objects $pin]
      if {$net eq ""} {
        continue
      }
      set name [get_full_name $net]
      set loads [repeater_loads $net]
      if {[regexp {(^|[^a-z])(rst|reset)} $name]} {
        if {$loads > $reset_loads} {
          set reset_loads $loads
          set reset_net $name
        }
      } elseif {$loads > $best_loads} {
        set best_loads $loads
        set best_net $name
      }
    }
  }
  return [format "register fanout %d %s %s reset %d %s" $best_loads $module $best_net \
    $reset_loads $reset_net]
}
