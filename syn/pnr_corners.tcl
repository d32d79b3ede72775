# worst setup and hold slack of a routed block at each corner, from its
# final database and extracted parasitics
set work $::env(PNR_RESULTS)

define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $work/6_final.odb
read_sdc $work/6_final.sdc
foreach corner {WC BC} {
  read_spef -corner $corner $work/6_final.spef
}

# signal nets without wires
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [lsearch {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts "nets routed $routed unrouted $unrouted"

foreach corner {WC BC} {
  puts "corner $corner setup [format %.1f [worst_slack -corner $corner -max]]"
  puts "corner $corner hold [format %.1f [worst_slack -corner $corner -min]]"
}
