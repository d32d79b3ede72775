yosys -import
set build [lindex $argv 0]
set params {}
if {$build eq "reduced"} {
  set params {-G LANES=16 -G BANK_DEPTH=256 -G ARRAY_ROWS=4 -G ARRAY_COLS=16 -G ROWREG_DEPTH=512}
}
read_slang --top dbf_cluster -f rtl/dbf_cluster.f {*}$params
hierarchy -check -top dbf_cluster

# the clock-gate wrapper holds the only intended latch
blackbox dbf_clock_gate
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$sr t:$dlatchsr
check -assert
stat -top dbf_cluster
