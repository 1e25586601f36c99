# ============================================================================
# amr_block.sdc : clock and port timing of every block
# ============================================================================

# ============================================================================
# Clock
# ============================================================================

# ASAP7 libraries give time in picoseconds and capacitance in femtofarads.
set clk_period 2222.0

create_clock -name clk -period $clk_period [get_ports clk]

# Hold is given less uncertainty, because launch and capture share one edge
# and the jitter drops out.
set_clock_uncertainty -setup 50.0 [get_clocks clk]
set_clock_uncertainty -hold  10.0 [get_clocks clk]

# ============================================================================
# Port budgets
# ============================================================================

# Every block input is driven by a register of a neighbouring block and
# every output is captured by one, so each side of a block boundary is
# given a fifth of the period for wiring and the other block. The reset
# inputs take the same budget, because each is driven by a release
# register of the top level.
#
# The earliest input change is set at a twentieth of the period. The
# driving register hangs on the same clock tree, so its data leaves no
# earlier than the insertion delay of that tree, which the ideal input
# clock leaves out.
set in_max  [expr {0.20 * $clk_period}]
set in_min  [expr {0.05 * $clk_period}]
set out_max [expr {0.20 * $clk_period}]
set out_min [expr {-0.02 * $clk_period}]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $in_max  $data_inputs
set_input_delay  -clock clk -min $in_min  $data_inputs
set_output_delay -clock clk -max $out_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# ============================================================================
# Exceptions
# ============================================================================

# Recovery and removal are left untimed until the layout has buffered the
# reset nets after placement. Unbuffered, a reset net of a few thousand
# loads misses by nanoseconds, and synthesis would relax the whole clock
# for it. The layout removes this exception before clock tree synthesis
# (pnr/reset_timing.tcl), so that step, every later one and the corner
# report time the release of the reset input at both corners.
set reset_pins [all_registers -async_pins]

if {[llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}
