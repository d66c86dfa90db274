# ============================================================================
# signoff.tcl  Per-corner slack, cell and routing summary
# ============================================================================

set report_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set report [open $report_file w]
set block [ord::get_db_block]

proc section {report title} {
  puts $report "\n== $title"
}

# ============================================================================
# Cells and area
# ============================================================================

set cell_count 0
set macro_count 0
set cell_area 0.0
set macro_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[string match BLOCK* $type]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master isFiller] || $type in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  } else {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
  }
}

section $report cells
puts $report [format "cells      %d" $cell_count]
puts $report [format "macros     %d" $macro_count]
puts $report [format "cell_area  %.1f" $cell_area]
puts $report [format "macro_area %.1f" $macro_area]
set die [$block getDieArea]
puts $report [format "die_area   %.1f" [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]]

# ============================================================================
# Routing
# ============================================================================

# A signal net with two or more pins and no wire is counted as unrouted
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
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

set drc_file [file join $::env(REPORTS_DIR) 6_drc.rpt]
drt::check_drc -output_file $drc_file
set drc_count 0
set drc [open $drc_file]
foreach line [split [read $drc] "\n"] {
  if {[string match "violation type:*" $line]} {
    incr drc_count
  }
}
close $drc

section $report routing
puts $report [format "routed_nets   %d" $routed]
puts $report [format "unrouted_nets %d" $unrouted]
puts $report [format "drc           %d" $drc_count]

# ============================================================================
# Wiring faults
# ============================================================================

# A net counts as routed above as soon as it has any wire, so opens are found
# by the router's own wiring check, which the tools supply as the procedure
# wiring_faults in the file named by AUD_WIRING_TCL. A failed check leaves
# an error line here, which the report check cannot parse.
set wiring_file [file join $::env(REPORTS_DIR) 6_wiring.rpt]
file delete -force $wiring_file
section $report wiring
set result [catch {
  source $::env(AUD_WIRING_TCL)
  wiring_faults [file join $::env(REPORTS_DIR) 6_wiring.log]
} faults]
if {$result != 0} {
  puts $report "error: [lindex [split $faults "\n"] 0]"
} else {
  set opens 0
  set wiring [open $wiring_file w]
  foreach fault $faults {
    lassign $fault kind net layer x y
    puts $wiring [format "%-9s %-4s %9s %9s %s" $kind $layer $x $y $net]
    if {$kind eq "open"} {
      incr opens
    }
  }
  close $wiring
  puts $report [format "wiring_faults %d" [llength $faults]]
  puts $report [format "opens         %d" $opens]
}

# ============================================================================
# Slack by corner
# ============================================================================

close $report

foreach corner [sta::corners] {
  set name [$corner name]
  foreach {side delay} {setup max hold min} {
    set report [open $report_file a]
    section $report "$side $name"
    close $report
    report_checks -path_delay $delay -corner $name -group_path_count 1 -digits 3 \
      >> $report_file
  }
}
