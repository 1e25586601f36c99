# ============================================================================
# corner_report.tcl : routed slack of one block at both corners
# ============================================================================

# ============================================================================
# Load
# ============================================================================

define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}

read_db $::env(LAYOUT_ODB)
read_sdc $::env(LAYOUT_SDC)
read_spef -corner WC $::env(LAYOUT_SPEF)
read_spef -corner BC $::env(LAYOUT_SPEF)
set_propagated_clock [all_clocks]

# ============================================================================
# Report
# ============================================================================

# A corner without a timed path gives no slack, which fails the run. The
# timer would otherwise report an unbounded positive slack for it.
proc corner_slack {corner delay} {
  if {[llength [find_timing_paths -corner $corner -path_delay $delay]] == 0} {
    return none
  }
  return [format %.1f [worst_slack -corner $corner -$delay]]
}

foreach corner {WC BC} {
  puts [format "corner %s setup %s hold %s" $corner \
          [corner_slack $corner max] [corner_slack $corner min]]
}

# A port without both a minimum and a maximum delay, an unclocked register
# or an unconstrained endpoint leaves paths untimed, so each counts.
sta::redirect_string_begin
check_setup -verbose
set setup_text [sta::redirect_string_end]
puts -nonewline $setup_text
puts "constraint warnings [regexp -all -line {^Warning} $setup_text]"

# Recovery and removal are the checks of the asynchronous path group. A
# corner without such a path prints none, which fails the run unless the
# block has no register with an asynchronous pin.
puts [format "reset pins %d" [llength [all_registers -async_pins]]]

proc reset_slack {corner delay} {
  set paths [find_timing_paths -path_group asynchronous -corner $corner -path_delay $delay]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [sta::time_sta_ui [[lindex $paths 0] slack]]]
}

foreach corner {WC BC} {
  puts [format "corner %s recovery %s removal %s" $corner \
          [reset_slack $corner max] [reset_slack $corner min]]
}

foreach corner {WC BC} {
  foreach delay {max min} {
    puts "=== worst $delay path at $corner"
    report_checks -corner $corner -path_delay $delay -format full_clock_expanded \
      -fields {fanout} -digits 1
    puts "=== worst reset $delay path at $corner"
    report_checks -corner $corner -path_delay $delay -path_group asynchronous \
      -format full_clock_expanded -fields {fanout} -digits 1
  }
}

# ============================================================================
# Routing
# ============================================================================

# A signal net with two or more pins and no wire is left open.
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts "open nets $open_nets"

# The count above misses a net whose wire leaves one of its pins unjoined.
puts "routed [design_is_routed -verbose]"

# Design rules of the final database, fill included
drt::check_drc -output_file $::env(LAYOUT_DRC_REPORT)
set handle [open $::env(LAYOUT_DRC_REPORT) r]
set drc_text [read $handle]
close $handle
puts "final drc [regexp -all -line {^violation type:} $drc_text]"
