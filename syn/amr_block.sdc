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
# given a fifth of the period for wiring and the other block.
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
set reset_ports [get_ports -quiet rst_n]

set_input_delay  -clock clk -max $in_max  $data_inputs
set_input_delay  -clock clk -min $in_min  $data_inputs
set_output_delay -clock clk -max $out_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# ============================================================================
# Exceptions
# ============================================================================

# The reset input is asserted asynchronously and released by the top-level
# synchronizer. It stays untimed in the block runs because its net is not
# buffered before placement, and its release is checked where the
# synchronizer is placed.
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
