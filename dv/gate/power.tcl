foreach lib $::env(GATE_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(GATE_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(GATE_TOP)

# No clock is defined, so every net, clocks included, toggles as the
# activity file says. Without a file every net is held still and only
# leakage is left, which stands for a unit whose clock is off.
if {$::env(GATE_SAIF) eq ""} {
  set_power_activity -global -density 0 -duty 0.5
  set_power_activity -input -density 0 -duty 0.5
} else {
  read_saif -scope $::env(GATE_SCOPE) $::env(GATE_SAIF)

  # The activity file does not record the outputs of tie cells, which OpenSTA
  # would then drive at its default input activity of 1e11 transitions a
  # second. They are constants, so they are held still.
  foreach level {HI LO} {
    set ties [get_cells -quiet -hierarchical -filter "ref_name =~ TIE${level}*"]
    if {[llength $ties] > 0} {
      set_power_activity -pins [get_pins -of_objects $ties -filter "direction == output"] -density 0 \
        -duty [expr {$level eq "HI" ? 1 : 0}]
    }
  }
  report_activity_annotation
}

report_power -digits 6
