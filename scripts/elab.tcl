yosys -import
set build [lindex $argv 0]
set params {}
if {$build eq "reduced"} {
  set params {-G LANES=16 -G BANK_DEPTH=256 -G ARRAY_ROWS=4 -G ARRAY_COLS=16 -G ROWREG_DEPTH=512}
}

# the clock-gate wrapper holds the only intended latch
read_slang --keep-hierarchy --blackboxed-module dbf_clock_gate --top dbf_cluster \
  -f rtl/dbf_cluster.f {*}$params
yosys hierarchy -check -top dbf_cluster
yosys proc
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
yosys check -assert

# loops that cross module boundaries show only in the flat netlist
if {$build eq "reduced"} {
  yosys flatten
  yosys opt_clean
  yosys check -assert
}
