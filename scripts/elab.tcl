yosys -import
set build [lindex $argv 0]
set clock_gate rtl/common/dbf_clock_gate.v

# source files and include folders of a file list
proc read_list {path} {
  set files {}
  set includes {}
  set handle [open $path]
  set words [split [chan read $handle]]
  close $handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq ""} {
      continue
    } elseif {$word eq "-f"} {
      incr index
      lassign [read_list [lindex $words $index]] nested_files nested_includes
      lappend files {*}$nested_files
      lappend includes {*}$nested_includes
    } elseif {[string match "+incdir+*" $word]} {
      lappend includes [string range $word 8 end]
    } else {
      lappend files $word
    }
  }
  return [list $files $includes]
}

# The full size goes through the built-in frontend, which derives each module
# once per parameter set. Read with slang and hierarchy kept, every instance
# becomes a module of its own, and the run takes 20 minutes and 6 GB.
# The clock-gate wrapper holds the only intended latch, so it is a black box.
if {$build eq "full"} {
  lassign [read_list rtl/dbf_cluster.f] files includes
  set include_args {}
  foreach folder [lsort -unique $includes] {
    lappend include_args -I$folder
  }
  read_verilog -lib {*}$include_args $clock_gate
  read_verilog -defer {*}$include_args {*}[lsearch -all -inline -not -exact $files $clock_gate]
  yosys hierarchy -check -top dbf_cluster
} else {
  read_slang --keep-hierarchy --blackboxed-module dbf_clock_gate --top dbf_cluster \
    -f rtl/dbf_cluster.f -G LANES=16 -G BANK_DEPTH=256 -G ARRAY_ROWS=4 -G ARRAY_COLS=16 \
    -G ROWREG_DEPTH=512
  yosys hierarchy -check -top dbf_cluster
}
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
