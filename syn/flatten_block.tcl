yosys -import
set out_dir [lindex $argv 0]
set top [lindex $argv 1]
set top_params [lrange $argv 2 end]
set leaves $::env(SYN_LEAVES)
file mkdir $out_dir/rtlil

read_liberty -lib $::env(SYN_MACRO_LIBS)
verilog_defaults -add -D SYNTHESIS -D DBF_RAM_MACROS -I rtl/include
foreach source $::env(SYN_SOURCES) {
  read_verilog -defer $source
}
set chparam_args {}
foreach {name value} $top_params {
  lappend chparam_args -set $name $value
}
if {[llength $chparam_args] > 0} {
  chparam {*}$chparam_args $top
}
hierarchy -check -top $top

# derived leaves get the short names of the cluster split
set modules [lsort [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]]
array set serial {}
foreach module $modules {
  if {[regexp {^\$paramod.*\\(dbf_[a-z0-9_]+)} $module -> base]} {
    if {![info exists serial($base)]} {
      set serial($base) 0
    }
    set name ${base}_p$serial($base)
    incr serial($base)
    chtype -map $module $name *
    yosys rename $module $name
  }
}

# leaves stay black boxes, and their input ports are listed for the fan-out count
set modules [lsort [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]]
set inputs [open $out_dir/leaf_inputs.txt w]
foreach module $modules {
  regsub {_p[0-9]+$} $module "" base
  if {$module eq $top || [lsearch -exact $leaves $base] < 0} {
    continue
  }
  select $module
  write_rtlil -selected $out_dir/rtlil/$module.il
  select -clear
  blackbox $module
  select =$module
  write_rtlil -selected $out_dir/rtlil/$module.stub.il
  select -clear
  foreach port [split [string trim [tee -q -s result.string select -list =$module/i:*]] "\n"] {
    if {$port ne ""} {
      puts $inputs [string map {/ " "} $port]
    }
  }
  lappend children $module
}
close $inputs

yosys proc
flatten
opt_clean -purge
select $top
write_rtlil -selected $out_dir/rtlil/$top.il
select -clear
set list [open $out_dir/children.txt w]
if {[info exists children]} {
  puts $list [join $children " "]
}
close $list

design -reset
read_verilog rtl/common/dbf_clock_gate.v
blackbox dbf_clock_gate
write_rtlil $out_dir/rtlil/dbf_clock_gate.stub.il
