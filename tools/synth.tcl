# ============================================================================
# synth.tcl  Synthesis of one top for ASAP7
# ============================================================================
#
# gatesyn tools/synth.tcl OUT_DIR TOP FILELIST SDC PLATFORM_DIR [NAME=VALUE ..]
#
# Words of the form NAME=VALUE after the platform are parameters of the top.
# SYNTH_KEEP names the modules that keep their ports (none by default),
# SYNTH_EFFORT the effort of synthesize, SYNTH_THREADS the thread count and
# SYNTH_DEFINES further macro definitions (NAME or NAME=VALUE) and
# SYNTH_STAGES a folder for the inner stages that guide the equivalence check.

lassign $argv out_dir top filelist sdc_file platform_dir
set parameters [lrange $argv 5 end]
file mkdir $out_dir

# ============================================================================
# Libraries
# ============================================================================

# Slow corner, regular threshold. The standard cells come first because the
# first library sets the units, and the macros (in ns) come last.
set lib_dir $platform_dir/lib/NLDM
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro [lsort [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib]] {
  read_liberty $macro
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# ============================================================================
# Design
# ============================================================================

set sources {}
set includes {}
set list_file [open $filelist]
foreach line [split [read $list_file] "\n"] {
  set line [string trim [regsub {//.*|#.*} $line ""]]
  if {$line eq ""} {
    continue
  } elseif {[string match +incdir+* $line]} {
    lappend includes {*}[lrange [split $line +] 2 end]
  } else {
    lappend sources $line
  }
}
close $list_file

set read_args [list -top $top -define AUD_RAM_MACROS]
if {[info exists ::env(SYNTH_DEFINES)]} {
  foreach define $::env(SYNTH_DEFINES) {
    lappend read_args -define $define
  }
}
foreach dir $includes {
  lappend read_args -include $dir
}
foreach parameter $parameters {
  lappend read_args -parameter $parameter
}
read_rtl {*}$read_args {*}$sources

# Units keep their ports so that the estimate reports each one on its own
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_KEEP)
}
link_design $top

read_sdc $sdc_file

# The constraints leave the reset out of timing for the early layout stages
# only. The estimate buffers its net, so it is timed here like every input.
if {[llength [get_ports -quiet i_rst_n]]} {
  unset_path_exceptions -from [get_ports i_rst_n]
}

# ============================================================================
# Build and reports
# ============================================================================

if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
}
set effort medium
if {[info exists ::env(SYNTH_EFFORT)] && $::env(SYNTH_EFFORT) ne ""} {
  set effort $::env(SYNTH_EFFORT)
}
set synth_args [list -effort $effort]
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  lappend synth_args -stages $::env(SYNTH_STAGES)
}
synthesize {*}$synth_args

report_results                     > $out_dir/results.rpt
report_estimate -path_count 4      > $out_dir/estimate.rpt
report_cell_usage                  > $out_dir/cells.rpt
report_memories                    > $out_dir/memories.rpt
report_checks -group_path_count 20 > $out_dir/paths.rpt

# Worst estimated path of each unit, and the longest paths overall. In a
# flat build the unit is taken from the instance name of the endpoint, or of
# the startpoint where the endpoint is a port.
proc unit_of {module start end} {
  global top
  if {$module ne $top} {
    return $module
  }
  foreach name [list $end $start] {
    if {[regexp {^u_([a-z]+)[./]} $name -> unit]} {
      return aud_$unit
    }
  }
  return $top
}

proc is_port {name} {
  return [expr {![string match */* $name] || [regexp {^u_[a-z]+/[io]_} $name]}]
}

proc keep_worst {table_name entry} {
  upvar $table_name table
  set unit [lindex $entry 1]
  if {![dict exists $table $unit] || [lindex $entry 0] < [lindex [dict get $table $unit] 0]} {
    dict set table $unit $entry
  }
}

set worst [dict create]
set worst_internal [dict create]
set longest {}
set report [open $out_dir/estimate.rpt]
foreach line [split [read $report] "\n"] {
  if {[regexp {^Module (\S+):} $line -> module]} {
    continue
  }
  if {[regexp {^Path from (\S+) to (\S+): .* slack (\S+)} $line -> start end slack]} {
    set entry [list $slack [unit_of $module $start $end] $start $end]
    lappend longest $entry
    keep_worst worst $entry
    if {![is_port $start] && ![is_port $end]} {
      keep_worst worst_internal $entry
    }
  }
}
close $report

set summary [open $out_dir/units.rpt w]
set row "%-16s %10s  %-44s %s"
foreach {title entries} [list \
    "Worst path of each unit" [dict values $worst] \
    "\nWorst path of each unit between registers and macros" [dict values $worst_internal] \
    "\nLongest paths" [lrange [lsort -real -index 0 $longest] 0 19]] {
  puts $summary $title
  puts $summary [format $row unit "slack (ps)" startpoint endpoint]
  foreach entry [lsort -real -index 0 $entries] {
    lassign $entry slack unit start end
    puts $summary [format $row $unit [format %.1f $slack] $start $end]
  }
}
close $summary

# Macro count by type
report_cell_usage -flat > $out_dir/cells_flat.rpt
set macros [dict create]
set report [open $out_dir/cells_flat.rpt]
foreach line [split [read $report] "\n"] {
  if {[regexp {^\s*(\d+)\s+(\S+)\s+(fake\S+)} $line -> count area cell]} {
    dict incr macros $cell $count
  }
}
close $report

set summary [open $out_dir/macros.rpt w]
puts $summary [format "%-24s %6s" macro count]
dict for {cell count} [lsort -stride 2 $macros] {
  puts $summary [format "%-24s %6d" $cell $count]
}
close $summary

write_netlist $out_dir/$top.v
