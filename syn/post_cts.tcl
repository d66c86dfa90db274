# ============================================================================
# post_cts.tcl  Port clock latency and hold repair after the clock tree
# ============================================================================

# Port clock latency
# The port delays count from the ideal clock edge, as in the timing of the
# whole block, while the unit's registers now see the insertion delay of its
# own tree. clk_in and clk_out, which the maximum port delays count from,
# take the mean insertion delay of the unit's flops at the slow corner, so
# that a path through a port meets the same clock on its far side as a tree
# balanced across the units would give it there. Skew about the mean falls
# to the margin of the port delays. The minimum delays count from clk, whose
# far side stays at zero latency, because one latency cannot stand for both
# corners. That leaves the input side of every boundary pessimistic for hold
# by the insertion delay. The macros' clock pins are left out, because their
# clock arrives inside the macro.
set latency_total 0.0
set latency_count 0
foreach pin [get_pins -of_objects [all_registers -edge_triggered] -filter "is_clock==1"] {
  if {[string match "fake*" [get_property [get_cells -of_objects $pin] ref_name]]} {
    continue
  }
  set latency_total [expr {$latency_total + [get_property $pin arrival_max_rise]}]
  incr latency_count
}
if {$latency_count == 0} {
  error "No register clock pin to take the port clock latency from"
}
set io_latency [expr {$latency_total / $latency_count}]
set_clock_latency $io_latency [get_clocks {clk_in clk_out}]
puts [format "Port clock latency %.1f ps, the mean of %d registers" $io_latency $latency_count]

# Hold repair
# The 40 ps clock uncertainty also applies to hold, so nearly every short
# path needs padding, and the repair after the clock tree stops at its cap of
# 20% more buffers with hold still failing (115 ps on the inputs of aud_bat).
# It is run again here with the cap raised.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose

set result [catch {detailed_placement} message]
if {$result != 0} {
  error "Detailed placement after hold repair failed: $message"
}
check_placement -verbose
