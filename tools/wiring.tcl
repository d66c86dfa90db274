# ============================================================================
# wiring.tcl  Wiring faults of a routed layout by laypnr's own check
# ============================================================================

# Returns one list {kind net layer x y} for each fault that check_wiring
# finds by metal alone (open, dead_end, ring, joint). An output line that
# does not parse, or a listing that disagrees with the fault count, is an
# error, so that a check that did not run never reads as clean.
proc wiring_faults {listing_file} {
  tee -file $listing_file -quiet {check_wiring -verbose}

  set faults {}
  set total ""
  set listing [open $listing_file]
  foreach line [split [read $listing] "\n"] {
    if {[string trim $line] eq ""} {
      continue
    }
    if {[regexp {^\[INFO DRT-9905\] check_wiring: (\d+) faults?\.$} $line -> count]} {
      set total $count
    } elseif {[regexp {^\[INFO LPN-0001\] check_wiring: } $line]} {
      continue
    } elseif {[regexp {^([A-Z][A-Za-z]+) (\S+) (\S+) \((-?[0-9.]+), (-?[0-9.]+)\)$} $line \
                 -> label net layer x y]} {
      set kind [string tolower [regsub -all {([a-z])([A-Z])} $label {\1_\2}]]
      lappend faults [list $kind $net $layer $x $y]
    } else {
      close $listing
      error "wiring check: cannot parse '$line' in $listing_file"
    }
  }
  close $listing

  if {$total eq ""} {
    error "wiring check: no fault count in $listing_file"
  }
  if {$total != [llength $faults]} {
    error "wiring check: $total faults counted, [llength $faults] listed in $listing_file"
  }
  return $faults
}
