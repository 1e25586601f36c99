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

foreach corner {WC BC} {
  puts [format "corner %s setup %.1f hold %.1f" $corner \
          [worst_slack -corner $corner -max] [worst_slack -corner $corner -min]]
}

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
