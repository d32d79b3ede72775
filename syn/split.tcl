yosys -import
set out_dir [lindex $argv 0]
set top_params [lrange $argv 1 end]
file mkdir $out_dir/rtlil

proc read_text {file} {
  set channel [open $file r]
  set text [read $channel]
  close $channel
  return $text
}

proc read_file_list {list_file} {
  set sources {}
  foreach line [split [read_text $list_file] "\n"] {
    set line [string trim $line]
    if {[string match "-f *" $line]} {
      foreach source [read_file_list [string range $line 3 end]] {
        if {[lsearch -exact $sources $source] < 0} {
          lappend sources $source
        }
      }
    } elseif {$line ne "" && ![string match "+*" $line]} {
      if {[lsearch -exact $sources $line] < 0} {
        lappend sources $line
      }
    }
  }
  return $sources
}

# the cluster, or another top and its file lists
set top dbf_cluster
set file_lists {rtl/dbf_cluster.f}
if {[info exists ::env(SYN_SPLIT_TOP)]} {
  set top $::env(SYN_SPLIT_TOP)
  set file_lists $::env(SYN_SPLIT_LISTS)
}
set sources {}
foreach list_file $file_lists {
  foreach source [read_file_list $list_file] {
    if {[lsearch -exact $sources $source] < 0} {
      lappend sources $source
    }
  }
}

# the yosys frontend derives one module per parameter set, where read_slang
# keeps one per instance, so repeated blocks are elaborated once
read_liberty -lib $::env(SYN_MACRO_LIBS)
verilog_defaults -add -D SYNTHESIS -D DBF_RAM_MACROS -I rtl/include
foreach source $sources {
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

# the clock gate is replaced by the platform's integrated cell
blackbox dbf_clock_gate

# short names for the derived modules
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

# files are replaced only when they change, so a rerun rebuilds only the
# modules whose source changed
proc write_module {selection file} {
  select $selection
  write_rtlil -selected $file.tmp
  select -clear
  set old ""
  if {[file exists $file]} {
    regsub -line {^autoidx .*$} [read_text $file] "" old
  }
  regsub -line {^autoidx .*$} [read_text $file.tmp] "" new
  if {$old eq $new} {
    file delete $file.tmp
  } else {
    file rename -force $file.tmp $file
  }
}

# one file per module, and a stub that gives its ports to its parents
set modules [lsort [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]]
foreach module $modules {
  write_module $module $out_dir/rtlil/$module.il
}
blackbox *
foreach module $modules {
  write_module =$module $out_dir/rtlil/$module.stub.il
}
write_module =dbf_clock_gate $out_dir/rtlil/dbf_clock_gate.stub.il

# children of every module and their instance counts
set manifest [open $out_dir/modules.txt w]
set make_rules [open $out_dir/modules.mk w]
foreach module $modules {
  array unset count
  array set count {}
  set body [read_text $out_dir/rtlil/$module.il]
  foreach {match type} [regexp -all -inline -line {^  cell \\?(\S+) } $body] {
    if {[lsearch -exact $modules $type] >= 0} {
      if {![info exists count($type)]} {
        set count($type) 0
      }
      incr count($type)
    }
  }
  set children {}
  foreach type [lsort [array names count]] {
    lappend children $type $count($type)
  }
  puts $manifest "$module $children"
  set child_names [lsort [array names count]]
  puts $make_rules "MODULES += $module"
  puts $make_rules "$module.CHILDREN := $child_names"
}
close $manifest
close $make_rules
