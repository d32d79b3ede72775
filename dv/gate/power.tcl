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
  report_activity_annotation
}

report_power -digits 6
