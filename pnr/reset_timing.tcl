# ============================================================================
# reset_timing.tcl : reset recovery and removal from clock tree synthesis on
# ============================================================================

# The block constraints leave every asynchronous pin untimed, because the
# reset nets are not buffered before placement. Placement has buffered them
# by the time this runs, so the exception is removed here. The constraints
# that clock tree synthesis writes then carry recovery and removal into its
# own repair and every later step.
set reset_pins [all_registers -async_pins]

if {[llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
}
