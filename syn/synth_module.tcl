yosys -import
set module [lindex $argv 0]
set rtlil_dir [lindex $argv 1]
set out_dir [lindex $argv 2]
set children [lrange $argv 3 end]
set flow_scripts $::env(FLOW_HOME)/scripts
set platform $::env(FLOW_HOME)/platforms/asap7

set lib_args {}
foreach lib $::env(SYN_LIBS) {
  read_liberty -lib $lib
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $pattern
}

# children stay black boxes and are built in their own runs
read_rtlil $rtlil_dir/dbf_clock_gate.stub.il
foreach child $children {
  read_rtlil $rtlil_dir/$child.stub.il
}
read_rtlil $rtlil_dir/$module.il
hierarchy -check -top $module

# the flow's synthesis steps, for one module
synth -top $module -run :fine
synth -top $module -run fine: -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:\$print
yosys rename -wire
opt -purge
techmap -map $platform/yoSys/cells_latch_R.v
dfflibmap -liberty $::env(SYN_DFF_LIB) {*}$dont_use_args
opt
setundef -zero

set constraints [open $out_dir/$module.abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.898"
close $constraints

# a module past this many gates before mapping is large because of
# repeated logic (lanes, window entries), and it gets one round of the
# speed script instead of five to bound its run time
set large_module_gates 100000
set gate_count [lindex [tee -q -s result.string select -count t:\$_*] 0]
set abc_script $flow_scripts/abc_speed.script
if {$gate_count > $large_module_gates} {
  set abc_script $out_dir/$module.abc.script
  set script [open $abc_script w]
  puts $script [join {"&get -n" &st &dch &nf &put "buffer -c" topo "stime -c" "upsize -c" "dnsize -c"} "\n"]
  close $script
}
abc -script $abc_script {*}$lib_args {*}$dont_use_args \
  -constr $out_dir/$module.abc.constr -D 2500

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
check -assert -mapped
tee -q -o $out_dir/$module.stat stat -top $module {*}$lib_args
write_verilog -noexpr -nohex -nodec -noattr $out_dir/$module.v.tmp
file rename -force $out_dir/$module.v.tmp $out_dir/$module.v
