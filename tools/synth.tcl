# =============================================================================
# synth.tcl : gatesyn synthesis of one top at the slow corner
# =============================================================================

# Words: top out_dir sdc threads keep_units cell_libs macro_libs sources
# (lists in braces, keep_units empty to flatten). A source ending in .f is
# read as a file list.
lassign $argv top out_dir sdc threads keep_units cell_libs macro_libs sources

# =============================================================================
# File lists
# =============================================================================

set files    {}
set includes {}
set defines  {ERW_RAM_MACROS}

proc read_flist {path} {
  global files includes defines
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    foreach word $line {
      if {[string match "+incdir+*" $word]} {
        lappend includes {*}[lrange [split $word +] 2 end]
      } elseif {[string match "+define+*" $word]} {
        lappend defines {*}[lrange [split $word +] 2 end]
      } elseif {$word eq "-f"} {
        set nested 1
      } elseif {[info exists nested]} {
        unset nested
        read_flist $word
      } else {
        lappend files $word
      }
    }
  }
}

foreach source $sources {
  if {[string match "*.f" $source]} {
    read_flist $source
  } else {
    lappend files $source
  }
}

# =============================================================================
# Libraries and design
# =============================================================================

# Cell libraries come first because the first one sets the time unit (ps)
set_thread_count $threads
read_liberty {*}$cell_libs
if {[llength $macro_libs] > 0} {
  read_liberty {*}$macro_libs
}

set rtl_options [list -top $top]
foreach dir [lsort -unique $includes] {
  lappend rtl_options -include $dir
}
foreach name [lsort -unique $defines] {
  lappend rtl_options -define $name
}
read_rtl {*}$rtl_options {*}$files

# The units that are laid out keep their borders, as in their layouts, and
# the modules below them are flattened into them. A path into a macro wrapper
# or an array below a unit is then timed inside the unit, where a kept
# module's port would get a guessed share of the period in a large design.
if {[llength $keep_units] > 0} {
  set_keep_hierarchy {*}$keep_units
}

read_sdc $sdc
synthesize -effort medium

# =============================================================================
# Results
# =============================================================================

file mkdir $out_dir
write_netlist $out_dir/$top.v
report_results > $out_dir/$top.results.rpt
stat > $out_dir/$top.stat.rpt
report_memories > $out_dir/$top.memories.rpt
report_estimate -path_count 4 > $out_dir/$top.estimate.rpt
report_checks -path_count 10 -digits 1 > $out_dir/$top.paths.rpt
report_checks -path_count 1000 -format end -digits 1 > $out_dir/$top.ends.rpt

# Input ports that reach an output port with no register between them, by
# bus and with the count of bit pairs. The fan-out follows the cells, not the
# constraints, so a path under an exception is listed too.
set through [dict create]
foreach port [all_inputs -no_clocks] {
  set from [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
  foreach end [get_fanout -from $port -endpoints_only] {
    if {[get_property $end is_port] && [get_property $end direction] eq "output"} {
      dict incr through "$from -> [regsub {\[[0-9]+\]$} [get_full_name $end] {}]"
    }
  }
}
set channel [open $out_dir/$top.through.rpt w]
dict for {pair count} $through {
  puts $channel "$pair $count"
}
close $channel

# Worst path into the registers of each unit below the top. Each report
# takes about a minute on the full design, so of repeated instances only the
# first is reported.
set units {}
foreach register [all_registers -cells] {
  set name [get_full_name $register]
  if {[string first / $name] > 0} {
    lappend units [lindex [split $name /] 0]
  }
}
set report $out_dir/$top.units.rpt
close [open $report w]
set seen {}
foreach unit [lsort -dictionary -unique $units] {
  set kind [regsub -all {\[[0-9]+\]} $unit {}]
  if {[lsearch -exact $seen $kind] < 0} {
    lappend seen $kind
    report_checks -path_count 1 -digits 1 -to "$unit/*" >> $report
  }
}
