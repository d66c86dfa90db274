# ============================================================================
# aud_top.sdc  Timing constraints for the ASAP7 reference flow
# ============================================================================

# ASAP7 libraries count time in picoseconds.

# ============================================================================
# Clock
# ============================================================================

set clock_period      2083
set clock_uncertainty   40
set clock_transition    20

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]
set_clock_transition  $clock_transition  [get_clocks clk]

# The maximum delays of inputs count from clk_in and those of outputs to
# clk_out, copies of clk with no source pin. Their latency is zero until the
# clock tree is built. A unit's layout then gives them the insertion delay of
# its own tree (syn/post_cts.tcl), because the registers on the far side of a
# unit port see the same balanced clock as the unit's own registers, while a
# port delay alone counts from the ideal edge. The minimum delays count from
# clk itself, whose far side stays at zero latency at both corners.
create_clock -name clk_in  -period $clock_period
create_clock -name clk_out -period $clock_period
set_clock_uncertainty $clock_uncertainty [get_clocks {clk_in clk_out}]

# ============================================================================
# Ports
# ============================================================================

# A share of the period on each side of every port. A unit laid out alone
# reads its own maximum delays from syn/ports after this file, taken from the
# timing of the whole block, and keeps these where no path sets them.
set input_delay_max   [expr {0.20 * $clock_period}]
set input_delay_min   [expr {0.05 * $clock_period}]
set output_delay_max  [expr {0.20 * $clock_period}]
set output_delay_min  [expr {0.05 * $clock_period}]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock clk_in  $data_inputs
set_input_delay  -min $input_delay_min  -clock clk -add_delay $data_inputs
set_output_delay -max $output_delay_max -clock clk_out [all_outputs]
set_output_delay -min $output_delay_min -clock clk -add_delay [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 1.0 [all_outputs]

# ============================================================================
# Reset
# ============================================================================

# The reset net is not buffered before placement, so the reset input is left
# out of timing here. Synthesis takes it back at once, because its estimate
# buffers the net, and the layout flow after global placement.
if {[llength [get_ports -quiet i_rst_n]]} {
  set_false_path -from [get_ports i_rst_n]
}
